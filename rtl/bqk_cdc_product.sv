// Product of one bin with its coefficient, three multiplies, rounded and saturated once.
module bqk_cdc_product
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned IN_W = 21  // bin and result I/Q width
) (
    input  logic                            i_clk,
    input  logic                            i_check,  // the multiply stage holds a valid block
    input  logic                            i_bank,   // bank of the block on i_x_i and i_x_q
    input  logic [IN_W-1:0]                 i_x_i,
    input  logic [IN_W-1:0]                 i_x_q,
    input  logic [     1:0][CDC_COEF_W-1:0] i_c,      // c of bank 0 and bank 1
    input  logic [     1:0][  CDC_COEF_W:0] i_minus,  // d - c
    input  logic [     1:0][  CDC_COEF_W:0] i_plus,   // c + d
    output logic [IN_W-1:0]                 o_y_i,
    output logic [IN_W-1:0]                 o_y_q,
    output logic                            o_sat
);

  // WIDTHS
  // Products and sums wrap in SUM_W bits. Both results fit, so they are exact.
  localparam int unsigned PRE_W = IN_W + 1;
  localparam int unsigned SUM_W = IN_W + CDC_COEF_W;
  localparam int unsigned WIDE_W = IN_W + CDC_COEF_W + 2;
  localparam int unsigned ROUND_W = SUM_W - CDC_COEF_FRAC;
  localparam logic [SUM_W-1:0] HALF = SUM_W'(1) << (CDC_COEF_FRAC - 1);
  localparam logic [IN_W-1:0] MAX_VALUE = {1'b0, {(IN_W - 1) {1'b1}}};
  localparam logic [IN_W-1:0] MIN_VALUE = {1'b1, {(IN_W - 1) {1'b0}}};

  // PRE-ADD AND BANK SELECT
  logic [      IN_W-1:0] a_r;
  logic [      IN_W-1:0] b_r;
  logic [     PRE_W-1:0] sum_r;
  logic [CDC_COEF_W-1:0] coef_c_r;
  logic [  CDC_COEF_W:0] coef_minus_r;
  logic [  CDC_COEF_W:0] coef_plus_r;

  always_ff @(posedge i_clk) begin
    a_r          <= i_x_i;
    b_r          <= i_x_q;
    sum_r        <= PRE_W'(signed'(i_x_i)) + PRE_W'(signed'(i_x_q));
    coef_c_r     <= i_c[i_bank];
    coef_minus_r <= i_minus[i_bank];
    coef_plus_r  <= i_plus[i_bank];
  end

  // MULTIPLIES
  /* verilator lint_off UNUSEDSIGNAL */
  // The top bits of each product wrap away.
  logic signed [PRE_W+CDC_COEF_W-1:0] product_1;
  logic signed [PRE_W+CDC_COEF_W-1:0] product_2;
  logic signed [PRE_W+CDC_COEF_W-1:0] product_3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           SUM_W-1:0] k1_r;
  logic        [           SUM_W-1:0] k2_r;
  logic        [           SUM_W-1:0] k3_r;

  assign product_1 = signed'(sum_r) * signed'(coef_c_r);
  assign product_2 = signed'(a_r) * signed'(coef_minus_r);
  assign product_3 = signed'(b_r) * signed'(coef_plus_r);

  always_ff @(posedge i_clk) begin
    k1_r <= product_1[SUM_W-1:0];
    k2_r <= product_2[SUM_W-1:0];
    k3_r <= product_3[SUM_W-1:0];
  end

  // SUM, ROUNDING AND SATURATION
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below the rounding point only feed the carry.
  logic [SUM_W-1:0] sum_i;
  logic [SUM_W-1:0] sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROUND_W-1:0] round_i;
  logic [ROUND_W-1:0] round_q;
  logic over_i;
  logic over_q;
  logic [IN_W-1:0] y_i_r;
  logic [IN_W-1:0] y_q_r;
  logic sat_r;

  assign sum_i   = k1_r - k3_r + HALF;
  assign sum_q   = k1_r + k2_r + HALF;
  assign round_i = sum_i[SUM_W-1:CDC_COEF_FRAC];
  assign round_q = sum_q[SUM_W-1:CDC_COEF_FRAC];
  assign over_i  = (round_i[ROUND_W-1:IN_W-1] != '0) && (round_i[ROUND_W-1:IN_W-1] != '1);
  assign over_q  = (round_q[ROUND_W-1:IN_W-1] != '0) && (round_q[ROUND_W-1:IN_W-1] != '1);

  always_ff @(posedge i_clk) begin
    if (over_i) begin
      y_i_r <= round_i[ROUND_W-1] ? MIN_VALUE : MAX_VALUE;
    end else begin
      y_i_r <= round_i[IN_W-1:0];
    end
    if (over_q) begin
      y_q_r <= round_q[ROUND_W-1] ? MIN_VALUE : MAX_VALUE;
    end else begin
      y_q_r <= round_q[IN_W-1:0];
    end
    sat_r <= over_i || over_q;
  end

  assign o_y_i = y_i_r;
  assign o_y_q = y_q_r;
  assign o_sat = sat_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The three multiplies against the plain complex product at full width.
  logic signed [WIDE_W-1:0] wide_a;
  logic signed [WIDE_W-1:0] wide_b;
  logic signed [WIDE_W-1:0] wide_c;
  logic signed [WIDE_W-1:0] wide_d;
  logic signed [WIDE_W-1:0] direct_re;
  logic signed [WIDE_W-1:0] direct_im;
  logic [SUM_W-1:0] gauss_re;
  logic [SUM_W-1:0] gauss_im;

  assign wide_a = WIDE_W'(signed'(a_r));
  assign wide_b = WIDE_W'(signed'(b_r));
  assign wide_c = WIDE_W'(signed'(coef_c_r));
  assign wide_d = WIDE_W'(signed'(coef_plus_r)) - wide_c;
  assign direct_re = wide_c * wide_a - wide_d * wide_b;
  assign direct_im = wide_d * wide_a + wide_c * wide_b;
  assign gauss_re = product_1[SUM_W-1:0] - product_3[SUM_W-1:0];
  assign gauss_im = product_1[SUM_W-1:0] + product_2[SUM_W-1:0];

  a_coefficient_pair :
  assert property (@(posedge i_clk) i_check |-> WIDE_W'(signed'(coef_minus_r)) == wide_d - wide_c)
  else $error("stored d - c does not match c + d");

  a_gauss_real :
  assert property (@(posedge i_clk) i_check |-> WIDE_W'(signed'(gauss_re)) == direct_re)
  else $error("real part of the H product is not exact in %0d bits", SUM_W);

  a_gauss_imag :
  assert property (@(posedge i_clk) i_check |-> WIDE_W'(signed'(gauss_im)) == direct_im)
  else $error("imaginary part of the H product is not exact in %0d bits", SUM_W);
`endif

endmodule
