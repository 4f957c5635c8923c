// Fully parallel radix-2^2 FFT of N points per clock, forward or inverse.
module bqk_fft
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned N = 256,
    parameter int unsigned IN_W = 10,
    parameter int unsigned GUARD = 2,  // zero fraction bits appended at the input
    parameter int unsigned SHIFT = 0,  // extra shift of every twiddle rounding
    parameter bit INVERSE = 1'b0,  // swap I and Q at the input and the output
    localparam int unsigned OUT_W = fft_out_width(N, IN_W, GUARD, SHIFT)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic [N-1:0][ IN_W-1:0] i_i,
    input  logic [N-1:0][ IN_W-1:0] i_q,
    output logic                    o_valid,
    output logic [N-1:0][OUT_W-1:0] o_i,
    output logic [N-1:0][OUT_W-1:0] o_q
);

  localparam int unsigned BITS = fft_bits(N);
  localparam int unsigned PAIRS = fft_pairs(N);
  localparam int unsigned STAGES = fft_stages(N);
  localparam int unsigned FIRST_W = IN_W + GUARD;
  localparam int unsigned LATENCY = fft_latency(N);

  // INPUT ORDER AND GUARD BITS
  logic [N-1:0][FIRST_W-1:0] first_i;
  logic [N-1:0][FIRST_W-1:0] first_q;

  always_comb begin
    for (int unsigned point = 0; point < N; point++) begin
      // INVERSE is constant in each instance, so coverage is off for the choice.
      /* verilator coverage_off */
      if (INVERSE) begin
        first_i[point] = FIRST_W'(signed'(i_q[point])) << GUARD;
        first_q[point] = FIRST_W'(signed'(i_i[point])) << GUARD;
      end else begin
        first_i[point] = FIRST_W'(signed'(i_i[point])) << GUARD;
        first_q[point] = FIRST_W'(signed'(i_q[point])) << GUARD;
      end
      /* verilator coverage_on */
    end
  end

  // STAGES
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned STAGE_IN_W = fft_width(N, IN_W, GUARD, SHIFT, stage, 0);
    localparam int unsigned STAGE_MID_W = fft_width(N, IN_W, GUARD, SHIFT, stage, 1);
    localparam int unsigned STAGE_OUT_W = fft_width(N, IN_W, GUARD, SHIFT, stage, 2);
    logic                          valid_in;
    logic [N-1:0][ STAGE_IN_W-1:0] data_in_i;
    logic [N-1:0][ STAGE_IN_W-1:0] data_in_q;
    logic                          valid_out;
    logic [N-1:0][STAGE_OUT_W-1:0] data_out_i;
    logic [N-1:0][STAGE_OUT_W-1:0] data_out_q;

    if (stage == 0) begin : g_first
      assign valid_in  = i_valid;
      assign data_in_i = first_i;
      assign data_in_q = first_q;
    end else begin : g_next
      assign valid_in  = g_stage[stage-1].valid_out;
      assign data_in_i = g_stage[stage-1].data_out_i;
      assign data_in_q = g_stage[stage-1].data_out_q;
    end

    if (stage < PAIRS) begin : g_pair
      bqk_fft_stage #(
          .N     (N),
          .LENGTH(fft_length(N, stage)),
          .IN_W  (STAGE_IN_W),
          .MID_W (STAGE_MID_W),
          .OUT_W (STAGE_OUT_W),
          .SHIFT (SHIFT)
      ) u_stage (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(valid_in),
          .i_i    (data_in_i),
          .i_q    (data_in_q),
          .o_valid(valid_out),
          .o_i    (data_out_i),
          .o_q    (data_out_q)
      );
    end else begin : g_radix2
      // Last stage of an odd power of two: sum and difference of neighbours.
      logic [N-1:0][STAGE_OUT_W-1:0] sum_i;
      logic [N-1:0][STAGE_OUT_W-1:0] sum_q;
      logic [N-1:0][STAGE_OUT_W-1:0] sum_i_r;
      logic [N-1:0][STAGE_OUT_W-1:0] sum_q_r;
      logic                          valid_r;

      always_comb begin
        for (int unsigned pair = 0; pair < N / 2; pair++) begin
          sum_i[2*pair] = STAGE_OUT_W'(signed'(data_in_i[2*pair])) +
              STAGE_OUT_W'(signed'(data_in_i[2*pair+1]));
          sum_q[2*pair] = STAGE_OUT_W'(signed'(data_in_q[2*pair])) +
              STAGE_OUT_W'(signed'(data_in_q[2*pair+1]));
          sum_i[2*pair+1] = STAGE_OUT_W'(signed'(data_in_i[2*pair])) -
              STAGE_OUT_W'(signed'(data_in_i[2*pair+1]));
          sum_q[2*pair+1] = STAGE_OUT_W'(signed'(data_in_q[2*pair])) -
              STAGE_OUT_W'(signed'(data_in_q[2*pair+1]));
        end
      end

      always_ff @(posedge i_clk) begin
        sum_i_r <= sum_i;
        sum_q_r <= sum_q;
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          valid_r <= 1'b0;
        end else begin
          valid_r <= valid_in;
        end
      end

      assign valid_out  = valid_r;
      assign data_out_i = sum_i_r;
      assign data_out_q = sum_q_r;
    end
  end

  // BIT REVERSAL AND OUTPUT ORDER
  logic [N-1:0][OUT_W-1:0] last_i;
  logic [N-1:0][OUT_W-1:0] last_q;

  assign last_i  = g_stage[STAGES-1].data_out_i;
  assign last_q  = g_stage[STAGES-1].data_out_q;
  assign o_valid = g_stage[STAGES-1].valid_out;

  always_comb begin
    for (int unsigned bin = 0; bin < N; bin++) begin
      // Coverage off for the INVERSE choice, as at the input
      /* verilator coverage_off */
      if (INVERSE) begin
        o_i[bin] = last_q[fft_bit_reverse(bin, BITS)];
        o_q[bin] = last_i[fft_bit_reverse(bin, BITS)];
      end else begin
        o_i[bin] = last_i[fft_bit_reverse(bin, BITS)];
        o_q[bin] = last_q[fft_bit_reverse(bin, BITS)];
      end
      /* verilator coverage_on */
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (N < 8 || N != (1 << BITS)) begin : g_size_error
    $error("FFT size %0d is not a power of two from 8", N);
  end
  if (SHIFT > 2) begin : g_shift_error
    $error("twiddle shift %0d is above 2", SHIFT);
  end
  if (fft_width(N, IN_W, GUARD, SHIFT, STAGES - 1, 2) != OUT_W) begin : g_width_error
    $error("last stage width differs from OUT_W");
  end

  // Held over two reset cycles, because the first edge of a run from a random
  // state can sample the valid bits before the reset has reached them.
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_valid)
  else $error("FFT valid not reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_rst_n |-> ##LATENCY o_valid)
  else $error("FFT valid lost in the pipeline");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, LATENCY))
  else $error("FFT valid without an input");
`endif

endmodule
