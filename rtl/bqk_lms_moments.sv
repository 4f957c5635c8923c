// Running means of |z|^2 and |z|^4 over two spans and their tests of K.
module bqk_lms_moments
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_soft_rst,
    input  logic                     i_valid,     // block on i_zc
    input  logic [BLOCK_POWER_W-1:0] i_power,     // Pn of that block
    input  logic [ LMS_FOURTH_W-1:0] i_fourth,    // Qn of that block
    input  logic                     i_qam64,     // order of that block
    input  logic [   K_THRESH_W-1:0] i_k_enter,   // its thresholds, unsigned 2.8
    input  logic [   K_THRESH_W-1:0] i_k_exit,
    output logic                     o_k_below,   // short-span K below the entry threshold
    output logic                     o_k_above,   // long-span K above the exit threshold
    output logic                     o_k_bin,     // long-span K bin of the block's order
    output logic [     LMS_Z2_W-1:0] o_z2_mean,
    output logic [     LMS_Z4_W-1:0] o_z4_mean
);

  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned LONG_SHIFT = span_shift(LMS_LONG_SPAN, SYMBOLS);
  localparam int unsigned SHORT_SHIFT = span_shift(LMS_SHORT_SPAN, SYMBOLS);
  localparam int unsigned LONG2_W = BLOCK_POWER_W + LONG_SHIFT;
  localparam int unsigned LONG4_W = LMS_FOURTH_W + LONG_SHIFT;
  localparam int unsigned SHORT2_W = BLOCK_POWER_W + SHORT_SHIFT;
  localparam int unsigned SHORT4_W = LMS_FOURTH_W + SHORT_SHIFT;
  localparam int unsigned X2_SHIFT = 7;  // mean |z|^2 to LSB 2^-7
  localparam int unsigned X2_W = 16;
  localparam int unsigned Y_W = 2 * X2_W;
  localparam int unsigned K_SCALE = 16;  // 2^16 X4 against kappa Y
  localparam int unsigned TEST_W = Y_W + K_THRESH_W;
  localparam logic [K_THRESH_W-1:0] BIN16 = 10'd396;  // K of 1.547
  localparam logic [K_THRESH_W-1:0] BIN64 = 10'd410;  // K of 1.602
  localparam int unsigned Z4_DROP = LONG_SHIFT - LMS_Z4_SHIFT;

  // SPANS
  if (SHORT_SHIFT < 1 || LONG_SHIFT < LMS_Z4_SHIFT) begin : g_span_check
    $error("bqk_lms_moments: spans too short for the lane count");
  end

  // RUNNING MEANS
  // (A + 2^(n-1)) >> n is written as (A >> n) + A[n-1], so each update is
  // one carry chain.
  logic [ LONG2_W-1:0] long2_r;
  logic [ LONG4_W-1:0] long4_r;
  logic [SHORT2_W-1:0] short2_r;
  logic [SHORT4_W-1:0] short4_r;
  logic                loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      long2_r  <= '0;
      long4_r  <= '0;
      short2_r <= '0;
      short4_r <= '0;
      loaded_r <= 1'b0;
    end else if (i_valid) begin
      loaded_r <= 1'b1;
      if (loaded_r) begin
        long2_r <= long2_r - (long2_r >> LONG_SHIFT) - LONG2_W'(long2_r[LONG_SHIFT-1])
            + LONG2_W'(i_power);
        long4_r <= long4_r - (long4_r >> LONG_SHIFT) - LONG4_W'(long4_r[LONG_SHIFT-1])
            + LONG4_W'(i_fourth);
        short2_r <= short2_r - (short2_r >> SHORT_SHIFT) - SHORT2_W'(short2_r[SHORT_SHIFT-1])
            + SHORT2_W'(i_power);
        short4_r <= short4_r - (short4_r >> SHORT_SHIFT) - SHORT4_W'(short4_r[SHORT_SHIFT-1])
            + SHORT4_W'(i_fourth);
      end else begin
        long2_r  <= LONG2_W'(i_power) << LONG_SHIFT;
        long4_r  <= LONG4_W'(i_fourth) << LONG_SHIFT;
        short2_r <= SHORT2_W'(i_power) << SHORT_SHIFT;
        short4_r <= SHORT4_W'(i_fourth) << SHORT_SHIFT;
      end
    end
  end

  // REDUCED MEANS
  logic [        X2_W-1:0] long_x2_r;
  logic [        X2_W-1:0] short_x2_r;
  logic [LMS_FOURTH_W-1:0] long_x4_r;
  logic [LMS_FOURTH_W-1:0] short_x4_r;
  logic                    reduced_loaded_r;

  function automatic logic [X2_W-1:0] clip_x2(input logic [BLOCK_POWER_W-1:0] mean);
    logic [BLOCK_POWER_W-X2_SHIFT-1:0] reduced;
    reduced = (BLOCK_POWER_W - X2_SHIFT)'(mean >> X2_SHIFT);
    return (reduced > (BLOCK_POWER_W - X2_SHIFT)'(2 ** X2_W - 1)) ? X2_W'(2 ** X2_W - 1)
        : X2_W'(reduced);
  endfunction

  always_ff @(posedge i_clk) begin
    long_x2_r  <= clip_x2(BLOCK_POWER_W'(long2_r >> LONG_SHIFT));
    short_x2_r <= clip_x2(BLOCK_POWER_W'(short2_r >> SHORT_SHIFT));
    long_x4_r  <= LMS_FOURTH_W'(long4_r >> LONG_SHIFT);
    short_x4_r <= LMS_FOURTH_W'(short4_r >> SHORT_SHIFT);
  end

  // SQUARES
  logic [         Y_W-1:0] long_y_r;
  logic [         Y_W-1:0] short_y_r;
  logic [LMS_FOURTH_W-1:0] long_x4_d_r;
  logic [LMS_FOURTH_W-1:0] short_x4_d_r;
  logic                    test_loaded_r;

  always_ff @(posedge i_clk) begin
    long_y_r     <= Y_W'(long_x2_r) * Y_W'(long_x2_r);
    short_y_r    <= Y_W'(short_x2_r) * Y_W'(short_x2_r);
    long_x4_d_r  <= long_x4_r;
    short_x4_d_r <= short_x4_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      reduced_loaded_r <= 1'b0;
      test_loaded_r    <= 1'b0;
    end else begin
      reduced_loaded_r <= loaded_r;
      test_loaded_r    <= reduced_loaded_r;
    end
  end

  // K TESTS
  // Each test is one product with the threshold of the block on i_zc and one
  // compare, so the tagged block's own thresholds are used.
  logic [TEST_W-1:0] long_scaled;
  logic [TEST_W-1:0] short_scaled;

  assign long_scaled = TEST_W'(long_x4_d_r) << K_SCALE;
  assign short_scaled = TEST_W'(short_x4_d_r) << K_SCALE;

  assign o_k_below = test_loaded_r && (short_scaled < TEST_W'(short_y_r) * TEST_W'(i_k_enter));
  assign o_k_above = test_loaded_r && (long_scaled > TEST_W'(long_y_r) * TEST_W'(i_k_exit));
  assign o_k_bin = test_loaded_r
      && (long_scaled >= TEST_W'(long_y_r) * TEST_W'(i_qam64 ? BIN64 : BIN16));

  // MONITORS
  assign o_z2_mean = LMS_Z2_W'(long2_r >> LONG_SHIFT);
  assign o_z4_mean = LMS_Z4_W'(long4_r >> Z4_DROP);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tests_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) i_valid |-> !$isunknown(
      {o_k_below, o_k_above, o_k_bin}
  ));

  a_unloaded_no_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !test_loaded_r |-> !o_k_below && !o_k_above && !o_k_bin);

  a_cleared_by_reset :
  assert property (@(posedge i_clk) !i_rst_n || i_soft_rst |=> !loaded_r && long2_r == '0);
`endif

endmodule
