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
    input  logic                     i_valid,          // block on i_zc
    input  logic                     i_restart,        // its apply changes the order
    input  logic [BLOCK_POWER_W-1:0] i_power,          // Pn of that block
    input  logic [ LMS_FOURTH_W-1:0] i_fourth,         // Qn of that block
    input  logic                     i_qam64,          // order of that block
    input  logic [   K_THRESH_W-1:0] i_k_enter,        // its thresholds, unsigned 2.8
    input  logic [   K_THRESH_W-1:0] i_k_exit,
    input  logic [   K_THRESH_W-1:0] i_k_stage,        // 64-QAM stage threshold
    output logic                     o_k_below,        // short-span K below the entry threshold
    output logic                     o_k_short_above,  // short-span K above the entry threshold
    output logic                     o_k_above,        // long-span K above the exit threshold
    output logic                     o_k_bin,          // long-span K bin of the block's order
    output logic                     o_stage_below,    // short-span K below the stage threshold
    output logic                     o_stage_above,    // short-span K above the stage threshold
    output logic                     o_means_qam64,    // the tested means are of 64-QAM
    output logic [     LMS_Z2_W-1:0] o_z2_mean,
    output logic [     LMS_Z4_W-1:0] o_z4_mean
);

  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned LONG_SHIFT_16 = mean_shift(LMS_LONG_SPAN, SYMBOLS, 1'b0);
  localparam int unsigned LONG_SHIFT_64 = mean_shift(LMS_LONG_SPAN, SYMBOLS, 1'b1);
  localparam int unsigned SHORT_SHIFT_16 = mean_shift(LMS_SHORT_SPAN, SYMBOLS, 1'b0);
  localparam int unsigned SHORT_SHIFT_64 = mean_shift(LMS_SHORT_SPAN, SYMBOLS, 1'b1);
  localparam int unsigned LONG2_W = BLOCK_POWER_W + LONG_SHIFT_64;
  localparam int unsigned LONG4_W = LMS_FOURTH_W + LONG_SHIFT_64;
  localparam int unsigned SHORT2_W = BLOCK_POWER_W + SHORT_SHIFT_64;
  localparam int unsigned SHORT4_W = LMS_FOURTH_W + SHORT_SHIFT_64;
  localparam int unsigned FILL_W = LONG_SHIFT_64 + 1;
  localparam logic [FILL_W-1:0] LONG_FILL_16 = FILL_W'(2 ** LONG_SHIFT_16);
  localparam logic [FILL_W-1:0] LONG_FILL_64 = FILL_W'(2 ** LONG_SHIFT_64);
  localparam logic [FILL_W-1:0] SHORT_FILL_16 = FILL_W'(2 ** SHORT_SHIFT_16);
  localparam logic [FILL_W-1:0] SHORT_FILL_64 = FILL_W'(2 ** SHORT_SHIFT_64);
  localparam int unsigned X2_SHIFT = 7;  // mean |z|^2 to LSB 2^-7
  localparam int unsigned X2_W = 16;
  localparam int unsigned Y_W = 2 * X2_W;
  localparam int unsigned K_SCALE = 16;  // 2^16 X4 against kappa Y
  localparam int unsigned TEST_W = Y_W + K_THRESH_W;
  localparam logic [K_THRESH_W-1:0] BIN16 = 10'd396;  // K of 1.547
  localparam logic [K_THRESH_W-1:0] BIN64 = 10'd410;  // K of 1.602
  localparam int unsigned Z4_DROP_16 = LONG_SHIFT_16 - LMS_Z4_SHIFT;
  localparam int unsigned Z4_DROP_64 = LONG_SHIFT_64 - LMS_Z4_SHIFT;

  // SPANS
  if (SHORT_SHIFT_16 < 1 || LONG_SHIFT_16 < LMS_Z4_SHIFT) begin : g_span_check
    $error("bqk_lms_moments: spans too short for the lane count");
  end

  // MEANS OF THE ACCUMULATORS
  // Every shift is that of the order that loaded the means, a choice of two
  // constant shifts.
  logic [ LONG2_W-1:0] long2_r;
  logic [ LONG4_W-1:0] long4_r;
  logic [SHORT2_W-1:0] short2_r;
  logic [SHORT4_W-1:0] short4_r;
  logic                loaded_r;
  logic                order_r;  // 1 when the means are of 64-QAM
  logic [  FILL_W-1:0] fill_r;

  logic [ LONG2_W-1:0] long2_mean;
  logic [ LONG4_W-1:0] long4_mean;
  logic [SHORT2_W-1:0] short2_mean;
  logic [SHORT4_W-1:0] short4_mean;

  always_comb begin
    if (order_r) begin
      long2_mean  = long2_r >> LONG_SHIFT_64;
      long4_mean  = long4_r >> LONG_SHIFT_64;
      short2_mean = short2_r >> SHORT_SHIFT_64;
      short4_mean = short4_r >> SHORT_SHIFT_64;
    end else begin
      long2_mean  = long2_r >> LONG_SHIFT_16;
      long4_mean  = long4_r >> LONG_SHIFT_16;
      short2_mean = short2_r >> SHORT_SHIFT_16;
      short4_mean = short4_r >> SHORT_SHIFT_16;
    end
  end

  // FILL STATE
  logic long_filled;
  logic short_filled;
  logic fresh;

  assign long_filled = fill_r >= (order_r ? LONG_FILL_64 : LONG_FILL_16);
  assign short_filled = fill_r >= (order_r ? SHORT_FILL_64 : SHORT_FILL_16);
  assign fresh = !loaded_r || i_restart;

  // RUNNING MEANS
  // (A + 2^(n-1)) >> n is written as (A >> n) + A[n-1], so each update is
  // one carry chain. A change of order clears the means like a reset, and a
  // valid block that carries it loads them at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      long2_r  <= '0;
      long4_r  <= '0;
      short2_r <= '0;
      short4_r <= '0;
      loaded_r <= 1'b0;
      order_r  <= 1'b0;
      fill_r   <= '0;
    end else if (i_valid && fresh) begin
      loaded_r <= 1'b1;
      order_r  <= i_qam64;
      fill_r   <= FILL_W'(1);
      if (i_qam64) begin
        long2_r  <= LONG2_W'(i_power) << LONG_SHIFT_64;
        long4_r  <= LONG4_W'(i_fourth) << LONG_SHIFT_64;
        short2_r <= SHORT2_W'(i_power) << SHORT_SHIFT_64;
        short4_r <= SHORT4_W'(i_fourth) << SHORT_SHIFT_64;
      end else begin
        long2_r  <= LONG2_W'(i_power) << LONG_SHIFT_16;
        long4_r  <= LONG4_W'(i_fourth) << LONG_SHIFT_16;
        short2_r <= SHORT2_W'(i_power) << SHORT_SHIFT_16;
        short4_r <= SHORT4_W'(i_fourth) << SHORT_SHIFT_16;
      end
    end else if (i_valid) begin
      long2_r <= long2_r - long2_mean
          - LONG2_W'(order_r ? long2_r[LONG_SHIFT_64-1] : long2_r[LONG_SHIFT_16-1])
          + LONG2_W'(i_power);
      long4_r <= long4_r - long4_mean
          - LONG4_W'(order_r ? long4_r[LONG_SHIFT_64-1] : long4_r[LONG_SHIFT_16-1])
          + LONG4_W'(i_fourth);
      short2_r <= short2_r - short2_mean
          - SHORT2_W'(order_r ? short2_r[SHORT_SHIFT_64-1] : short2_r[SHORT_SHIFT_16-1])
          + SHORT2_W'(i_power);
      short4_r <= short4_r - short4_mean
          - SHORT4_W'(order_r ? short4_r[SHORT_SHIFT_64-1] : short4_r[SHORT_SHIFT_16-1])
          + SHORT4_W'(i_fourth);
      if (!long_filled) begin
        fill_r <= fill_r + 1'b1;
      end
    end else if (i_restart) begin
      long2_r  <= '0;
      long4_r  <= '0;
      short2_r <= '0;
      short4_r <= '0;
      loaded_r <= 1'b0;
      fill_r   <= '0;
    end
  end

  // REDUCED MEANS
  typedef struct packed {
    logic loaded;
    logic qam64;
    logic short_filled;
    logic long_filled;
  } span_state_t;

  logic        [        X2_W-1:0] long_x2_r;
  logic        [        X2_W-1:0] short_x2_r;
  logic        [LMS_FOURTH_W-1:0] long_x4_r;
  logic        [LMS_FOURTH_W-1:0] short_x4_r;
  span_state_t                    reduced_state_r;

  function automatic logic [X2_W-1:0] clip_x2(input logic [BLOCK_POWER_W-1:0] mean);
    logic [BLOCK_POWER_W-X2_SHIFT-1:0] reduced;
    reduced = (BLOCK_POWER_W - X2_SHIFT)'(mean >> X2_SHIFT);
    return (reduced > (BLOCK_POWER_W - X2_SHIFT)'(2 ** X2_W - 1)) ? X2_W'(2 ** X2_W - 1)
        : X2_W'(reduced);
  endfunction

  always_ff @(posedge i_clk) begin
    long_x2_r  <= clip_x2(BLOCK_POWER_W'(long2_mean));
    short_x2_r <= clip_x2(BLOCK_POWER_W'(short2_mean));
    long_x4_r  <= LMS_FOURTH_W'(long4_mean);
    short_x4_r <= LMS_FOURTH_W'(short4_mean);
  end

  // SQUARES
  logic        [         Y_W-1:0] long_y;
  logic        [         Y_W-1:0] short_y;
  logic        [         Y_W-1:0] long_y_r;
  logic        [         Y_W-1:0] short_y_r;
  logic        [LMS_FOURTH_W-1:0] long_x4_d_r;
  logic        [LMS_FOURTH_W-1:0] short_x4_d_r;
  span_state_t                    test_state_r;

  bqk_lms_product #(
      .A_W  (X2_W),
      .B_W  (X2_W),
      .OUT_W(Y_W)
  ) u_long_square (
      .i_a      (long_x2_r),
      .i_b      (long_x2_r),
      .o_product(long_y)
  );

  bqk_lms_product #(
      .A_W  (X2_W),
      .B_W  (X2_W),
      .OUT_W(Y_W)
  ) u_short_square (
      .i_a      (short_x2_r),
      .i_b      (short_x2_r),
      .o_product(short_y)
  );

  always_ff @(posedge i_clk) begin
    long_y_r     <= long_y;
    short_y_r    <= short_y;
    long_x4_d_r  <= long_x4_r;
    short_x4_d_r <= short_x4_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      reduced_state_r <= '0;
      test_state_r    <= '0;
    end else begin
      reduced_state_r <= '{loaded_r, order_r, short_filled, long_filled};
      test_state_r    <= reduced_state_r;
    end
  end

  // K TESTS
  // Each test is one product with the threshold of the block on i_zc and one
  // compare, so the tagged block's own thresholds are used. Both short-span
  // tests share the product.
  logic [    TEST_W-1:0] long_scaled;
  logic [    TEST_W-1:0] short_scaled;
  logic [    TEST_W-1:0] short_level;
  logic [    TEST_W-1:0] exit_level;
  logic [K_THRESH_W-1:0] bin;
  logic [    TEST_W-1:0] bin_level;
  logic [    TEST_W-1:0] stage_level;

  assign long_scaled = TEST_W'(long_x4_d_r) << K_SCALE;
  assign short_scaled = TEST_W'(short_x4_d_r) << K_SCALE;
  assign bin = i_qam64 ? BIN64 : BIN16;

  bqk_lms_product #(
      .A_W  (Y_W),
      .B_W  (K_THRESH_W),
      .OUT_W(TEST_W)
  ) u_short_level (
      .i_a      (short_y_r),
      .i_b      (i_k_enter),
      .o_product(short_level)
  );

  bqk_lms_product #(
      .A_W  (Y_W),
      .B_W  (K_THRESH_W),
      .OUT_W(TEST_W)
  ) u_exit_level (
      .i_a      (long_y_r),
      .i_b      (i_k_exit),
      .o_product(exit_level)
  );

  bqk_lms_product #(
      .A_W  (Y_W),
      .B_W  (K_THRESH_W),
      .OUT_W(TEST_W)
  ) u_bin_level (
      .i_a      (long_y_r),
      .i_b      (bin),
      .o_product(bin_level)
  );

  bqk_lms_product #(
      .A_W  (Y_W),
      .B_W  (K_THRESH_W),
      .OUT_W(TEST_W)
  ) u_stage_level (
      .i_a      (short_y_r),
      .i_b      (i_k_stage),
      .o_product(stage_level)
  );

  assign o_k_below = test_state_r.short_filled && (short_scaled < short_level);
  assign o_k_short_above = test_state_r.short_filled && (short_scaled > short_level);
  assign o_k_above = test_state_r.long_filled && (long_scaled > exit_level);
  assign o_k_bin = test_state_r.loaded && (long_scaled >= bin_level);
  assign o_stage_below = test_state_r.short_filled && (short_scaled < stage_level);
  assign o_stage_above = test_state_r.short_filled && (short_scaled > stage_level);
  assign o_means_qam64 = test_state_r.loaded && test_state_r.qam64;

  // MONITORS
  assign o_z2_mean = LMS_Z2_W'(long2_mean);
  assign o_z4_mean = order_r ? LMS_Z4_W'(long4_r >> Z4_DROP_64) : LMS_Z4_W'(long4_r >> Z4_DROP_16);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tests_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) i_valid |-> !$isunknown(
      {o_k_below, o_k_short_above, o_k_above, o_k_bin}
  ));

  a_unloaded_no_test :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !test_state_r.loaded |-> !o_k_below && !o_k_short_above && !o_k_above && !o_k_bin);

  a_short_unfilled_no_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !test_state_r.short_filled |-> !o_k_below && !o_k_short_above);

  a_long_unfilled_no_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !test_state_r.long_filled |-> !o_k_above);

  a_short_tests_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_k_below && o_k_short_above));

  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_r <= (order_r ? LONG_FILL_64 : LONG_FILL_16) && (loaded_r == (fill_r != '0)));

  a_restart_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_restart && i_valid |=> loaded_r && fill_r == FILL_W'(1) && order_r == $past(
      i_qam64
  ));

  a_restart_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_restart && !i_valid |=> !loaded_r && fill_r == '0 && long2_r == '0 && short4_r == '0);

  a_cleared_by_reset :
  assert property (@(posedge i_clk)
      !i_rst_n || i_soft_rst |=> !loaded_r && fill_r == '0 && long2_r == '0);
`endif

endmodule
