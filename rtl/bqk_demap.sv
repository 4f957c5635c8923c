// Quadrant rotation, slicer and max-log LLRs for 16-QAM and 64-QAM.
module bqk_demap
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_soft_rst,
    input  logic                                                    i_valid,
    input  logic                                                    i_apply,
    input  logic       [            symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,
    input  logic       [            symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input  logic                                                    i_slip,
    input  logic                                                    i_swap,
    input  demap_cfg_t                                              i_cfg,
    input  logic       [             NOISE_SCALE_W-1:0]             i_noise_scale,
    output logic       [symbols(LANES)*SYMBOL_BITS-1:0]             o_llr,
    output logic                                                    o_qam64,
    output logic                                                    o_valid,
    output logic                                                    o_apply,
    output logic                                                    o_slip,
    output logic                                                    o_swap
);

  // SIZES
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned COORD_W = SOFT_W + 1;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned DIM_BITS = LLR_PER_SYMBOL / 2;
  localparam int unsigned ENTRY_W = 4;
  localparam int unsigned ENTRIES = 2 ** ENTRY_W;
  localparam int unsigned COORD_DIGITS = (COORD_W + 1) / 2;
  localparam int unsigned COORD_BITS = 2 * COORD_DIGITS + 1;
  localparam int unsigned SLOPE_DIGITS = ENTRY_W / 2;
  localparam int unsigned ROW_W = NOISE_SCALE_W + 2;
  localparam int unsigned SCALED_W = COORD_W + NOISE_SCALE_W + 1;
  localparam int unsigned SLOPE_ROW_W = SCALED_W + 1;
  localparam int unsigned LEVEL_W = NOISE_SCALE_W + ENTRY_W + 1;
  localparam int unsigned LEVEL_SHIFT = 10;
  localparam int unsigned ACC_W = SCALED_W + 6;
  localparam int unsigned LLR_FRAC = 19;
  localparam int unsigned METRIC_W = ACC_W - LLR_FRAC;
  localparam int unsigned METRIC_LOW_W = LLR_FRAC + 2;
  localparam int unsigned SCALE_SPLIT = LLR_FRAC - 2;
  localparam int unsigned SCALE_COUNT_W = $clog2(COORD_DIGITS + 1);
  localparam int unsigned SCALE_LOW_W = SCALE_SPLIT + SCALE_COUNT_W;
  localparam int unsigned LLR_MAX = 2 ** (LLR_W - 1) - 1;
  localparam int unsigned QAM16_BITS = 4 * LLR_W;
  localparam int unsigned NOISE_GROUP = 7;
  localparam int unsigned NOISE_COPIES = (SYMBOLS + NOISE_GROUP - 1) / NOISE_GROUP;
  localparam int unsigned STAGES = 4;

  // SLOT PIPELINE
  logic       [STAGES-1:0] valid_r;
  logic       [STAGES-1:0] apply_r;
  logic       [STAGES-1:0] slip_r;
  logic       [STAGES-1:0] swap_r;
  logic       [STAGES-1:0] qam64_r;
  demap_cfg_t              cfg_active_r;
  demap_cfg_t              cfg_block;

  assign cfg_block = i_apply ? i_cfg : cfg_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r      <= '0;
      slip_r       <= '0;
      swap_r       <= '0;
      cfg_active_r <= '0;
    end else begin
      apply_r <= {apply_r[STAGES-2:0], i_apply};
      slip_r  <= {slip_r[STAGES-2:0], i_slip};
      swap_r  <= {swap_r[STAGES-2:0], i_swap};
      if (i_apply) begin
        cfg_active_r <= i_cfg;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) qam64_r <= {qam64_r[STAGES-2:0], cfg_block.qam64};

  // RADIX-4 DIGITS
  typedef struct packed {
    logic plus_one;
    logic plus_two;
    logic minus_one;
    logic minus_two;
  } digit_t;

  function automatic digit_t recode(input logic [2:0] bits);
    digit_t digit;
    digit.plus_one  = (bits == 3'b001) || (bits == 3'b010);
    digit.plus_two  = bits == 3'b011;
    digit.minus_one = (bits == 3'b101) || (bits == 3'b110);
    digit.minus_two = bits == 3'b100;
    return digit;
  endfunction

  // The digit registers are not reset and can start with several bits set, so
  // the decode goes through sign and magnitude, where every value selects one
  // item.
  function automatic logic signed [2:0] digit_value(input digit_t digit);
    logic [2:0] code;
    code = {
      digit.minus_one || digit.minus_two,
      digit.plus_two || digit.minus_two,
      digit.plus_one || digit.minus_one
    };
    unique case (code)
      3'b001:  return 3'sd1;
      3'b010:  return 3'sd2;
      3'b101:  return -3'sd1;
      3'b110:  return -3'sd2;
      default: return 3'sd0;
    endcase
  endfunction

  // A negative digit selects the complement of the row, and the +1 that
  // completes the negation is added with the sums.
  function automatic logic [ROW_W-1:0] noise_row(input digit_t digit,
                                                 input logic [ROW_W-1:0] value);
    return ({ROW_W{digit.plus_one}} & value) | ({ROW_W{digit.plus_two}} & (value << 1)) |
        ({ROW_W{digit.minus_one}} & ~value) | ({ROW_W{digit.minus_two}} & ~(value << 1));
  endfunction

  function automatic logic [SLOPE_ROW_W-1:0] slope_row(input digit_t digit,
                                                       input logic [SLOPE_ROW_W-1:0] value);
    return ({SLOPE_ROW_W{digit.plus_one}} & value) |
        ({SLOPE_ROW_W{digit.plus_two}} & (value << 1)) |
        ({SLOPE_ROW_W{digit.minus_one}} & ~value) |
        ({SLOPE_ROW_W{digit.minus_two}} & ~(value << 1));
  endfunction

  // NOISE SCALE COPIES
  // Every group of symbols, and the level table, takes its own copy of the
  // noise scale, because one register would reach every product through a
  // deep buffer tree. The keep attribute stops synthesis from merging them.
  logic [NOISE_SCALE_W-1:0] group_noise[NOISE_COPIES];

  for (genvar group = 0; group < NOISE_COPIES; group++) begin : g_noise
    (* keep *) logic [NOISE_SCALE_W-1:0] noise_scale_r;

    always_ff @(posedge i_clk) noise_scale_r <= i_noise_scale;

    assign group_noise[group] = noise_scale_r;
  end

  (* keep *) logic [NOISE_SCALE_W-1:0] level_noise_r;

  always_ff @(posedge i_clk) level_noise_r <= i_noise_scale;

  // ROTATION AND REGIONS
  function automatic logic signed [REGION_W-1:0] region(input logic signed [COORD_W-1:0] value,
                                                        input logic qam64);
    logic signed [COORD_W-1:0] coarse;
    logic signed [COORD_W-1:0] low;
    logic signed [COORD_W-1:0] high;
    coarse = value >>> 8;
    low    = qam64 ? -COORD_W'(4) : -COORD_W'(2);
    high   = qam64 ? COORD_W'(3) : COORD_W'(1);
    if (coarse < low) coarse = low;
    if (coarse > high) coarse = high;
    return REGION_W'(coarse);
  endfunction

  logic signed [ COORD_W-1:0] coord_r [2][SYMBOLS];
  logic signed [REGION_W-1:0] region_r[2][SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      logic signed [COORD_W-1:0] z_i;
      logic signed [COORD_W-1:0] z_q;
      logic signed [COORD_W-1:0] x_i;
      logic signed [COORD_W-1:0] x_q;
      z_i = COORD_W'($signed(i_z_i[symbol]));
      z_q = COORD_W'($signed(i_z_q[symbol]));
      unique case (cfg_block.rotation)
        2'd0: begin
          x_i = z_i;
          x_q = z_q;
        end
        2'd1: begin
          x_i = -z_q;
          x_q = z_i;
        end
        2'd2: begin
          x_i = -z_i;
          x_q = -z_q;
        end
        default: begin
          x_i = z_q;
          x_q = -z_i;
        end
      endcase
      coord_r[0][symbol]  <= x_i;
      coord_r[1][symbol]  <= x_q;
      region_r[0][symbol] <= region(x_i, cfg_block.qam64);
      region_r[1][symbol] <= region(x_q, cfg_block.qam64);
    end
  end

  // SCALE AND TABLE READ
  // The product x*NS is summed in two halves, and the carries out of the low
  // half go on as a count instead of into the high half, which halves the
  // carry chain. The metric stage adds the count times the slope.
  typedef struct packed {
    logic [SCALE_COUNT_W-1:0] count;
    logic [SCALED_W-1:0]      value;
  } scaled_t;

  function automatic scaled_t scale(input logic signed [COORD_W-1:0] coord,
                                    input logic [NOISE_SCALE_W-1:0] noise);
    logic    [          COORD_BITS-1:0] bits;
    logic    [         SCALE_LOW_W-1:0] low;
    logic    [SCALED_W-SCALE_SPLIT-1:0] high;
    logic    [         SCALE_LOW_W-1:0] carries;
    scaled_t                            result;
    bits    = COORD_BITS'($signed({coord, 1'b0}));
    low     = '0;
    high    = '0;
    carries = '0;
    for (int digit = 0; digit < COORD_DIGITS; digit++) begin
      digit_t                code;
      logic   [   ROW_W-1:0] row;
      logic   [SCALED_W-1:0] term;
      code = recode(bits[2*digit+:3]);
      row = noise_row(code, ROW_W'(noise));
      term = SCALED_W'($signed(row)) << (2 * digit);
      low = low + SCALE_LOW_W'(term[SCALE_SPLIT-1:0]);
      high = high + term[SCALED_W-1:SCALE_SPLIT];
      carries[2*digit] = code.minus_one || code.minus_two;
    end
    low          = low + carries;
    result.count = low[SCALE_SPLIT+:SCALE_COUNT_W];
    result.value = {high, low[SCALE_SPLIT-1:0]};
    return result;
  endfunction

  scaled_t                        scaled_r       [      2] [SYMBOLS];
  digit_t      [SLOPE_DIGITS-1:0] slope_digit_r  [      2] [SYMBOLS] [DIM_BITS];
  logic        [     ENTRIES-1:0] offset_select_r[      2] [SYMBOLS] [DIM_BITS];
  logic signed [     LEVEL_W-1:0] level_r        [ENTRIES];

  // Every offset k that a table entry can hold gets its level 2^8 - k*NS
  // here, shared by all symbols. Levels that no bit selects are removed by
  // synthesis.
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level_r[entry] <= LEVEL_W'(256) -
          LEVEL_W'($signed(ENTRY_W'(entry))) * LEVEL_W'($signed({1'b0, level_noise_r}));
    end
  end

  for (genvar dim = 0; dim < 2; dim++) begin : g_dim
    for (genvar symbol = 0; symbol < SYMBOLS; symbol++) begin : g_symbol
      logic [DIM_BITS-1:0][ENTRY_W-1:0] slope_word;
      logic [DIM_BITS-1:0][ENTRY_W-1:0] offset_word;

      bqk_demap_region_table u_region_table (
          .i_qam64 (qam64_r[0]),
          .i_region(region_r[dim][symbol]),
          .o_slope (slope_word),
          .o_offset(offset_word)
      );

      always_ff @(posedge i_clk) begin
        scaled_r[dim][symbol] <= scale(coord_r[dim][symbol], group_noise[symbol/NOISE_GROUP]);
        for (int bit_index = 0; bit_index < DIM_BITS; bit_index++) begin
          logic [ENTRY_W:0] slope_bits;
          slope_bits = {slope_word[bit_index], 1'b0};
          for (int digit = 0; digit < SLOPE_DIGITS; digit++) begin
            slope_digit_r[dim][symbol][bit_index][digit] <= recode(slope_bits[2*digit+:3]);
          end
          for (int entry = 0; entry < ENTRIES; entry++) begin
            offset_select_r[dim][symbol][bit_index][entry] <=
                offset_word[bit_index] == ENTRY_W'(entry);
          end
        end
      end

`ifndef SYNTHESIS
      for (genvar bit_index = 0; bit_index < DIM_BITS; bit_index++) begin : g_check
        a_offset_select_one_hot :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot(
            offset_select_r[dim][symbol][bit_index]
        ));
      end
`endif
    end
  end

  // METRIC TIMES NOISE SCALE
  // Of the bits below the LLR point only their carries are kept, and the last
  // stage adds them.
  typedef struct packed {
    logic [METRIC_W-1:0] high;
    logic [1:0]          carry;
  } metric_t;

  function automatic metric_t metric(input digit_t [SLOPE_DIGITS-1:0] digits, input scaled_t scaled,
                                     input logic [ENTRIES-1:0] select,
                                     input logic signed [LEVEL_W-1:0] levels[ENTRIES]);
    logic        [     LEVEL_W-1:0] level;
    logic        [       ACC_W-1:0] offset;
    logic        [METRIC_LOW_W-1:0] low;
    logic        [    METRIC_W-1:0] high;
    logic signed [    METRIC_W-1:0] slope;
    metric_t                        result;
    level = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      level = level | ({LEVEL_W{select[entry]}} & levels[entry]);
    end
    offset = ACC_W'($signed(level)) << LEVEL_SHIFT;
    low    = '0;
    high   = '0;
    slope  = '0;
    for (int digit = 0; digit < SLOPE_DIGITS; digit++) begin
      logic [SLOPE_ROW_W-1:0] row;
      logic [      ACC_W-1:0] term;
      row = slope_row(digits[digit], SLOPE_ROW_W'($signed(scaled.value)));
      term = ACC_W'($signed(row)) << (2 + 2 * digit);
      low = low + METRIC_LOW_W'(term[LLR_FRAC-1:0]);
      high = high + term[ACC_W-1:LLR_FRAC];
      offset[2+2*digit] = digits[digit].minus_one || digits[digit].minus_two;
      slope = slope + (METRIC_W'(digit_value(digits[digit])) <<< (2 * digit));
    end
    low          = low + METRIC_LOW_W'(offset[LLR_FRAC-1:0]);
    high         = high + offset[ACC_W-1:LLR_FRAC] + slope * $signed({1'b0, scaled.count});
    result.high  = high;
    result.carry = low[LLR_FRAC+:2];
    return result;
  endfunction

  metric_t metric_r[2][SYMBOLS][DIM_BITS];

  always_ff @(posedge i_clk) begin
    for (int dim = 0; dim < 2; dim++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        for (int bit_index = 0; bit_index < DIM_BITS; bit_index++) begin
          metric_r[dim][symbol][bit_index] <= metric(
              slope_digit_r[dim][symbol][bit_index],
              scaled_r[dim][symbol],
              offset_select_r[dim][symbol][bit_index],
              level_r
          );
        end
      end
    end
  end

  // SATURATE AND PACK
  function automatic logic [LLR_W-1:0] saturate(input metric_t value);
    logic signed [METRIC_W-1:0] llr;
    llr = $signed(value.high) + $signed(METRIC_W'(value.carry));
    if (llr > $signed(METRIC_W'(LLR_MAX))) return LLR_W'(LLR_MAX);
    if (llr < -$signed(METRIC_W'(LLR_MAX + 1))) return LLR_W'(LLR_MAX + 1);
    return LLR_W'(llr);
  endfunction

  always_ff @(posedge i_clk) begin
    o_llr <= '0;
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      for (int dim = 0; dim < 2; dim++) begin
        for (int bit_index = 0; bit_index < DIM_BITS; bit_index++) begin
          if (qam64_r[2]) begin
            o_llr[symbol*SYMBOL_BITS+(dim*DIM_BITS+bit_index)*LLR_W+:LLR_W] <=
                saturate(metric_r[dim][symbol][bit_index]);
          end else if (bit_index < 2) begin
            o_llr[symbol*QAM16_BITS+(dim*2+bit_index)*LLR_W+:LLR_W] <=
                saturate(metric_r[dim][symbol][bit_index]);
          end
        end
      end
    end
  end

  assign o_qam64 = qam64_r[3];
  assign o_valid = valid_r[3];
  assign o_apply = apply_r[3];
  assign o_slip  = slip_r[3];
  assign o_swap  = swap_r[3];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
  end

  a_reset_clears_valid :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && valid_r == '0);

  a_soft_reset_clears_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |=> valid_r == '0);

  a_qam16_upper_bits_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !o_qam64 |-> o_llr[SYMBOLS*SYMBOL_BITS-1:SYMBOLS*QAM16_BITS] == '0);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_apply, o_slip, o_swap}
  ));
`endif

endmodule
