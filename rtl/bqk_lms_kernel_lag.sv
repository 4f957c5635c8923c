// Centred lag product of two samples, x[c+a] conj(x[c+b]) less its running mean.
module bqk_lms_kernel_lag
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
(
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_early_i,  // x[c+a], taken plain
    input  logic [FIELD_W-1:0] i_early_q,
    input  logic [FIELD_W-1:0] i_late_i,   // x[c+b], conjugated
    input  logic [FIELD_W-1:0] i_late_q,
    input  logic [ MEAN_W-1:0] i_mean_i,   // mean of the lag, LSB 2^-14
    input  logic [ MEAN_W-1:0] i_mean_q,
    output logic [ TERM_W-1:0] o_w_i,      // centred term, signed 3.9
    output logic [ TERM_W-1:0] o_w_q
);

  // The difference of two 21-bit values and the rounding half fit in 23 bits
  localparam int unsigned DIFF_W = LAG_W + 2;
  localparam int unsigned SHIFTED_W = DIFF_W - TERM_SHIFT;
  localparam logic signed [DIFF_W-1:0] HALF = DIFF_W'(1) <<< (TERM_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] TERM_MAX = SHIFTED_W'(2 ** (TERM_W - 1) - 1);
  localparam logic signed [SHIFTED_W-1:0] TERM_MIN = -SHIFTED_W'(2 ** (TERM_W - 1));

  function automatic logic [TERM_W-1:0] centre(input logic signed [DIFF_W-1:0] product,
                                               input logic [MEAN_W-1:0] mean);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'((product - DIFF_W'($signed(mean)) + HALF) >>> TERM_SHIFT);
    if (shifted > TERM_MAX) return TERM_W'(TERM_MAX);
    if (shifted < TERM_MIN) return TERM_W'(TERM_MIN);
    return TERM_W'(shifted);
  endfunction

  // PRODUCTS, MEAN AND ROUNDING
  // The four products, the mean and the half go into one carry-save tree
  // with a single carry-propagate add ahead of the saturation.
  logic signed [DIFF_W-1:0] early_i;
  logic signed [DIFF_W-1:0] early_q;
  logic signed [DIFF_W-1:0] late_i;
  logic signed [DIFF_W-1:0] late_q;
  logic signed [DIFF_W-1:0] lag_i;
  logic signed [DIFF_W-1:0] lag_q;

  assign early_i = DIFF_W'($signed(i_early_i));
  assign early_q = DIFF_W'($signed(i_early_q));
  assign late_i  = DIFF_W'($signed(i_late_i));
  assign late_q  = DIFF_W'($signed(i_late_q));
  assign lag_i   = early_i * late_i + early_q * late_q;
  assign lag_q   = early_q * late_i - early_i * late_q;

  always_ff @(posedge i_clk) begin
    o_w_i <= centre(lag_i, i_mean_i);
    o_w_q <= centre(lag_q, i_mean_q);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The exact lag product is a 21-bit value, as the kernel's own
  a_lag_range :
  assert property (@(posedge i_clk) !$isunknown(
      {i_early_i, i_early_q, i_late_i, i_late_q}
  ) |-> lag_i == DIFF_W'(LAG_W'(lag_i)) && lag_q == DIFF_W'(LAG_W'(lag_q)))
  else $error("lag product outside %0d bits", LAG_W);
`endif

endmodule
