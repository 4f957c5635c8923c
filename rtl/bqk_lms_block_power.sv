// Mean power of each FFE output block and its running mean for the LMS mode switch.
module bqk_lms_block_power
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_soft_rst,
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,       // every block slot
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input  logic                                  i_valid,     // block on i_zc, 4 cycles on
    input  logic                                  i_qam64,     // order of that block
    input  logic [      WINDOW_W-1:0]             i_low,       // window in effect
    input  logic [      WINDOW_W-1:0]             i_high,
    output logic [ BLOCK_POWER_W-1:0]             o_power,     // Pn of the block on i_zc
    output logic                                  o_below,     // running power below LOW
    output logic                                  o_inside     // running power in the window
);

  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned SQUARE_W = 2 * SOFT_W;  // a^2 + b^2, unsigned
  localparam int unsigned GROUP_SYMBOLS = 8;
  localparam int unsigned GROUPS = (SYMBOLS + GROUP_SYMBOLS - 1) / GROUP_SYMBOLS;
  localparam int unsigned GROUP_W = SQUARE_W + $clog2(GROUP_SYMBOLS);
  localparam int unsigned SUM_W = SQUARE_W + $clog2(SYMBOLS);
  localparam int unsigned MEAN_SHIFT = 16;
  localparam int unsigned MEAN_FACTOR = (2 ** (MEAN_SHIFT + 1) + SYMBOLS) / (2 * SYMBOLS);
  localparam int unsigned FACTOR_W = $clog2(MEAN_FACTOR + 1);
  localparam int unsigned PRODUCT_W = SUM_W + FACTOR_W;
  localparam int unsigned POWER_FRAC = 14;
  localparam int unsigned RUN_SHIFT = 4;  // running mean over 2^RUN_SHIFT blocks
  localparam int unsigned RUN_W = BLOCK_POWER_W + RUN_SHIFT;
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(2 ** BLOCK_POWER_W - 1) << RUN_SHIFT;
  localparam int unsigned WINDOW_FRAC = 6;
  localparam int unsigned WINDOW_SHIFT = POWER_FRAC + RUN_SHIFT - WINDOW_FRAC;
  localparam int unsigned LEVEL_W = WINDOW_W + $clog2(ES_QAM64 + 1);  // bound times Es

  // SYMBOL POWER
  logic [SYMBOLS-1:0][SQUARE_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SYMBOLS; j++) begin
      logic signed [SQUARE_W-1:0] wide_a;
      logic signed [SQUARE_W-1:0] wide_b;
      wide_a = SQUARE_W'($signed(i_z_i[j]));
      wide_b = SQUARE_W'($signed(i_z_q[j]));
      square_r[j] <= wide_a * wide_a + wide_b * wide_b;
    end
  end

  // GROUP SUMS
  logic [GROUPS-1:0][GROUP_W-1:0] group_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP_W-1:0] sum;
      sum = '0;
      for (int n = 0; n < GROUP_SYMBOLS; n++) begin
        if (g * GROUP_SYMBOLS + n < SYMBOLS) begin
          sum = sum + GROUP_W'(square_r[g*GROUP_SYMBOLS+n]);
        end
      end
      group_r[g] <= sum;
    end
  end

  // BLOCK SUM
  logic [SUM_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int g = 0; g < GROUPS; g++) begin
      sum = sum + SUM_W'(group_r[g]);
    end
    sum_r <= sum;
  end

  // MEAN PER SYMBOL
  logic [BLOCK_POWER_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    logic [PRODUCT_W-1:0] product;
    product = PRODUCT_W'(sum_r) * PRODUCT_W'(MEAN_FACTOR) + PRODUCT_W'(2 ** (MEAN_SHIFT - 1));
    power_r <= BLOCK_POWER_W'(product >> MEAN_SHIFT);
  end

  assign o_power = power_r;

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
        run_r <= run_r - (run_r >> RUN_SHIFT) - RUN_W'(run_r[RUN_SHIFT-1]) + RUN_W'(power_r);
      end else begin
        run_r <= RUN_W'(power_r) << RUN_SHIFT;
      end
    end
  end

  // POWER WINDOW
  logic [LEVEL_W-1:0] low_level;
  logic [LEVEL_W-1:0] high_level;
  logic               below;
  logic               above;

  assign low_level = LEVEL_W'(i_low) * LEVEL_W'(i_qam64 ? ES_QAM64 : ES_QAM16);
  assign high_level = LEVEL_W'(i_high) * LEVEL_W'(i_qam64 ? ES_QAM64 : ES_QAM16);
  assign below = run_r < (RUN_W'(low_level) << WINDOW_SHIFT);
  assign above = run_r > (RUN_W'(high_level) << WINDOW_SHIFT);

  assign o_below = loaded_r && below;
  assign o_inside = loaded_r && !below && !above;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SYMBOLS * MEAN_FACTOR < 2 ** (MEAN_SHIFT + 1))
    else $error("bqk_lms_block_power: mean factor too large for the power width");
  end

  a_run_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_MAX);

  a_window_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_below && o_inside));

  a_unloaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !loaded_r |-> !o_below && !o_inside);

  a_window_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) i_valid |-> !$isunknown(
      {o_below, o_inside}
  ));
`endif

endmodule
