// Slow AGC loop that settles the mean intensity at IREF.
module bqk_agc
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_soft_rst,
    input  logic                         i_valid,
    input  logic                         i_apply,
    input  logic [ LANES-1:0][INT_W-1:0] i_int,
    input  logic [       3:0]            i_loop_shift,
    input  logic                         i_freeze,
    input  logic                         i_override,
    input  logic [GAIN_W-1:0]            i_gain_set,
    output logic [GAIN_W-1:0]            o_gain
);

  localparam int unsigned GROUP = 14;
  localparam int unsigned GROUPS = LANES / GROUP;
  localparam int unsigned PART_W = INT_W + $clog2(GROUP);
  localparam int unsigned SUM_W = INT_W + $clog2(LANES) + 1;
  localparam int unsigned ERR_W = SUM_W + 1;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned MEAN_FRAC = 16;  // mean error and accumulator extra fraction
  localparam int unsigned LANES_LOG = $clog2(LANES);
  localparam int unsigned RECIP_SHIFT = MEAN_FRAC - 1 + LANES_LOG;
  localparam int unsigned RECIP = ((1 << (RECIP_SHIFT + 1)) + LANES) / (2 * LANES);
  localparam int unsigned RECIP_W = MEAN_FRAC + 2;
  localparam int unsigned MEAN_SHIFT = RECIP_SHIFT - MEAN_FRAC;
  localparam int unsigned PROD_W = ERR_W + RECIP_W;
  localparam int unsigned MEAN_W = INT_W + 1 + MEAN_FRAC;
  localparam int unsigned ACC_W = GAIN_W + MEAN_FRAC;
  localparam int unsigned NEXT_W = (ACC_W > MEAN_W + 1 ? ACC_W : MEAN_W + 1) + 1;
  localparam logic signed [ERR_W-1:0] TARGET = ERR_W'(IREF * LANES);
  localparam logic signed [RECIP_W-1:0] RECIP_VALUE = RECIP_W'(RECIP);
  localparam logic signed [PROD_W-1:0] MEAN_ROUND = PROD_W'(1) <<< (MEAN_SHIFT - 1);
  localparam logic [ACC_W-1:0] ACC_INIT = ACC_W'(1 << (GAIN_FRAC + MEAN_FRAC));
  localparam logic signed [NEXT_W-1:0] ACC_MAX = NEXT_W'((1 << ACC_W) - 1);
  localparam logic [SHIFT_W-1:0] SHIFT_RESET = 4'd9;
  localparam logic [GAIN_W-1:0] GAIN_SET_RESET = GAIN_W'(1 << GAIN_FRAC);

  // PARTIAL SUMS
  logic [GROUPS-1:0][PART_W-1:0] part_r;
  logic                          valid_part_r;
  logic                          apply_part_r;

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      logic signed [PART_W-1:0] part;
      part = '0;
      for (int lane = 0; lane < GROUP; lane++) begin
        part = part + PART_W'($signed(i_int[group*GROUP+lane]));
      end
      part_r[group] <= part;
    end
  end

  // BLOCK ERROR
  logic signed [  SUM_W-1:0] block_sum;
  logic signed [  ERR_W-1:0] error_r;
  logic                      valid_error_r;
  logic                      apply_error_r;
  logic        [SHIFT_W-1:0] loop_shift_r;

  always_comb begin
    block_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      block_sum = block_sum + SUM_W'($signed(part_r[group]));
    end
  end

  always_ff @(posedge i_clk) begin
    error_r <= TARGET - ERR_W'(block_sum);
  end

  // MEAN ERROR PER SAMPLE
  logic signed [PROD_W-1:0] mean_product;
  logic signed [MEAN_W-1:0] mean_r;
  logic                     valid_mean_r;
  logic                     apply_mean_r;

  assign mean_product = PROD_W'(error_r) * PROD_W'(RECIP_VALUE);

  always_ff @(posedge i_clk) begin
    mean_r <= MEAN_W'((mean_product + MEAN_ROUND) >>> MEAN_SHIFT);
  end

  // loop shift for the tagged slot entering the mean stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_shift_r <= SHIFT_RESET;
    end else if (apply_error_r) begin
      loop_shift_r <= i_loop_shift;
    end
  end

  // ROUNDED STEP
  logic signed [  MEAN_W:0] round_add;
  logic signed [  MEAN_W:0] step;
  logic signed [  MEAN_W:0] step_r;
  logic                     valid_step_r;
  logic                     freeze_r;
  logic                     override_r;
  logic        [GAIN_W-1:0] gain_set_r;

  always_comb begin
    round_add = (loop_shift_r == '0) ? '0 : (MEAN_W + 1)'(1) <<< (loop_shift_r - 1'b1);
    step = ((MEAN_W + 1)'(mean_r) + round_add) >>> loop_shift_r;
  end

  always_ff @(posedge i_clk) begin
    step_r <= step;
  end

  // update settings for the tagged slot entering the step stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r   <= 1'b0;
      override_r <= 1'b0;
      gain_set_r <= GAIN_SET_RESET;
    end else if (apply_mean_r) begin
      freeze_r   <= i_freeze;
      override_r <= i_override;
      gain_set_r <= i_gain_set;
    end
  end

  // ACCUMULATOR
  logic        [ ACC_W-1:0] acc_r;
  logic signed [NEXT_W-1:0] acc_sum;

  assign acc_sum = NEXT_W'($signed({1'b0, acc_r})) + NEXT_W'(step_r);

  // A soft reset keeps the gain, which describes the optical input level.
  // Restarting at 1.0 would leave the field low long after the LMS hold ends.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= ACC_INIT;
    end else if (i_soft_rst) begin
      acc_r <= acc_r;
    end else if (override_r) begin
      acc_r <= {gain_set_r, MEAN_FRAC'(0)};
    end else if (valid_step_r && !freeze_r) begin
      if (acc_sum < 0) begin
        acc_r <= '0;
      end else if (acc_sum > ACC_MAX) begin
        acc_r <= '1;
      end else begin
        acc_r <= ACC_W'(acc_sum);
      end
    end
  end

  assign o_gain = acc_r[ACC_W-1-:GAIN_W];

  // VALID AND TAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_part_r  <= 1'b0;
      valid_error_r <= 1'b0;
      valid_mean_r  <= 1'b0;
      valid_step_r  <= 1'b0;
      apply_part_r  <= 1'b0;
      apply_error_r <= 1'b0;
      apply_mean_r  <= 1'b0;
    end else begin
      valid_part_r  <= i_valid & ~i_soft_rst;
      valid_error_r <= valid_part_r & ~i_soft_rst;
      valid_mean_r  <= valid_error_r & ~i_soft_rst;
      valid_step_r  <= valid_mean_r & ~i_soft_rst;
      apply_part_r  <= i_apply;
      apply_error_r <= apply_part_r;
      apply_mean_r  <= apply_error_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_soft_rst |=> $stable(acc_r))
  else $error("gain moved during a soft reset");

  assert property (@(posedge i_clk) !i_rst_n |=> acc_r == ACC_INIT && !valid_step_r)
  else $error("gain loop not reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_rst_n && !i_soft_rst && !override_r && (!valid_step_r || freeze_r) |=> $stable(
      acc_r
  ))
  else $error("gain moved without a valid update");
`endif

endmodule
