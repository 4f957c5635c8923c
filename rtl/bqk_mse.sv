// Running decision error, SNR estimate and demapper noise scale.
module bqk_mse
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_soft_rst,
    input  logic                                      i_valid,
    input  logic                                      i_apply,
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input  logic                                      i_qam64,
    input  mse_cfg_t                                  i_cfg,
    output logic     [         MSE_W-1:0]             o_mse,
    output logic     [         SNR_W-1:0]             o_snr_db,
    output logic     [ NOISE_SCALE_W-1:0]             o_noise_scale,
    output logic                                      o_valid,
    output logic                                      o_apply
);

  // SIZES
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned ERR_W = SOFT_W + 1;
  localparam int unsigned SQUARE_W = 2 * SOFT_W;
  localparam int unsigned TREE_LEVELS = $clog2(SYMBOLS);
  localparam int unsigned TREE_STAGES = 1 + (TREE_LEVELS / 2);
  localparam int unsigned TREE_PAD = (TREE_STAGES < 4) ? 4 - TREE_STAGES : 0;
  localparam int unsigned SUM_W = SQUARE_W + 1 + TREE_LEVELS;
  localparam int unsigned SCALE_W = 21;
  localparam int unsigned PROD_W = SUM_W + SCALE_W;
  localparam int unsigned SCALE_FRAC = 24;
  localparam int unsigned AVG_W = 32;  // running MSE, 16.16
  localparam int unsigned AVG_FRAC = AVG_W - MSE_W;
  localparam int unsigned DB_TABLE_W = 18;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned MANT_W = 8;

  // Per-symbol scale 2^26/(SYMBOLS*Es), rounded
  localparam int unsigned SCALE_QAM16 = ((1 << 27) + 10 * SYMBOLS) / (20 * SYMBOLS);
  localparam int unsigned SCALE_QAM64 = ((1 << 27) + 42 * SYMBOLS) / (84 * SYMBOLS);

  localparam logic [AVG_W-1:0] AVG_RESET = {MSE_W'('1), AVG_FRAC'(0)} + (AVG_W'(1) << (AVG_FRAC - 1));
  localparam logic [DB_TABLE_W-1:0] DB_PER_OCTAVE = DB_TABLE_W'(197283);  // 10 log10(2) in 2^-16 dB
  // Table values at the reset MSE (leading one at 15, mantissa 255)
  localparam logic [DB_TABLE_W-1:0] LOG_AT_RESET = DB_TABLE_W'(197283);
  localparam logic [RECIP_W-1:0] RECIP_AT_RESET = RECIP_W'(52480);
  localparam logic [SNR_W-1:0] SNR_AT_RESET = '0;
  localparam logic [NOISE_SCALE_W-1:0] NOISE_AT_RESET = NOISE_SCALE_W'(820);
  localparam logic [3:0] AVG_SHIFT_RESET = 4'd6;

  localparam int unsigned ST_SUM = 1 + TREE_STAGES + TREE_PAD;
  localparam int unsigned ST_PROD = ST_SUM + 1;
  localparam int unsigned ST_BLOCK = ST_PROD + 1;
  localparam int unsigned ST_AVG = ST_BLOCK + 1;
  localparam int unsigned STAGES = ST_AVG + 1;

  // SLOT PIPELINE
  logic     [STAGES-1:0] valid_r;
  logic     [STAGES-1:0] apply_r;
  logic     [STAGES-1:0] qam64_r;
  logic                  qam64_active_r;
  logic                  block_qam64;
  mse_cfg_t              cfg_staged_r;
  mse_cfg_t              cfg_active_r;
  mse_cfg_t              cfg_block;

  assign block_qam64 = i_apply ? i_qam64 : qam64_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r        <= '0;
      qam64_active_r <= 1'b0;
      cfg_staged_r   <= '{avg_shift: AVG_SHIFT_RESET};
    end else begin
      apply_r <= {apply_r[STAGES-2:0], i_apply};
      if (i_apply) begin
        qam64_active_r <= i_qam64;
        cfg_staged_r   <= i_cfg;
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

  always_ff @(posedge i_clk) qam64_r <= {qam64_r[STAGES-2:0], block_qam64};

  // DECISION ERRORS
  function automatic logic signed [ERR_W-1:0] error(input logic signed [SOFT_W-1:0] value,
                                                    input logic qam64);
    logic signed [4:0] level;
    logic signed [4:0] edge_level;
    edge_level = qam64 ? 5'sd7 : 5'sd3;
    level = 2 * 5'(value >>> 8) + 5'sd1;
    if (level > edge_level) level = edge_level;
    if (level < -edge_level) level = -edge_level;
    return ERR_W'(value) - (ERR_W'(level) <<< 7);
  endfunction

  logic signed [ERR_W-1:0] error_i_r[SYMBOLS];
  logic signed [ERR_W-1:0] error_q_r[SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      error_i_r[symbol] <= error($signed(i_z_i[symbol]), block_qam64);
      error_q_r[symbol] <= error($signed(i_z_q[symbol]), block_qam64);
    end
  end

  // SQUARES
  logic [SQUARE_W-1:0] square_i_r[SYMBOLS];
  logic [SQUARE_W-1:0] square_q_r[SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      square_i_r[symbol] <= SQUARE_W'(error_i_r[symbol] * error_i_r[symbol]);
      square_q_r[symbol] <= SQUARE_W'(error_q_r[symbol] * error_q_r[symbol]);
    end
  end

  // ADDER TREE
  logic [SUM_W-1:0] symbol_sum[SYMBOLS];

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      symbol_sum[symbol] = SUM_W'(square_i_r[symbol]) + SUM_W'(square_q_r[symbol]);
    end
  end

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = (SYMBOLS + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int unsigned NODES = (INPUTS + 1) / 2;
    logic [SUM_W-1:0] source[SYMBOLS];
    logic [SUM_W-1:0] node  [SYMBOLS];
    logic [SUM_W-1:0] result[SYMBOLS];

    if (level == 1) begin : g_first
      assign source = symbol_sum;
    end else begin : g_next
      assign source = g_level[level-1].result;
    end

    always_comb begin
      for (int index = 0; index < SYMBOLS; index++) begin
        if (index < NODES && 2 * index + 1 < INPUTS) begin
          node[index] = source[2*index] + source[2*index+1];
        end else if (index < NODES) begin
          node[index] = source[2*index];
        end else begin
          node[index] = '0;
        end
      end
    end

    if (level % 2 == 1 || level == TREE_LEVELS) begin : g_register
      always_ff @(posedge i_clk) result <= node;
    end else begin : g_through
      assign result = node;
    end
  end

  logic [SUM_W-1:0] block_sum_r[TREE_PAD+1];

  assign block_sum_r[0] = g_level[TREE_LEVELS].result[0];

  for (genvar stage = 1; stage <= TREE_PAD; stage++) begin : g_pad
    always_ff @(posedge i_clk) block_sum_r[stage] <= block_sum_r[stage-1];
  end

  // PER-SYMBOL MEAN RELATIVE TO ES
  logic [PROD_W-1:0] block_prod_r;
  logic [PROD_W-1:0] block_rounded;
  logic [ MSE_W-1:0] block_mse_r;

  always_ff @(posedge i_clk) begin
    if (qam64_r[ST_SUM]) begin
      block_prod_r <= PROD_W'(block_sum_r[TREE_PAD]) * PROD_W'(SCALE_QAM64);
    end else begin
      block_prod_r <= PROD_W'(block_sum_r[TREE_PAD]) * PROD_W'(SCALE_QAM16);
    end
  end

  assign block_rounded = (block_prod_r + (PROD_W'(1) << (SCALE_FRAC - 1))) >> SCALE_FRAC;

  always_ff @(posedge i_clk) begin
    block_mse_r <= (block_rounded > PROD_W'(2 ** MSE_W - 1)) ? '1 : MSE_W'(block_rounded);
  end

  // RUNNING AVERAGE
  // The shift of each block and its rounding bit are set up one stage early,
  // off the loop. The rounding bit lies below the 2^15 offset, so the
  // rounded difference is a single subtraction.
  logic        [   AVG_W-1:0] average_r;  // holds Mf + 2^15, so its top half is the rounded MSE
  logic                       average_qam64_r;
  logic        [         3:0] block_shift_r;
  logic        [AVG_FRAC-2:0] block_round_r;
  logic signed [     AVG_W:0] difference;
  logic signed [     AVG_W:0] step;

  assign cfg_block = apply_r[ST_PROD] ? cfg_staged_r : cfg_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_active_r <= '{avg_shift: AVG_SHIFT_RESET};
    end else if (apply_r[ST_PROD]) begin
      cfg_active_r <= cfg_staged_r;
    end
  end

  always_ff @(posedge i_clk) begin
    block_shift_r <= cfg_block.avg_shift;
    block_round_r <= '0;
    if (cfg_block.avg_shift != 0) begin
      block_round_r[cfg_block.avg_shift-1] <= 1'b1;
    end
  end

  always_comb begin
    difference = $signed({1'b0, block_mse_r, 1'b1, block_round_r}) - $signed({1'b0, average_r});
    step = difference >>> block_shift_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      average_r       <= AVG_RESET;
      average_qam64_r <= 1'b0;
    end else if (valid_r[ST_BLOCK]) begin
      average_r       <= AVG_W'($signed({1'b0, average_r}) + step);
      average_qam64_r <= qam64_r[ST_BLOCK];
    end
  end

  assign o_mse   = average_r[AVG_W-1-:MSE_W];
  assign o_valid = valid_r[ST_AVG];
  assign o_apply = apply_r[ST_AVG];

  // LEADING-ONE DETECT
  logic [ MSE_W-1:0] mse_floor;
  logic [ EXP_W-1:0] exponent;
  logic [MANT_W-1:0] mantissa;
  logic [ EXP_W-1:0] exponent_r;
  logic [MANT_W-1:0] mantissa_r;
  logic              table_qam64_r;

  assign mse_floor = (o_mse == '0) ? MSE_W'(1) : o_mse;

  always_comb begin
    exponent = '0;
    for (int bit_index = 0; bit_index < MSE_W; bit_index++) begin
      if (mse_floor[bit_index]) exponent = EXP_W'(bit_index);
    end
    mantissa = MANT_W'((mse_floor << (EXP_W'(MSE_W - 1) - exponent)) >> (MSE_W - 1 - MANT_W));
  end

  // TABLE READS
  logic [DB_TABLE_W-1:0] log_value;
  logic [RECIP_W-1:0] recip_value;
  logic [DB_TABLE_W-1:0] log_value_r;
  logic [RECIP_W-1:0] recip_value_r;
  logic [EXP_W-1:0] table_exponent_r;

  bqk_mse_log_table u_log_table (
      .i_index(mantissa_r),
      .o_value(log_value)
  );

  bqk_mse_recip_table u_recip_table (
      .i_index({table_qam64_r, mantissa_r}),
      .o_value(recip_value)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      exponent_r       <= EXP_W'(MSE_W - 1);
      mantissa_r       <= '1;
      table_qam64_r    <= 1'b0;
      log_value_r      <= LOG_AT_RESET;
      recip_value_r    <= RECIP_AT_RESET;
      table_exponent_r <= EXP_W'(MSE_W - 1);
    end else begin
      exponent_r       <= exponent;
      mantissa_r       <= mantissa;
      table_qam64_r    <= average_qam64_r;
      log_value_r      <= log_value;
      recip_value_r    <= recip_value;
      table_exponent_r <= exponent_r;
    end
  end

  // SNR AND NOISE SCALE
  localparam int unsigned DB_W = DB_TABLE_W + 5;
  localparam int unsigned NOISE_EXP = 9;
  localparam int unsigned WIDE_W = RECIP_W + NOISE_EXP;

  logic signed [DB_W-1:0] decibels;
  logic [WIDE_W-1:0] noise_wide;

  always_comb begin
    decibels = $signed(DB_W'(DB_W'(5'd16 - 5'(table_exponent_r)) * DB_W'(DB_PER_OCTAVE))) -
        $signed(DB_W'(log_value_r)) + DB_W'(128);
    if (table_exponent_r <= EXP_W'(NOISE_EXP)) begin
      noise_wide = WIDE_W'(recip_value_r) << (EXP_W'(NOISE_EXP) - table_exponent_r);
    end else begin
      noise_wide = (WIDE_W'(recip_value_r) +
          (WIDE_W'(1) << (table_exponent_r - EXP_W'(NOISE_EXP + 1)))) >>
          (table_exponent_r - EXP_W'(NOISE_EXP));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      o_snr_db      <= SNR_AT_RESET;
      o_noise_scale <= NOISE_AT_RESET;
    end else begin
      o_snr_db <= SNR_W'(decibels >>> 8);
      o_noise_scale <= (noise_wide > WIDE_W'(2 ** NOISE_SCALE_W - 1)) ? '1 :
          NOISE_SCALE_W'(noise_wide);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
  end

  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_mse == '1 && o_snr_db == '0 && !o_valid);

  a_soft_reset_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |=> o_mse == '1 && valid_r == '0);

  a_average_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      average_r >= AVG_W'(1 << (AVG_FRAC - 1)));

  a_holds_without_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_rst_n && !i_soft_rst && !valid_r[ST_BLOCK] |=> $stable(
      average_r
  ));

  a_snr_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_snr_db[SNR_W-1]);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_apply, o_mse, o_snr_db, o_noise_scale}
  ));
`endif

endmodule
