// One output lane of a half-band filter: pair sums, radix-4 partial products, carry-save tree.
module bqk_halfband_lane
  import bqk_pkg::*;
#(
    parameter bit          DECIMATOR = 1'b0,  // 0 interpolator odd phase, 1 decimator
    parameter int unsigned PAIRS     = 3,
    parameter int unsigned SAMPLE_W  = INT_W
) (
    input  logic                              i_clk,
    input  logic [   PAIRS-1:0][SAMPLE_W-1:0] i_early,   // first sample of each pair
    input  logic [   PAIRS-1:0][SAMPLE_W-1:0] i_late,    // second sample of each pair
    input  logic [SAMPLE_W-1:0]               i_centre,
    output logic [SAMPLE_W-1:0]               o_centre,  // i_centre, delayed like o_sample
    output logic [SAMPLE_W-1:0]               o_sample
);

  // CONSTANTS
  // Printed by rtl/gen/bqk_halfband.py
  localparam int unsigned COEF_FRAC = 10;
  localparam int unsigned COEF_W = 11;
  localparam int unsigned TABLE_PAIRS = DECIMATOR ? 2 : 3;

  function automatic int coef_of(input int unsigned pair);
    int value;
    value = 0;
    if (DECIMATOR) begin
      case (pair)
        0: value = 304;
        1: value = -48;
        default: value = 0;
      endcase
    end else begin
      case (pair)
        0: value = 601;
        1: value = -101;
        2: value = 12;
        default: value = 0;
      endcase
    end
    return value;
  endfunction

  // WIDTHS
  localparam int unsigned TERM_COUNT = 2 * PAIRS + (DECIMATOR ? 1 : 0);
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned ACC_W = SAMPLE_W + COEF_W + $clog2(TERM_COUNT);
  localparam int unsigned QUOTIENT_W = ACC_W - COEF_FRAC;
  localparam int unsigned DIGIT_LIMIT = (COEF_W + 1) / 2 + 1;
  localparam int unsigned CENTRE_SHIFT = COEF_FRAC - 1;  // centre tap 1/2

  // OFFSET RADIX-4 RECODING
  function automatic int digit_of(input int value, input int unsigned position);
    int rest;
    int residue;
    int digit;
    rest  = value;
    digit = 0;
    for (int unsigned k = 0; k <= position; k++) begin
      residue = rest & 3;
      digit   = (residue < 2) ? residue : residue - 4;
      rest    = (rest - digit) >>> 2;
    end
    return digit;
  endfunction

  function automatic int recoded_value(input int constant);
    int value;
    value = 0;
    for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
      value = value + (digit_of(constant, k) <<< (2 * k));
    end
    return value;
  endfunction

  // PARTIAL PRODUCT MAP
  function automatic int unsigned product_count();
    int unsigned count;
    count = 0;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        if (digit_of(coef_of(pair), k) != 0) count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned FIELD_PAIR = 0;
  localparam int unsigned FIELD_DIGIT = 1;
  localparam int unsigned FIELD_POSITION = 2;

  function automatic int product_field(input int unsigned index, input int unsigned field);
    int unsigned count;
    int result;
    count  = 0;
    result = 0;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        if (digit_of(coef_of(pair), k) != 0) begin
          if (count == index) begin
            case (field)
              FIELD_PAIR:  result = pair;
              FIELD_DIGIT: result = digit_of(coef_of(pair), k);
              default:     result = k;
            endcase
          end
          count++;
        end
      end
    end
    return result;
  endfunction

  function automatic int unsigned product_shift(input int unsigned index);
    return 2 * product_field(index, FIELD_POSITION) +
        ((product_field(index, FIELD_DIGIT) == -2) ? 1 : 0);
  endfunction

  // Carry-ins of the inverted products and the rounding half LSB, summed into one row.
  function automatic logic [ACC_W-1:0] carry_constant();
    logic [ACC_W-1:0] total;
    int digit;
    total = ACC_W'(1) << (COEF_FRAC - 1);
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        digit = digit_of(coef_of(pair), k);
        if (digit < 0) total = total + (ACC_W'(1) << (2 * k + ((digit == -2) ? 1 : 0)));
      end
    end
    return total;
  endfunction

  // TREE SIZE
  localparam int unsigned PRODUCTS = product_count();
  localparam int unsigned CENTRE_ROWS = DECIMATOR ? 1 : 0;
  localparam int unsigned ROWS = PRODUCTS + CENTRE_ROWS + 1;

  function automatic int unsigned level_size(input int unsigned level);
    int unsigned size;
    size = ROWS;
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

  localparam int unsigned LEVELS = level_count();
  localparam logic [ACC_W-1:0] CARRY_IN = carry_constant();

  // PAIR SUMS
  logic [   PAIRS-1:0][PAIR_W-1:0] pair_nxt;
  logic [   PAIRS-1:0][PAIR_W-1:0] pair_r;
  logic [   PAIRS-1:0][ ACC_W-1:0] pair_wide;
  logic [SAMPLE_W-1:0]             centre_pair_r;

  always_comb begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      pair_nxt[pair] = {i_early[pair][SAMPLE_W-1], i_early[pair]} +
          {i_late[pair][SAMPLE_W-1], i_late[pair]};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r        <= pair_nxt;
    centre_pair_r <= i_centre;
  end

  always_comb begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      pair_wide[pair] = {{(ACC_W - PAIR_W) {pair_r[pair][PAIR_W-1]}}, pair_r[pair]};
    end
  end

  // CARRY-SAVE TREE
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned SIZE = level_size(level);
    logic [ACC_W-1:0] row[SIZE];

    if (level == 0) begin : g_products
      for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
        localparam int unsigned PAIR = product_field(index, FIELD_PAIR);
        localparam int unsigned SHIFT = product_shift(index);
        if (product_field(index, FIELD_DIGIT) < 0) begin : g_negative
          assign row[index] = ~pair_wide[PAIR] << SHIFT;
        end else begin : g_positive
          assign row[index] = pair_wide[PAIR] << SHIFT;
        end
      end
      if (DECIMATOR) begin : g_centre
        assign row[PRODUCTS] = {{(ACC_W - SAMPLE_W) {centre_pair_r[SAMPLE_W-1]}}, centre_pair_r}
            << CENTRE_SHIFT;
      end
      assign row[ROWS-1] = CARRY_IN;
    end else begin : g_compress
      localparam int unsigned GROUPS = level_size(level - 1) / 3;
      localparam int unsigned REST = level_size(level - 1) % 3;
      for (genvar group = 0; group < GROUPS; group++) begin : g_full_adder
        logic [ACC_W-1:0] a;
        logic [ACC_W-1:0] b;
        logic [ACC_W-1:0] c;
        assign a = g_level[level-1].row[3*group];
        assign b = g_level[level-1].row[3*group+1];
        assign c = g_level[level-1].row[3*group+2];
        assign row[2*group] = a ^ b ^ c;
        assign row[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (genvar index = 0; index < REST; index++) begin : g_pass
        assign row[2*GROUPS+index] = g_level[level-1].row[3*GROUPS+index];
      end
    end
  end

  logic [   ACC_W-1:0] sum_r;
  logic [   ACC_W-1:0] carry_r;
  logic [SAMPLE_W-1:0] centre_tree_r;

  always_ff @(posedge i_clk) begin
    sum_r         <= g_level[LEVELS].row[0];
    carry_r       <= g_level[LEVELS].row[1];
    centre_tree_r <= centre_pair_r;
  end

  // FINAL ADD, ROUNDING AND SATURATION
  // The bits below the rounding point are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     ACC_W-1:0] full_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUOTIENT_W-1:0] quotient;
  logic                  overflow;
  logic [  SAMPLE_W-1:0] sample_nxt;
  logic [  SAMPLE_W-1:0] sample_r;
  logic [  SAMPLE_W-1:0] centre_out_r;

  assign full_sum = sum_r + carry_r;
  assign quotient = full_sum[ACC_W-1:COEF_FRAC];
  assign overflow = (quotient[QUOTIENT_W-1:SAMPLE_W-1] != '0) &&
      (quotient[QUOTIENT_W-1:SAMPLE_W-1] != '1);

  always_comb begin
    if (!overflow) begin
      sample_nxt = quotient[SAMPLE_W-1:0];
    end else if (quotient[QUOTIENT_W-1]) begin
      sample_nxt = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end else begin
      sample_nxt = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge i_clk) begin
    sample_r     <= sample_nxt;
    centre_out_r <= centre_tree_r;
  end

  assign o_sample = sample_r;
  assign o_centre = centre_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (PAIRS != TABLE_PAIRS) begin : g_pairs_error
    $error("PAIRS = %0d does not match the constant table of %0d pairs", PAIRS, TABLE_PAIRS);
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_check
    if (recoded_value(coef_of(pair)) != coef_of(pair)) begin : g_recode_error
      $error("offset radix-4 digits do not rebuild constant %0d", pair);
    end
    if (coef_of(
            pair
        ) >= (1 << (COEF_W - 1)) || coef_of(
            pair
        ) < -(1 << (COEF_W - 1))) begin : g_width_error
      $error("constant %0d does not fit COEF_W", pair);
    end
  end
`endif

endmodule
