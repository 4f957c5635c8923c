// Mean |z|^2 and |z|^4 of each FFE output block and the running power window.
module bqk_lms_block_power
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_soft_rst,
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,          // every block slot
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    // verilator lint_off UNUSEDSIGNAL
    // Unused where Pr is Pn (140 lanes)
    input  logic                                  i_early_valid,  // block two cycles ahead of i_zc
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                  i_valid,        // block on i_zc, 4 cycles on
    input  logic                                  i_qam64,        // order of that block
    input  logic [      WINDOW_W-1:0]             i_low,          // window in effect
    input  logic [      WINDOW_W-1:0]             i_high,
    output logic [ BLOCK_POWER_W-1:0]             o_power_early,  // Pr, a cycle ahead of i_zc
    output logic [ BLOCK_POWER_W-1:0]             o_power,        // Pn of the block on i_zc
    output logic [  LMS_FOURTH_W-1:0]             o_fourth,       // Qn of the block on i_zc
    output logic                                  o_below,        // running power below LOW
    output logic                                  o_at_entry      // running power at entry level
);

  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned SQUARE_W = LMS_SQUARE_W;
  localparam int unsigned SUM_W = SQUARE_W + $clog2(SYMBOLS);
  localparam int unsigned QUARTIC_W = 2 * LMS_CLIP_W;
  localparam int unsigned QUARTIC_SUM_W = QUARTIC_W + $clog2(SYMBOLS);
  localparam int unsigned MEAN_SHIFT = 16;
  localparam int unsigned MEAN_FACTOR = (2 ** (MEAN_SHIFT + 1) + SYMBOLS) / (2 * SYMBOLS);
  localparam int unsigned FACTOR_W = $clog2(MEAN_FACTOR + 1);
  localparam int unsigned PRODUCT_W = SUM_W + FACTOR_W;
  localparam int unsigned FOURTH_PRODUCT_W = QUARTIC_SUM_W + FACTOR_W;
  localparam int unsigned RING_SHIFT = span_shift(LMS_RING_SPAN, SYMBOLS);
  localparam int unsigned RING_W = BLOCK_POWER_W + RING_SHIFT;
  localparam int unsigned POWER_FRAC = 14;
  localparam int unsigned RUN_SHIFT = 4;  // running mean over 2^RUN_SHIFT blocks
  localparam int unsigned RUN_W = BLOCK_POWER_W + RUN_SHIFT;
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(2 ** BLOCK_POWER_W - 1) << RUN_SHIFT;
  localparam int unsigned WINDOW_FRAC = 6;
  localparam int unsigned WINDOW_SHIFT = POWER_FRAC + RUN_SHIFT - WINDOW_FRAC;
  localparam int unsigned ES_W = $clog2(ES_QAM64 + 1);
  localparam int unsigned LEVEL_W = WINDOW_W + ES_W;  // bound times Es
  localparam int unsigned ENTRY_SCALE = 5;  // entry level of SCALE/2^SHIFT times LOW
  localparam int unsigned ENTRY_SHIFT = 2;
  localparam int unsigned ENTRY_ES_W = $clog2(ENTRY_SCALE * ES_QAM64 + 1);
  localparam int unsigned ENTRY_W = WINDOW_W + ENTRY_ES_W;

  // SYMBOL POWER
  logic [SYMBOLS-1:0][    SQUARE_W:0] square;
  logic [SYMBOLS-1:0][  SQUARE_W-1:0] square_r;
  logic [SYMBOLS-1:0][LMS_WORD_W-1:0] word_r;

  for (genvar j = 0; j < SYMBOLS; j++) begin : g_square
    bqk_lms_square #(
        .IN_W (SOFT_W),
        .OUT_W(SQUARE_W + 1),
        .TERMS(1)
    ) u_square (
        .i_a  (i_z_i[j]),
        .i_b  (i_z_q[j]),
        .o_sum(square[j])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SYMBOLS; j++) begin
      square_r[j] <= SQUARE_W'(square[j]);
      word_r[j]   <= square_word(square[j] + (SQUARE_W + 1)'(2 ** (LMS_WORD_SHIFT - 1)));
    end
  end

  // BLOCK SUM AND CLIPPED FOURTH POWERS
  // The sum is one carry-save tree, so that Pn is ready a cycle ahead of
  // i_zc for the ring scaling. The clip depends on the order of the block,
  // which is known only on i_zc, so both clips are carried.
  logic [  SUM_W-1:0]                     sum_r;
  logic [SYMBOLS-1:0][1:0][QUARTIC_W-1:0] quartic;
  logic [SYMBOLS-1:0][1:0][QUARTIC_W-1:0] quartic_r;

  for (genvar j = 0; j < SYMBOLS; j++) begin : g_symbol
    for (genvar order = 0; order < 2; order++) begin : g_order
      logic [LMS_CLIP_W-1:0] clipped;

      assign clipped = (word_r[j] > LMS_WORD_W'(LMS_CLIP[order])) ? LMS_CLIP[order]
          : LMS_CLIP_W'(word_r[j]);

      bqk_lms_product #(
          .A_W  (LMS_CLIP_W),
          .B_W  (LMS_CLIP_W),
          .OUT_W(QUARTIC_W)
      ) u_quartic (
          .i_a      (clipped),
          .i_b      (clipped),
          .o_product(quartic[j][order])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int j = 0; j < SYMBOLS; j++) begin
      sum = sum + SUM_W'(square_r[j]);
    end
    sum_r <= sum;
    quartic_r <= quartic;
  end

  // MEAN POWER AND FOURTH-POWER SUMS
  logic [    PRODUCT_W-1:0]                    sum_product;
  logic [BLOCK_POWER_W-1:0]                    power_r;
  logic [BLOCK_POWER_W-1:0]                    ring_power;
  logic [              1:0][QUARTIC_SUM_W-1:0] quartic_sum_r;

  bqk_lms_product #(
      .A_W  (SUM_W),
      .B_W  (FACTOR_W),
      .OUT_W(PRODUCT_W)
  ) u_power (
      .i_a      (sum_r),
      .i_b      (FACTOR_W'(MEAN_FACTOR)),
      .o_product(sum_product)
  );

  always_ff @(posedge i_clk) begin
    logic [PRODUCT_W-1:0] product;
    product = sum_product + PRODUCT_W'(2 ** (MEAN_SHIFT - 1));
    power_r <= BLOCK_POWER_W'(product >> MEAN_SHIFT);
    for (int order = 0; order < 2; order++) begin
      logic [QUARTIC_SUM_W-1:0] quartic_sum;
      quartic_sum = '0;
      for (int j = 0; j < SYMBOLS; j++) begin
        quartic_sum = quartic_sum + QUARTIC_SUM_W'(quartic_r[j][order]);
      end
      quartic_sum_r[order] <= quartic_sum;
    end
  end

  // RING POWER
  // Pr takes the block's own Pn two cycles before the block is on i_zc. A
  // reset in those two cycles, which makes the block invalid there, also
  // clears Pr, so the early update needs no undo.
  if (RING_SHIFT == 0) begin : g_ring_block
    assign ring_power = power_r;
  end else begin : g_ring_mean
    logic [       RING_W-1:0] ring_sum_r;
    logic                     ring_loaded_r;
    logic [       RING_W-1:0] ring_sum;
    logic [BLOCK_POWER_W-1:0] ring_power_r;

    always_comb begin
      logic [PRODUCT_W-1:0] product;
      logic [BLOCK_POWER_W-1:0] power;
      product = sum_product + PRODUCT_W'(2 ** (MEAN_SHIFT - 1));
      power   = BLOCK_POWER_W'(product >> MEAN_SHIFT);
      if (ring_loaded_r) begin
        ring_sum = ring_sum_r - (ring_sum_r >> RING_SHIFT) - RING_W'(ring_sum_r[RING_SHIFT-1])
            + RING_W'(power);
      end else begin
        ring_sum = RING_W'(power) << RING_SHIFT;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        ring_sum_r    <= '0;
        ring_loaded_r <= 1'b0;
      end else if (i_early_valid) begin
        ring_sum_r    <= ring_sum;
        ring_loaded_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      ring_power_r <= BLOCK_POWER_W'(ring_sum >> RING_SHIFT);
    end

    assign ring_power = ring_power_r;
  end

  assign o_power_early = ring_power;

  // MEAN FOURTH POWERS
  logic [BLOCK_POWER_W-1:0]                       power_d_r;
  logic [              1:0][FOURTH_PRODUCT_W-1:0] fourth_product;
  logic [              1:0][    LMS_FOURTH_W-1:0] fourth_r;

  for (genvar order = 0; order < 2; order++) begin : g_fourth
    bqk_lms_product #(
        .A_W  (QUARTIC_SUM_W),
        .B_W  (FACTOR_W),
        .OUT_W(FOURTH_PRODUCT_W)
    ) u_fourth (
        .i_a      (quartic_sum_r[order]),
        .i_b      (FACTOR_W'(MEAN_FACTOR)),
        .o_product(fourth_product[order])
    );
  end

  always_ff @(posedge i_clk) begin
    power_d_r <= power_r;
    for (int order = 0; order < 2; order++) begin
      logic [FOURTH_PRODUCT_W-1:0] rounded;
      rounded = fourth_product[order] + FOURTH_PRODUCT_W'(2 ** (MEAN_SHIFT - 1));
      fourth_r[order] <= LMS_FOURTH_W'(rounded >> MEAN_SHIFT);
    end
  end

  assign o_power  = power_d_r;
  assign o_fourth = fourth_r[i_qam64];

  // RUNNING POWER
  // (W + 8) >> 4 is written as (W >> 4) + W[3], so the update is one carry chain.
  logic [RUN_W-1:0] run_r;
  logic             loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      run_r    <= '0;
      loaded_r <= 1'b0;
    end else if (i_valid) begin
      loaded_r <= 1'b1;
      if (loaded_r) begin
        run_r <= run_r - (run_r >> RUN_SHIFT) - RUN_W'(run_r[RUN_SHIFT-1]) + RUN_W'(power_d_r);
      end else begin
        run_r <= RUN_W'(power_d_r) << RUN_SHIFT;
      end
    end
  end

  // POWER WINDOW
  logic [   ES_W-1:0] es;
  logic [LEVEL_W-1:0] low_level;
  logic [LEVEL_W-1:0] high_level;
  logic               below;
  logic               above;

  assign es = ES_W'(i_qam64 ? ES_QAM64 : ES_QAM16);

  bqk_lms_product #(
      .A_W  (WINDOW_W),
      .B_W  (ES_W),
      .OUT_W(LEVEL_W)
  ) u_low_level (
      .i_a      (i_low),
      .i_b      (es),
      .o_product(low_level)
  );

  bqk_lms_product #(
      .A_W  (WINDOW_W),
      .B_W  (ES_W),
      .OUT_W(LEVEL_W)
  ) u_high_level (
      .i_a      (i_high),
      .i_b      (es),
      .o_product(high_level)
  );

  // ENTRY LEVEL
  // LOW is multiplied by the constant SCALE*Es, so that no add sits between
  // the apply bypass and the compare. 2^SHIFT*W >= SCALE*LOW*Es*2^12 is
  // compared exactly as W >= SCALE*LOW*Es*2^(12-SHIFT).
  logic [ENTRY_ES_W-1:0] entry_es;
  logic [   ENTRY_W-1:0] entry_level;
  logic                  at_entry;

  assign entry_es = ENTRY_ES_W'(i_qam64 ? ENTRY_SCALE * ES_QAM64 : ENTRY_SCALE * ES_QAM16);

  bqk_lms_product #(
      .A_W  (WINDOW_W),
      .B_W  (ENTRY_ES_W),
      .OUT_W(ENTRY_W)
  ) u_entry_level (
      .i_a      (i_low),
      .i_b      (entry_es),
      .o_product(entry_level)
  );

  assign below = run_r < (RUN_W'(low_level) << WINDOW_SHIFT);
  assign above = run_r > (RUN_W'(high_level) << WINDOW_SHIFT);
  assign at_entry = run_r >= (RUN_W'(entry_level) << (WINDOW_SHIFT - ENTRY_SHIFT));

  assign o_below = loaded_r && below;
  assign o_at_entry = loaded_r && at_entry && !above;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Entry level again from the LOW product, wide enough for any setting
  localparam int unsigned CHECK_W = RUN_W + ENTRY_SHIFT + $clog2(ENTRY_SCALE + 1);
  logic entry_reference;

  assign entry_reference = (CHECK_W'(run_r) << ENTRY_SHIFT)
      >= CHECK_W'(ENTRY_SCALE) * (CHECK_W'(low_level) << WINDOW_SHIFT);

  initial begin
    assert (SYMBOLS * MEAN_FACTOR < 2 ** (MEAN_SHIFT + 1))
    else $error("bqk_lms_block_power: mean factor too large for the power width");
    assert (ENTRY_SCALE >= 2 ** ENTRY_SHIFT && ENTRY_SHIFT <= WINDOW_SHIFT)
    else $error("bqk_lms_block_power: entry level below LOW or finer than W");
    assert (ENTRY_W + WINDOW_SHIFT - ENTRY_SHIFT <= RUN_W)
    else $error("bqk_lms_block_power: entry level too wide for the running power");
  end

  a_run_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_MAX);

  a_window_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_below && o_at_entry));

  a_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r |-> !o_below && !o_at_entry);

  a_entry_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loaded_r && !above |-> o_at_entry == entry_reference);

  a_window_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) i_valid |-> !$isunknown(
      {o_below, o_at_entry}
  ));
`endif

endmodule
