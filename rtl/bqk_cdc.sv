// Overlap-save dispersion compensator: window, forward FFT, coefficient product, inverse FFT.
module bqk_cdc
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;
#(
    parameter  int unsigned LANES   = 140,
    parameter  int unsigned OVERLAP = CDC_OVERLAP,
    localparam int unsigned N       = cdc_n(LANES, OVERLAP),
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_soft_rst,
    input  logic                               i_valid,
    input  logic                               i_apply,
    input  logic [     LANES-1:0][FIELD_W-1:0] i_i,              // baseband field, signed 3.7
    input  logic [     LANES-1:0][FIELD_W-1:0] i_q,
    input  logic                               i_bank_sel,       // pending bank, taken with i_apply
    // coefficient port of the registers
    input  logic                               i_coef_wr,
    input  logic                               i_coef_bank,
    input  logic [   INDEX_W-1:0]              i_coef_index,
    input  logic [CDC_COEF_W-1:0]              i_coef_wdata_i,   // signed 2.10
    input  logic [CDC_COEF_W-1:0]              i_coef_wdata_q,
    input  logic                               i_coef_rd_bank,
    input  logic [   INDEX_W-1:0]              i_coef_rd_index,
    output logic [CDC_COEF_W-1:0]              o_coef_rdata_i,
    output logic [CDC_COEF_W-1:0]              o_coef_rdata_q,
    output logic                               o_active_bank,
    output logic                               o_valid,
    output logic                               o_apply,
    output logic [     LANES-1:0][FIELD_W-1:0] o_i,              // compensated field, signed 3.7
    output logic [     LANES-1:0][FIELD_W-1:0] o_q,
    output logic                               o_sat
);

  // GEOMETRY
  localparam int unsigned DELAY = cdc_delay(LANES, OVERLAP);
  localparam int unsigned HISTORY = cdc_history_blocks(LANES, OVERLAP);
  localparam int unsigned SLOTS = HISTORY + 1;
  localparam int unsigned FIRST = N - LANES - DELAY;  // window sample of output lane 0
  localparam int unsigned FFT_LATENCY = fft_latency(N);
  localparam int unsigned LATENCY = cdc_latency(LANES, OVERLAP);
  localparam int unsigned BIN_W = cdc_forward_w(N);
  localparam int unsigned TIME_W = cdc_inverse_w(N);
  localparam int unsigned SHIFT = cdc_output_shift(N);
  localparam int unsigned ROUND_W = TIME_W + 1 - SHIFT;

  // WINDOW
  // Position 0 is the oldest sample. The window moves by one block in every
  // cycle, and the slot valid bits say which blocks it holds.
  logic [N-1:0][FIELD_W-1:0] window_i_r;
  logic [N-1:0][FIELD_W-1:0] window_q_r;

  always_ff @(posedge i_clk) begin
    window_i_r <= {i_i, window_i_r[N-1:LANES]};
    window_q_r <= {i_q, window_q_r[N-1:LANES]};
  end

  // SLOT VALID BITS
  logic             accept;
  logic [SLOTS-1:0] slot_valid_r;
  logic             window_valid;

  assign accept = i_valid && !i_soft_rst;
  assign window_valid = &slot_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= {slot_valid_r[SLOTS-2:0], accept};
    end
  end

  // A soft reset drops every block in flight, inside the FFTs too.
  logic run_n;

  assign run_n = i_rst_n && !i_soft_rst;

  // BANK SELECT
  // The tagged block already takes the new bank.
  logic                 active_r;
  logic                 block_bank;
  logic [FFT_LATENCY:0] bank_r;

  assign block_bank = i_apply ? i_bank_sel : active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      bank_r   <= '0;
    end else begin
      active_r <= block_bank;
      bank_r   <= {bank_r[FFT_LATENCY-1:0], block_bank};
    end
  end

  assign o_active_bank = active_r;

  // APPLY TAG
  logic [LATENCY-1:0] apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= '0;
    end else begin
      apply_r <= {apply_r[LATENCY-2:0], i_apply};
    end
  end

  assign o_apply = apply_r[LATENCY-1];

  // FORWARD FFT
  logic                    bins_valid;
  logic [N-1:0][BIN_W-1:0] bins_i;
  logic [N-1:0][BIN_W-1:0] bins_q;

  bqk_fft #(
      .N      (N),
      .IN_W   (FIELD_W),
      .GUARD  (CDC_GUARD),
      .SHIFT  (0),
      .INVERSE(1'b0)
  ) u_forward (
      .i_clk  (i_clk),
      .i_rst_n(run_n),
      .i_valid(window_valid),
      .i_i    (window_i_r),
      .i_q    (window_q_r),
      .o_valid(bins_valid),
      .o_i    (bins_i),
      .o_q    (bins_q)
  );

  // COEFFICIENT PRODUCT
  logic [                 N-1:0][BIN_W-1:0] product_i;
  logic [                 N-1:0][BIN_W-1:0] product_q;
  logic                                     product_sat;
  logic [CDC_PRODUCT_STAGES-1:0]            product_valid_r;

  bqk_cdc_bank #(
      .N   (N),
      .IN_W(BIN_W)
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (bins_valid),
      .i_bank    (bank_r[FFT_LATENCY]),
      .i_x_i     (bins_i),
      .i_x_q     (bins_q),
      .i_wr      (i_coef_wr),
      .i_wr_bank (i_coef_bank),
      .i_wr_index(i_coef_index),
      .i_wr_i    (i_coef_wdata_i),
      .i_wr_q    (i_coef_wdata_q),
      .i_rd_bank (i_coef_rd_bank),
      .i_rd_index(i_coef_rd_index),
      .o_rd_i    (o_coef_rdata_i),
      .o_rd_q    (o_coef_rdata_q),
      .o_y_i     (product_i),
      .o_y_q     (product_q),
      .o_sat     (product_sat)
  );

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      product_valid_r <= '0;
    end else begin
      product_valid_r <= {product_valid_r[CDC_PRODUCT_STAGES-2:0], bins_valid};
    end
  end

  // INVERSE FFT
  // Only the LANES samples of the output block are used.
  logic                     time_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N-1:0][TIME_W-1:0] time_i;
  logic [N-1:0][TIME_W-1:0] time_q;
  /* verilator lint_on UNUSEDSIGNAL */

  bqk_fft #(
      .N      (N),
      .IN_W   (BIN_W),
      .GUARD  (0),
      .SHIFT  (CDC_INVERSE_SHIFT),
      .INVERSE(1'b1)
  ) u_inverse (
      .i_clk  (i_clk),
      .i_rst_n(run_n),
      .i_valid(product_valid_r[CDC_PRODUCT_STAGES-1]),
      .i_i    (product_i),
      .i_q    (product_q),
      .o_valid(time_valid),
      .o_i    (time_i),
      .o_q    (time_q)
  );

  // SATURATION FLAG
  // The flag leaves the bank one cycle after the products and waits for its block.
  logic [FFT_LATENCY-2:0] sat_r;

  always_ff @(posedge i_clk) begin
    sat_r <= {sat_r[FFT_LATENCY-3:0], product_sat};
  end

  // OUTPUT ROUNDING AND SELECTION
  logic [LANES-1:0][FIELD_W-1:0] out_i;
  logic [LANES-1:0][FIELD_W-1:0] out_q;

  function automatic logic [FIELD_W-1:0] to_field(input logic [TIME_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    // The bits below the rounding point only feed the carry.
    logic [TIME_W:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROUND_W-1:0] shifted;
    rounded = (TIME_W + 1)'(signed'(value)) + ((TIME_W + 1)'(1) << (SHIFT - 1));
    shifted = rounded[TIME_W:SHIFT];
    if (shifted[ROUND_W-1:FIELD_W-1] != '0 && shifted[ROUND_W-1:FIELD_W-1] != '1) begin
      return shifted[ROUND_W-1] ? {1'b1, {(FIELD_W - 1) {1'b0}}} : {1'b0, {(FIELD_W - 1) {1'b1}}};
    end
    return shifted[FIELD_W-1:0];
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      out_i[lane] = to_field(time_i[FIRST+lane]);
      out_q[lane] = to_field(time_q[FIRST+lane]);
    end
  end

  logic [LANES-1:0][FIELD_W-1:0] out_i_r;
  logic [LANES-1:0][FIELD_W-1:0] out_q_r;
  logic                          out_valid_r;
  logic                          out_sat_r;

  always_ff @(posedge i_clk) begin
    out_i_r <= out_i;
    out_q_r <= out_q;
  end

  always_ff @(posedge i_clk) begin
    if (!run_n) begin
      out_valid_r <= 1'b0;
      out_sat_r   <= 1'b0;
    end else begin
      out_valid_r <= time_valid;
      out_sat_r   <= time_valid && sat_r[FFT_LATENCY-2];
    end
  end

  assign o_valid = out_valid_r;
  assign o_sat   = out_sat_r;
  assign o_i     = out_i_r;
  assign o_q     = out_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (N < LANES + OVERLAP || LANES == 0) begin : g_size_error
    $error("window of %0d samples is short of %0d lanes and %0d overlap", N, LANES, OVERLAP);
  end
  if (DELAY % 2 != 0 || FIRST + LANES > N) begin : g_delay_error
    $error("output delay %0d does not fit the window", DELAY);
  end
  if (FFT_LATENCY < 3) begin : g_latency_error
    $error("FFT latency %0d is too short for the flag pipeline", FFT_LATENCY);
  end
  if (LATENCY != 1 + FFT_LATENCY + CDC_PRODUCT_STAGES + FFT_LATENCY + 1) begin : g_sum_error
    $error("latency %0d differs from the sum of the stages", LATENCY);
  end

  // Each antecedent also holds the sampled reset, because a reset driven from
  // outside can read high again by the time disable iff looks at it.
  // Blocks between the input and the product stage, and their banks.
  logic [FFT_LATENCY+1:0] flight_bank;
  logic                   tag_taken;
  logic                   no_tag;

  assign flight_bank = {bank_r, block_bank};
  assign tag_taken   = i_rst_n && i_apply;
  assign no_tag      = i_rst_n && !i_apply;

  a_write_idle_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_coef_wr |->
      flight_bank == {(FFT_LATENCY + 2) {!i_coef_bank}})
  else $error("coefficient write to a bank that a block in flight uses");

  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_sat)
  else $error("compensator valid not reset");

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid)
  else $error("compensator output valid without an input block");

  a_valid_through :
  assert property (@(posedge i_clk) disable iff (!run_n) window_valid && run_n |->
      ##(LATENCY - 1) o_valid)
  else $error("valid block lost in the compensator");

  a_apply_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_taken |-> ##LATENCY o_apply)
  else $error("apply tag lost in the compensator");

  a_apply_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply |-> ##LATENCY !o_apply)
  else $error("apply tag without an input tag");

  a_bank_follows_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_taken |=> o_active_bank == $past(
      i_bank_sel
  ))
  else $error("bank in use does not follow the tag");

  a_bank_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) no_tag |=> $stable(o_active_bank))
  else $error("bank in use changed without a tag");

  a_sat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |-> o_valid)
  else $error("saturation flag without a valid block");

  a_output_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_i, o_q}))
  else $error("compensator output unknown");
`endif

endmodule
