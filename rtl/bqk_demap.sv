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
  localparam int unsigned SCALED_W = COORD_W + NOISE_SCALE_W + 1;
  localparam int unsigned ACC_W = SCALED_W + 6;
  localparam int unsigned LLR_FRAC = 19;
  localparam int unsigned LLR_MAX = 2 ** (LLR_W - 1) - 1;
  localparam int unsigned QAM16_BITS = 4 * LLR_W;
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

  logic signed [      COORD_W-1:0] coord_r      [2] [SYMBOLS];
  logic signed [     REGION_W-1:0] region_r     [2] [SYMBOLS];
  logic        [NOISE_SCALE_W-1:0] noise_scale_r[2];

  always_ff @(posedge i_clk) begin
    noise_scale_r[0] <= i_noise_scale;
    noise_scale_r[1] <= noise_scale_r[0];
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
  logic signed [SCALED_W-1:0] scaled_r[2][SYMBOLS];
  logic        [ ENTRY_W-1:0] slope   [2][SYMBOLS] [DIM_BITS];
  logic        [ ENTRY_W-1:0] offset  [2][SYMBOLS] [DIM_BITS];
  logic        [ ENTRY_W-1:0] slope_r [2][SYMBOLS] [DIM_BITS];
  logic        [ ENTRY_W-1:0] offset_r[2][SYMBOLS] [DIM_BITS];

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

      for (genvar bit_index = 0; bit_index < DIM_BITS; bit_index++) begin : g_bit
        assign slope[dim][symbol][bit_index]  = slope_word[bit_index];
        assign offset[dim][symbol][bit_index] = offset_word[bit_index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slope_r  <= slope;
    offset_r <= offset;
    for (int dim = 0; dim < 2; dim++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        scaled_r[dim][symbol] <=
            SCALED_W'(coord_r[dim][symbol] * $signed({1'b0, noise_scale_r[0]}));
      end
    end
  end

  // METRIC TIMES NOISE SCALE
  logic signed [ACC_W-1:0] metric_r[2][SYMBOLS][DIM_BITS];

  localparam logic signed [ACC_W-1:0] LLR_HALF = ACC_W'(1) <<< (LLR_FRAC - 1);

  logic signed [ACC_W-1:0] noise_wide;

  assign noise_wide = ACC_W'($signed({1'b0, noise_scale_r[1]}));

  always_ff @(posedge i_clk) begin
    for (int dim = 0; dim < 2; dim++) begin
      for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
        for (int bit_index = 0; bit_index < DIM_BITS; bit_index++) begin
          logic signed [ACC_W-1:0] slope_term;
          logic signed [ACC_W-1:0] offset_term;
          slope_term = ACC_W'(scaled_r[dim][symbol]) *
              ACC_W'($signed(slope_r[dim][symbol][bit_index]));
          offset_term = noise_wide * ACC_W'($signed(offset_r[dim][symbol][bit_index]));
          metric_r[dim][symbol][bit_index] <= (slope_term <<< 2) - (offset_term <<< 10) + LLR_HALF;
        end
      end
    end
  end

  // SATURATE AND PACK
  function automatic logic [LLR_W-1:0] saturate(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] shifted;
    shifted = value >>> LLR_FRAC;
    if (shifted > $signed(ACC_W'(LLR_MAX))) return LLR_W'(LLR_MAX);
    if (shifted < -$signed(ACC_W'(LLR_MAX + 1))) return LLR_W'(LLR_MAX + 1);
    return LLR_W'(shifted);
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
