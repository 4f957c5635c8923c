// One output lane of the Hilbert FIR: pre-subtraction, radix-4 partial products, carry-save tree.
module bqk_hilbert_lane
  import bqk_pkg::*;
#(
    parameter int unsigned TAP_COUNT = 16  // odd offsets 1..31, sizes the constant table
) (
    input  logic                            i_clk,
    input  logic [TAP_COUNT-1:0][LOG_W-1:0] i_early,  // x[n-m], m = 2 tap + 1
    input  logic [TAP_COUNT-1:0][LOG_W-1:0] i_late,   // x[n+m]
    output logic [  PHASE_W-1:0]            o_phase
);

  // CONSTANTS
  localparam int unsigned COEF_FRAC = 12;  // turns per log unit
  localparam int unsigned COEF_W = 10;
  // Printed by dv/model/hilbert_design.py
  localparam int COEF[TAP_COUNT] = '{
      415,
      138,
      83,
      59,
      46,
      37,
      32,
      27,
      24,
      21,
      19,
      17,
      16,
      15,
      14,
      13
  };

  // WIDTHS
  localparam int unsigned TERM_COUNT = 2 * TAP_COUNT;
  localparam int unsigned DIFF_W = LOG_W + 1;
  localparam int unsigned ACC_W = LOG_W + COEF_W + $clog2(TERM_COUNT);
  localparam int unsigned ROUND_SHIFT = COEF_FRAC + LOG_FRAC - PHASE_W;
  localparam int unsigned DIGIT_LIMIT = 8;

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
    for (int unsigned tap = 0; tap < TAP_COUNT; tap++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        if (digit_of(COEF[tap], k) != 0) count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned FIELD_TAP = 0;
  localparam int unsigned FIELD_DIGIT = 1;
  localparam int unsigned FIELD_POSITION = 2;

  function automatic int product_field(input int unsigned index, input int unsigned field);
    int unsigned count;
    int result;
    count  = 0;
    result = 0;
    for (int unsigned tap = 0; tap < TAP_COUNT; tap++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        if (digit_of(COEF[tap], k) != 0) begin
          if (count == index) begin
            case (field)
              FIELD_TAP: result = tap;
              FIELD_DIGIT: result = digit_of(COEF[tap], k);
              default: result = k;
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

  // Carry-ins of the inverted products and the rounding half LSB, summed into one vector.
  // The loop walks the digits directly, so elaboration stays within the
  // step budget that synthesis allows a constant function.
  function automatic logic [ACC_W-1:0] carry_constant();
    logic [ACC_W-1:0] total;
    int digit;
    total = ACC_W'(1) << (ROUND_SHIFT - 1);
    for (int unsigned tap = 0; tap < TAP_COUNT; tap++) begin
      for (int unsigned k = 0; k < DIGIT_LIMIT; k++) begin
        digit = digit_of(COEF[tap], k);
        if (digit < 0) total = total + (ACC_W'(1) << (2 * k + ((digit == -2) ? 1 : 0)));
      end
    end
    return total;
  endfunction

  // TREE SIZE
  function automatic int unsigned level_size(input int unsigned level);
    int unsigned size;
    size = product_count() + 1;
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

  localparam int unsigned PRODUCTS = product_count();
  localparam int unsigned LEVELS = level_count();
  localparam logic [ACC_W-1:0] CARRY_IN = carry_constant();

  // PRE-SUBTRACTION
  logic [TAP_COUNT-1:0][DIFF_W-1:0] diff_nxt;
  logic [TAP_COUNT-1:0][DIFF_W-1:0] diff_r;
  logic [TAP_COUNT-1:0][ ACC_W-1:0] diff_wide;

  always_comb begin
    for (int unsigned tap = 0; tap < TAP_COUNT; tap++) begin
      diff_nxt[tap] = {i_early[tap][LOG_W-1], i_early[tap]} - {i_late[tap][LOG_W-1], i_late[tap]};
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r <= diff_nxt;
  end

  always_comb begin
    for (int unsigned tap = 0; tap < TAP_COUNT; tap++) begin
      diff_wide[tap] = {{(ACC_W - DIFF_W) {diff_r[tap][DIFF_W-1]}}, diff_r[tap]};
    end
  end

  // CARRY-SAVE TREE
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned SIZE = level_size(level);
    logic [ACC_W-1:0] row[SIZE];

    if (level == 0) begin : g_products
      for (genvar index = 0; index < PRODUCTS; index++) begin : g_product
        localparam int unsigned TAP = product_field(index, FIELD_TAP);
        localparam int unsigned SHIFT = product_shift(index);
        if (product_field(index, FIELD_DIGIT) < 0) begin : g_negative
          assign row[index] = ~diff_wide[TAP] << SHIFT;
        end else begin : g_positive
          assign row[index] = diff_wide[TAP] << SHIFT;
        end
      end
      assign row[PRODUCTS] = CARRY_IN;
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

  logic [ACC_W-1:0] sum_r;
  logic [ACC_W-1:0] carry_r;

  always_ff @(posedge i_clk) begin
    sum_r   <= g_level[LEVELS].row[0];
    carry_r <= g_level[LEVELS].row[1];
  end

  // FINAL ADD AND WRAP
  // Bits below the rounding point and above the turn fraction are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ACC_W-1:0] full_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PHASE_W-1:0] phase_r;

  assign full_sum = sum_r + carry_r;

  always_ff @(posedge i_clk) begin
    phase_r <= full_sum[ROUND_SHIFT+:PHASE_W];
  end

  assign o_phase = phase_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar tap = 0; tap < TAP_COUNT; tap++) begin : g_check
    if (recoded_value(COEF[tap]) != COEF[tap]) begin : g_recode_error
      $error("offset radix-4 digits do not rebuild constant %0d", tap);
    end
    if (COEF[tap] >= (1 << (COEF_W - 1))) begin : g_width_error
      $error("constant %0d does not fit COEF_W", tap);
    end
  end
`endif

endmodule
