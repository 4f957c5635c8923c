// Sum of two constant products in one carry-save tree and one final add, rounded once.
module bqk_fft_product
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned OP_W        = 16,
    parameter int          CONST_A     = 4096,
    parameter int          CONST_B     = 0,
    parameter int unsigned ROUND_SHIFT = FFT_FRAC,
    parameter int unsigned OUT_W       = 16,
    parameter bit          SPLIT       = 1'b0       // register the tree, add in the next cycle
) (
    input  logic             i_clk,
    input  logic             i_valid,  // the operands, or with SPLIT the tree registers, are valid
    input  logic [ OP_W-1:0] i_a,
    /* verilator lint_off UNUSEDSIGNAL */
    // Unused where CONST_B is zero.
    input  logic [ OP_W-1:0] i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [OUT_W-1:0] o_value
);

  // WIDTHS
  localparam int unsigned ACC_W = OP_W + FFT_FRAC + 2;
  localparam int unsigned PRODUCTS = fft_digit_count(CONST_A) + fft_digit_count(CONST_B);

  // PARTIAL PRODUCT MAP
  // Index `index` runs over the nonzero digits of CONST_A, then of CONST_B.
  localparam int unsigned FIELD_DIGIT = 0;
  localparam int unsigned FIELD_POSITION = 1;
  localparam int unsigned FIELD_OPERAND = 2;

  localparam fft_digits_t DIGITS_A = fft_digits(CONST_A);
  localparam fft_digits_t DIGITS_B = fft_digits(CONST_B);

  // Coverage is off for the functions, because every parameter set holds its
  // own copy and calls them only with constants, each taking one path.
  /* verilator coverage_off */
  function automatic int product_field(input int unsigned index, input int unsigned field);
    int unsigned count;
    int digit;
    int result;
    count  = 0;
    result = 0;
    for (int unsigned k = 0; k < 2 * FFT_DIGITS; k++) begin
      if (k < FFT_DIGITS) begin
        digit = fft_digit_value(DIGITS_A[k]);
      end else begin
        digit = fft_digit_value(DIGITS_B[k-FFT_DIGITS]);
      end
      if (digit != 0) begin
        if (count == index) begin
          case (field)
            FIELD_DIGIT: result = digit;
            FIELD_POSITION: result = k % FFT_DIGITS;
            default: result = k / FFT_DIGITS;
          endcase
        end
        count++;
      end
    end
    return result;
  endfunction

  function automatic int unsigned product_shift(input int unsigned index);
    return 2 * product_field(index, FIELD_POSITION) +
        ((product_field(index, FIELD_DIGIT) == -2) ? 1 : 0);
  endfunction

  // Carry-ins of the inverted products and the rounding half LSB.
  function automatic logic [ACC_W-1:0] carry_constant();
    logic [ACC_W-1:0] total;
    int digit;
    total = ACC_W'(1) << (ROUND_SHIFT - 1);
    for (int unsigned k = 0; k < FFT_DIGITS; k++) begin
      digit = fft_digit_value(DIGITS_A[k]);
      if (digit < 0) total = total + (ACC_W'(1) << (2 * k + ((digit == -2) ? 1 : 0)));
      digit = fft_digit_value(DIGITS_B[k]);
      if (digit < 0) total = total + (ACC_W'(1) << (2 * k + ((digit == -2) ? 1 : 0)));
    end
    return total;
  endfunction

  // TREE SIZE
  function automatic int unsigned level_size(input int unsigned level);
    int unsigned size;
    size = PRODUCTS + 1;
    for (int unsigned k = 0; k < level; k++) begin
      size = 2 * (size / 3) + size % 3;
    end
    return size;
  endfunction

  function automatic int unsigned level_count();
    int unsigned level;
    level = 0;
    while (level_size(level) > 2) level++;
    return level;
  endfunction

  // First row of each level in the flat row array.
  function automatic int unsigned level_base(input int unsigned level);
    int unsigned base;
    base = 0;
    for (int unsigned k = 0; k < level; k++) base = base + level_size(k);
    return base;
  endfunction
  /* verilator coverage_on */

  localparam int unsigned LEVELS = level_count();
  localparam logic [ACC_W-1:0] CARRY_IN = carry_constant();

  // OPERANDS
  logic [ACC_W-1:0] a_wide;
  logic [ACC_W-1:0] b_wide;

  assign a_wide = ACC_W'(signed'(i_a));
  assign b_wide = ACC_W'(signed'(i_b));

  // CARRY-SAVE TREE
  // All levels share one row array, so no level refers to another by a
  // hierarchical name.
  localparam int unsigned ROWS = level_base(LEVELS + 1);
  logic [ACC_W-1:0] row[ROWS];

  for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
    localparam int unsigned SHIFT = product_shift(index);
    logic [ACC_W-1:0] operand;
    // The select depends on the index alone, so its coverage is off.
    /* verilator coverage_off */
    assign operand = (product_field(index, FIELD_OPERAND) == 1) ? b_wide : a_wide;
    /* verilator coverage_on */
    if (product_field(index, FIELD_DIGIT) < 0) begin : g_negative
      assign row[index] = ~operand << SHIFT;
    end else begin : g_positive
      assign row[index] = operand << SHIFT;
    end
  end
  assign row[PRODUCTS] = CARRY_IN;

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned FROM = level_base(level - 1);
    localparam int unsigned TO = level_base(level);
    localparam int unsigned GROUPS = level_size(level - 1) / 3;
    localparam int unsigned REST = level_size(level - 1) % 3;
    for (genvar group = 0; group < GROUPS; group++) begin : g_full_adder
      logic [ACC_W-1:0] x;
      logic [ACC_W-1:0] y;
      logic [ACC_W-1:0] z;
      assign x = row[FROM+3*group];
      assign y = row[FROM+3*group+1];
      assign z = row[FROM+3*group+2];
      assign row[TO+2*group] = x ^ y ^ z;
      assign row[TO+2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    for (genvar index = 0; index < REST; index++) begin : g_pass
      assign row[TO+2*GROUPS+index] = row[FROM+3*GROUPS+index];
    end
  end

  // FINAL ADD AND ROUNDING
  // The bits below the rounding point only feed the carry, and the top bits
  // are sign copies.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACC_W-1:0] full_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_W-1:0] value_r;

  assign full_sum = row[ROWS-2] + row[ROWS-1];

  if (SPLIT) begin : g_split
    // The register takes the low result bits with their carry and the top
    // TOP_W bits of both rows, which are added in the next cycle. With the
    // tree and the whole add in one cycle the path had no margin, because
    // synthesis builds the add as a ripple chain where the clock allows.
    localparam int unsigned TOP_W = FFT_SPLIT_W;
    localparam int unsigned LOW_W = ROUND_SHIFT + OUT_W - TOP_W;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [        LOW_W:0] low_sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [OUT_W-TOP_W-1:0] low_value_r;
    logic                   low_carry_r;
    logic [      TOP_W-1:0] top_sum_r;
    logic [      TOP_W-1:0] top_carry_r;
    logic [      TOP_W-1:0] top_value;

    assign low_sum = {1'b0, row[ROWS-2][LOW_W-1:0]} + {1'b0, row[ROWS-1][LOW_W-1:0]};

    always_ff @(posedge i_clk) begin
      low_value_r <= low_sum[LOW_W-1:ROUND_SHIFT];
      low_carry_r <= low_sum[LOW_W];
      top_sum_r   <= row[ROWS-2][LOW_W+:TOP_W];
      top_carry_r <= row[ROWS-1][LOW_W+:TOP_W];
    end

    assign top_value = top_sum_r + top_carry_r + TOP_W'(low_carry_r);

    always_ff @(posedge i_clk) begin
      value_r <= {top_value, low_value_r};
    end
  end else begin : g_single
    always_ff @(posedge i_clk) begin
      value_r <= full_sum[ROUND_SHIFT+:OUT_W];
    end
  end

  assign o_value = value_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (ROUND_SHIFT == 0 || ROUND_SHIFT + OUT_W > ACC_W) begin : g_shift_error
    $error("rounding shift %0d does not fit the accumulator", ROUND_SHIFT);
  end
  if (SPLIT && OUT_W <= FFT_SPLIT_W) begin : g_split_error
    $error("split product of %0d bits is not above %0d", OUT_W, FFT_SPLIT_W);
  end
  if (fft_recoded(CONST_A) != CONST_A || fft_recoded(CONST_B) != CONST_B) begin : g_recode_error
    $error("offset radix-4 digits do not rebuild %0d and %0d", CONST_A, CONST_B);
  end

  // The result must be a sign extension of its OUT_W bits.
  logic [ACC_W-1:ROUND_SHIFT+OUT_W-1] check_top;

  if (SPLIT) begin : g_check_split
    logic [ACC_W-1:ROUND_SHIFT+OUT_W-1] check_top_r;

    always_ff @(posedge i_clk) begin
      check_top_r <= full_sum[ACC_W-1:ROUND_SHIFT+OUT_W-1];
    end

    assign check_top = check_top_r;
  end else begin : g_check_single
    assign check_top = full_sum[ACC_W-1:ROUND_SHIFT+OUT_W-1];
  end

  assert property (@(posedge i_clk) i_valid |-> check_top == '0 || check_top == '1)
  else $error("twiddle product overflows %0d bits", OUT_W);
`endif

endmodule
