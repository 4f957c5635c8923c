// Centred square |x[c+a]|^2 less the running mean of lag zero.
module bqk_lms_kernel_square
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
(
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_x_i,
    input  logic [FIELD_W-1:0] i_x_q,
    input  logic [ MEAN_W-1:0] i_mean,  // mean of |x|^2, LSB 2^-14
    output logic [ TERM_W-1:0] o_w      // centred term, signed 3.9, real
);

  localparam int unsigned DIFF_W = LAG_W + 2;
  localparam int unsigned SHIFTED_W = DIFF_W - TERM_SHIFT;
  localparam logic signed [DIFF_W-1:0] HALF = DIFF_W'(1) <<< (TERM_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] TERM_MAX = SHIFTED_W'(2 ** (TERM_W - 1) - 1);
  localparam logic signed [SHIFTED_W-1:0] TERM_MIN = -SHIFTED_W'(2 ** (TERM_W - 1));

  // SQUARES, MEAN AND ROUNDING
  logic signed [   DIFF_W-1:0] x_i;
  logic signed [   DIFF_W-1:0] x_q;
  logic signed [   DIFF_W-1:0] power;
  logic signed [SHIFTED_W-1:0] shifted;

  assign x_i = DIFF_W'($signed(i_x_i));
  assign x_q = DIFF_W'($signed(i_x_q));
  assign power = x_i * x_i + x_q * x_q;
  assign shifted = SHIFTED_W'((power - DIFF_W'($signed(i_mean)) + HALF) >>> TERM_SHIFT);

  always_ff @(posedge i_clk) begin
    if (shifted > TERM_MAX) begin
      o_w <= TERM_W'(TERM_MAX);
    end else if (shifted < TERM_MIN) begin
      o_w <= TERM_W'(TERM_MIN);
    end else begin
      o_w <= TERM_W'(shifted);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_square_range :
  assert property (@(posedge i_clk) !$isunknown(
      {i_x_i, i_x_q}
  ) |-> power >= 0 && power < (DIFF_W'(1) <<< (LAG_W - 1)))
  else $error("square outside the lag product range");
`endif

endmodule
