// One radix-2^2 pair of the parallel FFT: butterflies, then the twiddle stage.
module bqk_fft_stage
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned N      = 256,
    parameter int unsigned LENGTH = 256,  // block size of this pair
    parameter int unsigned IN_W   = 12,
    parameter int unsigned MID_W  = 14,   // butterfly output
    parameter int unsigned OUT_W  = 15,
    parameter int unsigned SHIFT  = 0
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

  localparam bit TWIDDLE = LENGTH > 4;
  localparam int unsigned PIPE = TWIDDLE ? 3 : 1;
  localparam int unsigned QUARTER = LENGTH / 4;

  // BUTTERFLIES
  logic [N-1:0][MID_W-1:0] butterfly_i;
  logic [N-1:0][MID_W-1:0] butterfly_q;

  for (genvar block = 0; block < N / LENGTH; block++) begin : g_block
    for (genvar offset = 0; offset < QUARTER; offset++) begin : g_butterfly
      localparam int unsigned BASE = block * LENGTH + offset;
      logic [3:0][ IN_W-1:0] point_i;
      logic [3:0][ IN_W-1:0] point_q;
      logic [3:0][MID_W-1:0] result_i;
      logic [3:0][MID_W-1:0] result_q;

      for (genvar point = 0; point < 4; point++) begin : g_point
        assign point_i[point] = i_i[BASE+point*QUARTER];
        assign point_q[point] = i_q[BASE+point*QUARTER];
        assign butterfly_i[BASE+point*QUARTER] = result_i[point];
        assign butterfly_q[BASE+point*QUARTER] = result_q[point];
      end

      bqk_fft_butterfly #(
          .IN_W (IN_W),
          .OUT_W(MID_W)
      ) u_butterfly (
          .i_clk  (i_clk),
          .i_valid(i_valid),
          .i_i    (point_i),
          .i_q    (point_q),
          .o_i    (result_i),
          .o_q    (result_q)
      );
    end
  end

  // VALID PIPE
  logic [PIPE-1:0] valid_nxt;
  logic [PIPE-1:0] valid_r;

  if (PIPE > 1) begin : g_valid_shift
    assign valid_nxt = {valid_r[PIPE-2:0], i_valid};
  end else begin : g_valid_single
    assign valid_nxt = i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  assign o_valid = valid_r[PIPE-1];

  // TWIDDLES
  if (TWIDDLE) begin : g_twiddle
    for (genvar position = 0; position < N; position++) begin : g_point
      bqk_fft_twiddle #(
          .LENGTH  (LENGTH),
          .EXPONENT(fft_exponent(LENGTH, position % LENGTH)),
          .IN_W    (MID_W),
          .OUT_W   (OUT_W),
          .SHIFT   (SHIFT)
      ) u_twiddle (
          .i_clk  (i_clk),
          .i_valid(valid_r[1] && i_rst_n),
          .i_i    (butterfly_i[position]),
          .i_q    (butterfly_q[position]),
          .o_i    (o_i[position]),
          .o_q    (o_q[position])
      );
    end
  end else begin : g_direct
    assign o_i = butterfly_i;
    assign o_q = butterfly_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (LENGTH < 4 || N % LENGTH != 0) begin : g_length_error
    $error("pair length %0d does not divide %0d", LENGTH, N);
  end
  if (!TWIDDLE && OUT_W != MID_W) begin : g_width_error
    $error("a pair without twiddles keeps its width");
  end

  // Held over two reset cycles, because the first edge of a run from a random
  // state can sample the valid bits before the reset has reached them.
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !o_valid)
  else $error("FFT stage valid not reset");
`endif

endmodule
