// Scaled, stepped and leaked increment of one kernel coefficient.
module bqk_lms_kernel_update
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned GRAD_W = 30
) (
    input  logic                   i_clk,
    input  logic                   i_check,    // the shift stage holds a valid block
    input  logic [     GRAD_W-1:0] i_g_i,      // gradient, LSB 2^-16
    input  logic [     GRAD_W-1:0] i_g_q,
    input  logic [    KNORM_W-1:0] i_factor,   // Fv, with the gradient
    input  logic [            5:0] i_shift,    // Rv, one cycle after the gradient
    input  logic [            4:0] i_leak,     // LEAK_SHIFT, with i_shift
    input  logic [KCOEF_ACC_W-1:0] i_acc_i,    // accumulator, with i_shift
    input  logic [KCOEF_ACC_W-1:0] i_acc_q,
    output logic [KCOEF_ACC_W-1:0] o_delta_i,  // two cycles after the gradient
    output logic [KCOEF_ACC_W-1:0] o_delta_q
);

  localparam int unsigned SCALED_W = GRAD_W + KNORM_W + 1;
  localparam int unsigned SUM_W = SCALED_W + 2;
  localparam int unsigned LEAK_W = KCOEF_ACC_W + 6;

  function automatic logic [KCOEF_ACC_W-1:0] sat_acc(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (KCOEF_ACC_W - 1) - 1)) return KCOEF_ACC_W'(2 ** (KCOEF_ACC_W - 1) - 1);
    if (value < -$signed(SUM_W'(2 ** (KCOEF_ACC_W - 1))))
      return KCOEF_ACC_W'(2 ** (KCOEF_ACC_W - 1));
    return value[KCOEF_ACC_W-1:0];
  endfunction

  // Both roundings add the bit below the cut as a carry, so the stage
  // has one carry-propagate add after the shifters.
  function automatic logic [KCOEF_ACC_W-1:0] increment(
      input logic [SCALED_W-1:0] scaled, input logic [5:0] shift, input logic [KCOEF_ACC_W-1:0] acc,
      input logic [4:0] leak_shift);
    logic signed [SUM_W-1:0] step;
    logic signed [SUM_W-1:0] leak;
    logic signed [LEAK_W-1:0] acc_wide;
    logic step_round;
    logic leak_round;
    acc_wide = LEAK_W'($signed(acc));
    step = SUM_W'($signed(scaled) >>> shift);
    step_round = 1'(scaled >> (shift - 6'd1));
    if (leak_shift == 5'd0) begin
      leak = '0;
      leak_round = 1'b0;
    end else begin
      leak = SUM_W'(acc_wide >>> leak_shift);
      leak_round = 1'(acc_wide >> (leak_shift - 5'd1));
    end
    return sat_acc(step + SUM_W'(step_round) - leak - SUM_W'(leak_round));
  endfunction

  // NORMALIZATION
  logic [SCALED_W-1:0] scaled_i_r;
  logic [SCALED_W-1:0] scaled_q_r;

  always_ff @(posedge i_clk) begin
    scaled_i_r <= $signed(i_g_i) * $signed({1'b0, i_factor});
    scaled_q_r <= $signed(i_g_q) * $signed({1'b0, i_factor});
  end

  // STEP, LEAKAGE AND SATURATION
  always_ff @(posedge i_clk) begin
    o_delta_i <= increment(scaled_i_r, i_shift, i_acc_i, i_leak);
    o_delta_q <= increment(scaled_q_r, i_shift, i_acc_q, i_leak);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) i_check |-> i_shift >= 6'd6 && i_shift < 6'(SCALED_W))
  else $error("kernel step shift out of range");
`endif

endmodule
