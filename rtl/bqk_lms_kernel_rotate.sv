// Centred term turned by the rotation of its centre sample, R w with R = C - jS, rounded once.
module bqk_lms_kernel_rotate
  import bqk_volterra_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_check,  // the inputs belong to a valid block
    input  logic [TERM_W-1:0] i_w_i,
    input  logic [TERM_W-1:0] i_w_q,    // zero for the real terms of lag zero
    input  logic [ ROT_W-1:0] i_cos,    // 1.0 is 256
    input  logic [ ROT_W-1:0] i_sin,
    output logic [GROT_W-1:0] o_r_i,    // LSB 2^-9
    output logic [GROT_W-1:0] o_r_q
);

  localparam int unsigned PRODUCT_W = TERM_W + ROT_W + 1;  // two products summed
  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (GROT_SHIFT - 1);

  // PRODUCTS AND ROUNDING
  logic signed [PRODUCT_W-1:0] w_i;
  logic signed [PRODUCT_W-1:0] w_q;
  logic signed [PRODUCT_W-1:0] cosine;
  logic signed [PRODUCT_W-1:0] sine;
  logic signed [PRODUCT_W-1:0] turned_i;
  logic signed [PRODUCT_W-1:0] turned_q;

  assign w_i      = PRODUCT_W'($signed(i_w_i));
  assign w_q      = PRODUCT_W'($signed(i_w_q));
  assign cosine   = PRODUCT_W'($signed(i_cos));
  assign sine     = PRODUCT_W'($signed(i_sin));
  assign turned_i = w_i * cosine + w_q * sine + HALF;
  assign turned_q = w_q * cosine - w_i * sine + HALF;

  always_ff @(posedge i_clk) begin
    o_r_i <= GROT_W'(turned_i >>> GROT_SHIFT);
    o_r_q <= GROT_W'(turned_q >>> GROT_SHIFT);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // |R| stays near 1.0, so the rounded term needs no saturation
  function automatic logic fits(input logic signed [PRODUCT_W-1:0] turned);
    return (turned >>> GROT_SHIFT) == PRODUCT_W'($signed(GROT_W'(turned >>> GROT_SHIFT)));
  endfunction

  a_rotated_range :
  assert property (@(posedge i_clk) i_check |-> fits(turned_i) && fits(turned_q))
  else $error("rotated term outside %0d bits", GROT_W);
`endif

endmodule
