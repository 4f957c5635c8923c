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

  // ROW CONSTANTS
  // The top bit of each Booth row is inverted in place of its sign
  // extension, and one constant per multiply takes the difference. The
  // rounding half goes into the constants of k2 and -k3, so each part holds
  // it once. Coverage is off down to the partial products, because these
  // functions only give constants and sizes during elaboration.
  /* verilator coverage_off */
  function automatic logic [SUM_W-1:0] row_constant(input int unsigned row_w,
                                                    input int unsigned digits, input bit rounded);
    logic [SUM_W-1:0] total;
    total = rounded ? HALF : '0;
    for (int unsigned digit = 0; digit < digits; digit++) begin
      total = total - (SUM_W'(1) << (row_w - 1 + 2 * digit));
    end
    return total;
  endfunction

  // Bits of the carry-ins of negated rows.
  function automatic logic [SUM_W-1:0] carry_in_mask(input int unsigned digits);
    logic [SUM_W-1:0] mask;
    mask = '0;
    for (int unsigned digit = 0; digit < digits; digit++) mask[2*digit] = 1'b1;
    return mask;
  endfunction

  // TREE SIZE
  function automatic int unsigned level_size(input int unsigned rows, input int unsigned level);
    int unsigned size;
    size = rows;
    for (int unsigned k = 0; k < level; k++) begin
      size = 2 * (size / 3) + size % 3;
    end
    return size;
  endfunction

  function automatic int unsigned level_count(input int unsigned rows);
    int unsigned level;
    level = 0;
    while (level_size(rows, level) > 2) level++;
    return level;
  endfunction

  // First node of each level in the flat node array.
  function automatic int unsigned level_base(input int unsigned rows, input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned k = 0; k < level; k++) base = base + level_size(rows, k);
    return base;
  endfunction
  /* verilator coverage_on */

  // PARTIAL PRODUCTS
  // Each multiply is radix-4 Booth rows of its coefficient, reduced by a
  // carry-save tree. The rows of k3 take the negated coefficient, so both
  // parts are sums: re = k1 + (-k3), im = k1 + k2.
  localparam int unsigned MULTIPLIES = 3;
  localparam int unsigned M_K1 = 0;
  localparam int unsigned M_K2 = 1;
  localparam int unsigned M_K3 = 2;

  logic [MULTIPLIES-1:0][SUM_W-1:0] tree_sum;
  logic [MULTIPLIES-1:0][SUM_W-1:0] tree_carry;

  for (genvar index = 0; index < MULTIPLIES; index++) begin : g_multiply
    localparam int unsigned X_W = (index == M_K1) ? PRE_W : IN_W;
    localparam int unsigned Y_W = (index == M_K1) ? CDC_COEF_W : CDC_COEF_W + 1;
    localparam int unsigned DIGITS = (Y_W + 1) / 2;
    localparam int unsigned ROW_W = X_W + 1;
    localparam bit NEGATE = index == M_K3;
    localparam bit ROUNDED = index != M_K1;
    localparam int unsigned ROWS = DIGITS + 1;
    localparam logic [SUM_W-1:0] CONSTANT = row_constant(ROW_W, DIGITS, ROUNDED);

    // Operands
    logic [   X_W-1:0] x;
    logic [2*DIGITS:0] y;  // coefficient, sign-extended, with a zero below

    if (index == M_K1) begin : g_k1
      assign x = sum_r;
      assign y = {(2 * DIGITS)'(signed'(coef_c_r)), 1'b0};
    end else if (index == M_K2) begin : g_k2
      assign x = a_r;
      assign y = {(2 * DIGITS)'(signed'(coef_minus_r)), 1'b0};
    end else begin : g_k3
      assign x = b_r;
      assign y = {(2 * DIGITS)'(signed'(coef_plus_r)), 1'b0};
    end

    // Booth rows
    logic [  ROWS-1:0][SUM_W-1:0] rows;
    logic [DIGITS-1:0]            negative;

    logic [ ROW_W-1:0]            single;
    logic [ ROW_W-1:0]            double;

    assign single = ROW_W'(signed'(x));
    assign double = {x, 1'b0};

    // A zero digit gives a zero row with no carry-in, whatever its sign bit.
    for (genvar digit = 0; digit < DIGITS; digit++) begin : g_digit
      logic             one;
      logic             two;
      logic             plus_one;
      logic             minus_one;
      logic             plus_two;
      logic             minus_two;
      logic [ROW_W-1:0] signed_row;

      assign one = y[2*digit+1] ^ y[2*digit];
      assign two = (y[2*digit+2] & ~y[2*digit+1] & ~y[2*digit]) |
          (~y[2*digit+2] & y[2*digit+1] & y[2*digit]);
      assign negative[digit] = (y[2*digit+2] ^ NEGATE) & (one | two);
      assign plus_one = one & ~negative[digit];
      assign minus_one = one & negative[digit];
      assign plus_two = two & ~negative[digit];
      assign minus_two = two & negative[digit];
      assign signed_row = (single & {ROW_W{plus_one}}) | (~single & {ROW_W{minus_one}}) |
          (double & {ROW_W{plus_two}}) | (~double & {ROW_W{minus_two}});
      assign rows[digit] = SUM_W'({~signed_row[ROW_W-1], signed_row[ROW_W-2:0]}) << (2 * digit);
    end

    // The carry-ins of the negated rows sit at even bits below the constant.
    logic [SUM_W-1:0] carry_ins;

    always_comb begin
      carry_ins = '0;
      for (int unsigned digit = 0; digit < DIGITS; digit++) begin
        carry_ins[2*digit] = negative[digit];
      end
    end

    assign rows[DIGITS] = CONSTANT | carry_ins;

    // Carry-save tree
    localparam int unsigned LEVELS = level_count(ROWS);
    localparam int unsigned NODES = level_base(ROWS, LEVELS + 1);
    logic [SUM_W-1:0] node[NODES];

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign node[row] = rows[row];
    end

    for (genvar level = 1; level <= LEVELS; level++) begin : g_level
      localparam int unsigned FROM = level_base(ROWS, level - 1);
      localparam int unsigned TO = level_base(ROWS, level);
      localparam int unsigned GROUPS = level_size(ROWS, level - 1) / 3;
      localparam int unsigned REST = level_size(ROWS, level - 1) % 3;
      for (genvar group = 0; group < GROUPS; group++) begin : g_full_adder
        logic [SUM_W-1:0] p;
        logic [SUM_W-1:0] q;
        logic [SUM_W-1:0] r;
        assign p = node[FROM+3*group];
        assign q = node[FROM+3*group+1];
        assign r = node[FROM+3*group+2];
        assign node[TO+2*group] = p ^ q ^ r;
        assign node[TO+2*group+1] = ((p & q) | (p & r) | (q & r)) << 1;
      end
      for (genvar pass = 0; pass < REST; pass++) begin : g_pass
        assign node[TO+2*GROUPS+pass] = node[FROM+3*GROUPS+pass];
      end
    end

    assign tree_sum[index]   = node[NODES-2];
    assign tree_carry[index] = node[NODES-1];

`ifndef SYNTHESIS
    if ((CONSTANT & carry_in_mask(DIGITS)) != '0) begin : g_constant_error
      $error("constant row of multiply %0d overlaps its carry-ins", index);
    end
`endif
  end

  // PART TREES
  // Two 3:2 levels add the rows of k1 to those of -k3 and of k2.
  function automatic logic [1:0][SUM_W-1:0] add_four(
      input logic [SUM_W-1:0] p, input logic [SUM_W-1:0] q, input logic [SUM_W-1:0] r,
      input logic [SUM_W-1:0] t);
    logic [SUM_W-1:0] first_sum;
    logic [SUM_W-1:0] first_carry;
    logic [1:0][SUM_W-1:0] result;
    first_sum   = p ^ q ^ r;
    first_carry = ((p & q) | (p & r) | (q & r)) << 1;
    result[0]   = first_sum ^ first_carry ^ t;
    result[1]   = ((first_sum & first_carry) | (first_sum & t) | (first_carry & t)) << 1;
    return result;
  endfunction

  logic [1:0][SUM_W-1:0] real_rows;
  logic [1:0][SUM_W-1:0] imag_rows;

  assign real_rows = add_four(tree_sum[M_K1], tree_carry[M_K1], tree_sum[M_K3], tree_carry[M_K3]);
  assign imag_rows = add_four(tree_sum[M_K1], tree_carry[M_K1], tree_sum[M_K2], tree_carry[M_K2]);

  // SPLIT ADD
  // Only the carry out of the bits below the rounding point is added here,
  // and the rest of each part stays in two rows until the next stage. With
  // the whole add in this stage the path had no margin, because synthesis
  // builds the add as a ripple chain where the clock allows.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CDC_COEF_FRAC:0] real_low;
  logic [CDC_COEF_FRAC:0] imag_low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    ROUND_W-1:0] real_sum_r;
  logic [    ROUND_W-1:0] real_carry_r;
  logic                   real_low_r;
  logic [    ROUND_W-1:0] imag_sum_r;
  logic [    ROUND_W-1:0] imag_carry_r;
  logic                   imag_low_r;

  assign real_low = {1'b0, real_rows[0][CDC_COEF_FRAC-1:0]} +
      {1'b0, real_rows[1][CDC_COEF_FRAC-1:0]};
  assign imag_low = {1'b0, imag_rows[0][CDC_COEF_FRAC-1:0]} +
      {1'b0, imag_rows[1][CDC_COEF_FRAC-1:0]};

  always_ff @(posedge i_clk) begin
    real_sum_r   <= real_rows[0][SUM_W-1:CDC_COEF_FRAC];
    real_carry_r <= real_rows[1][SUM_W-1:CDC_COEF_FRAC];
    real_low_r   <= real_low[CDC_COEF_FRAC];
    imag_sum_r   <= imag_rows[0][SUM_W-1:CDC_COEF_FRAC];
    imag_carry_r <= imag_rows[1][SUM_W-1:CDC_COEF_FRAC];
    imag_low_r   <= imag_low[CDC_COEF_FRAC];
  end

  // SUM, ROUNDING AND SATURATION
  logic [ROUND_W-1:0] round_i;
  logic [ROUND_W-1:0] round_q;
  logic over_i;
  logic over_q;
  logic [IN_W-1:0] y_i_r;
  logic [IN_W-1:0] y_q_r;
  logic sat_r;

  assign round_i = real_sum_r + real_carry_r + ROUND_W'(real_low_r);
  assign round_q = imag_sum_r + imag_carry_r + ROUND_W'(imag_low_r);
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
  // Both parts against the plain complex product at full width.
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
  assign gauss_re = real_rows[0] + real_rows[1] - HALF;
  assign gauss_im = imag_rows[0] + imag_rows[1] - HALF;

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
