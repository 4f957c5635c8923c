// Common-phase tracker with rotator, phase detector and PI loop.
module bqk_cpr
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_soft_rst,
    input  logic                                      i_valid,
    input  logic                                      i_apply,
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_y_i,
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_y_q,
    input  logic                                      i_slip,
    input  logic                                      i_swap,
    input  logic                                      i_dd_mode,
    input  cpr_cfg_t                                  i_cfg,
    input  logic                                      i_qam64,
    output logic     [symbols(LANES)-1:0][SOFT_W-1:0] o_z_i,
    output logic     [symbols(LANES)-1:0][SOFT_W-1:0] o_z_q,
    output logic     [       PHASE_W-1:0]             o_theta,
    output logic     [symbols(LANES)-1:0][SOFT_W-1:0] o_y_i,
    output logic     [symbols(LANES)-1:0][SOFT_W-1:0] o_y_q,
    output logic                                      o_valid,
    output logic                                      o_apply,
    output logic                                      o_slip,
    output logic                                      o_swap
);

  // SIZES
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned SIN_W = 13;  // table magnitude, 1.12
  localparam int unsigned TRIG_W = SIN_W + 1;
  localparam int unsigned PRE_W = TRIG_W + 1;
  localparam int unsigned PROD_W = 28;
  localparam int unsigned ROT_FRAC = 12;
  localparam int unsigned DEC_W = 4;
  localparam int unsigned DPROD_W = SOFT_W + DEC_W;
  localparam int unsigned TERM_W = DPROD_W + 1;
  localparam int unsigned RING_W = 16;
  localparam int unsigned TREE_LEVELS = $clog2(SYMBOLS);
  localparam int unsigned TREE_STAGES = 1 + (TREE_LEVELS / 2);
  localparam int unsigned TREE_PAD = (TREE_STAGES < 4) ? 4 - TREE_STAGES : 0;
  localparam int unsigned SUM_W = TERM_W + TREE_LEVELS;
  localparam int unsigned GAIN_SH_MAX = 3;
  localparam int unsigned SCALED_W = SUM_W + GAIN_SH_MAX;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned RECIP = ((1 << 17) + SYMBOLS) / (2 * SYMBOLS);
  localparam int unsigned NORM_W = SCALED_W + RECIP_W;
  localparam int unsigned ACC_W = 32;  // phase accumulator, 12.20 turns
  localparam int unsigned ACC_FRAC = ACC_W - PHASE_W;
  // The integrator stops at one phase LSB a block. The carrier travels with
  // the signal, so only the NCO's setting error is left to track, and a wider
  // integrator was seen to lock onto a false frequency behind a dispersive
  // compensator bank.
  localparam int unsigned INTEG_W = 21;  // integrator, signed, 2^-20 phase LSB
  localparam logic [ACC_W-1:0] ACC_RESET = ACC_W'(1) << (ACC_FRAC - 1);

  // Stage of each register group, counted from the input register
  localparam int unsigned ST_OUT = 3;
  localparam int unsigned ST_DETECT = 4;
  localparam int unsigned ST_SUM = ST_DETECT + TREE_STAGES + TREE_PAD;
  localparam int unsigned ST_NORM = ST_SUM + 1;
  localparam int unsigned ST_GAIN = ST_NORM + 1;
  localparam int unsigned STAGES = ST_GAIN + 1;

  localparam logic [RING_W-1:0] RING_QAM16 = RING_W'(896);
  localparam logic [RING_W-1:0] RING_QAM64 = RING_W'(5504);
  localparam cpr_cfg_t CFG_RESET = '{kp_shift: 4'd4, ki_shift: 5'd10};

  // SLOT PIPELINE
  logic     [STAGES-1:0] valid_r;
  logic     [STAGES-1:0] apply_r;
  logic     [STAGES-1:0] dd_mode_r;
  logic     [STAGES-1:0] qam64_r;
  logic     [  ST_OUT:0] slip_r;
  logic     [  ST_OUT:0] swap_r;
  logic                  qam64_active_r;
  logic                  block_qam64;
  cpr_cfg_t              cfg_staged_r;
  cpr_cfg_t              cfg_active_r;
  cpr_cfg_t              cfg_block;

  assign block_qam64 = i_apply ? i_qam64 : qam64_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r        <= '0;
      slip_r         <= '0;
      swap_r         <= '0;
      qam64_active_r <= 1'b0;
      cfg_staged_r   <= CFG_RESET;
    end else begin
      apply_r <= {apply_r[STAGES-2:0], i_apply};
      slip_r  <= {slip_r[ST_OUT-1:0], i_slip};
      swap_r  <= {swap_r[ST_OUT-1:0], i_swap};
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

  always_ff @(posedge i_clk) begin
    dd_mode_r <= {dd_mode_r[STAGES-2:0], i_dd_mode};
    qam64_r   <= {qam64_r[STAGES-2:0], block_qam64};
  end

  // LOOP STATE
  logic        [  ACC_W-1:0] acc_r;  // holds A + 2^19, so its top bits are the rounded phase
  logic signed [INTEG_W-1:0] integ_r;
  logic        [PHASE_W-1:0] theta;

  assign theta = acc_r[ACC_W-1-:PHASE_W];

  // TABLE READ
  logic [PHASE_W-3:0] theta_fine;
  logic [  SIN_W-1:0] sin_value;
  logic [  SIN_W-1:0] cos_value;
  logic [  SIN_W-1:0] sin_value_r;
  logic [  SIN_W-1:0] cos_value_r;
  logic [        1:0] quadrant_r;
  logic [PHASE_W-1:0] theta_r     [ST_OUT+1];

  assign theta_fine = theta[PHASE_W-3:0];

  bqk_cpr_sin_table u_sin_table (
      .i_index(11'(theta_fine)),
      .o_value(sin_value)
  );

  bqk_cpr_sin_table u_cos_table (
      .i_index(11'(1024) - 11'(theta_fine)),
      .o_value(cos_value)
  );

  logic signed [SOFT_W-1:0] y_i_r[ST_OUT+1][SYMBOLS];
  logic signed [SOFT_W-1:0] y_q_r[ST_OUT+1][SYMBOLS];

  // Phase monitor is reset so that it reads known right after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '{default: '0};
    end else begin
      theta_r[0] <= theta;
      for (int stage = 1; stage <= ST_OUT; stage++) begin
        theta_r[stage] <= theta_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sin_value_r <= sin_value;
    cos_value_r <= cos_value;
    quadrant_r  <= theta[PHASE_W-1-:2];
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      y_i_r[0][symbol] <= i_y_i[symbol];
      y_q_r[0][symbol] <= i_y_q[symbol];
      for (int stage = 1; stage <= ST_OUT; stage++) begin
        y_i_r[stage][symbol] <= y_i_r[stage-1][symbol];
        y_q_r[stage][symbol] <= y_q_r[stage-1][symbol];
      end
    end
  end

  // SIGNED COSINE AND SINE, PRE-ADDS
  logic signed [TRIG_W-1:0] cosine;
  logic signed [TRIG_W-1:0] sine;
  logic signed [TRIG_W-1:0] cosine_r;
  logic signed [ PRE_W-1:0] cos_minus_sin_r;
  logic signed [ PRE_W-1:0] neg_cos_plus_sin_r;
  logic signed [  SOFT_W:0] y_sum_r            [SYMBOLS];

  always_comb begin
    unique case (quadrant_r)
      2'd0: begin
        cosine = $signed({1'b0, cos_value_r});
        sine   = $signed({1'b0, sin_value_r});
      end
      2'd1: begin
        cosine = -$signed({1'b0, sin_value_r});
        sine   = $signed({1'b0, cos_value_r});
      end
      2'd2: begin
        cosine = -$signed({1'b0, cos_value_r});
        sine   = -$signed({1'b0, sin_value_r});
      end
      default: begin
        cosine = $signed({1'b0, sin_value_r});
        sine   = -$signed({1'b0, cos_value_r});
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    cosine_r           <= cosine;
    cos_minus_sin_r    <= PRE_W'(cosine) - PRE_W'(sine);
    neg_cos_plus_sin_r <= -(PRE_W'(cosine) + PRE_W'(sine));
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      y_sum_r[symbol] <= (SOFT_W + 1)'(y_i_r[0][symbol]) + (SOFT_W + 1)'(y_q_r[0][symbol]);
    end
  end

  // THREE MULTIPLIES PER SYMBOL
  logic signed [PROD_W-1:0] prod_sum_r[SYMBOLS];
  logic signed [PROD_W-1:0] prod_i_r  [SYMBOLS];
  logic signed [PROD_W-1:0] prod_q_r  [SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      prod_sum_r[symbol] <= PROD_W'(cosine_r * y_sum_r[symbol]);
      prod_i_r[symbol]   <= PROD_W'(y_i_r[1][symbol] * neg_cos_plus_sin_r);
      prod_q_r[symbol]   <= PROD_W'(y_q_r[1][symbol] * cos_minus_sin_r);
    end
  end

  // ROUND AND SATURATE
  function automatic logic signed [SOFT_W-1:0] round_sat(input logic signed [PROD_W:0] value);
    logic signed [PROD_W:0] rounded;
    rounded = (value + (PROD_W + 1)'(1 << (ROT_FRAC - 1))) >>> ROT_FRAC;
    if (rounded > (PROD_W + 1)'(2 ** (SOFT_W - 1) - 1)) begin
      return SOFT_W'(2 ** (SOFT_W - 1) - 1);
    end else if (rounded < -(PROD_W + 1)'(2 ** (SOFT_W - 1))) begin
      return SOFT_W'(1 << (SOFT_W - 1));
    end
    return SOFT_W'(rounded);
  endfunction

  logic signed [SOFT_W-1:0] z_i_r[SYMBOLS];
  logic signed [SOFT_W-1:0] z_q_r[SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      z_i_r[symbol] <= round_sat(
          (PROD_W + 1)'(prod_sum_r[symbol]) - (PROD_W + 1)'(prod_q_r[symbol])
      );
      z_q_r[symbol] <= round_sat(
          (PROD_W + 1)'(prod_sum_r[symbol]) + (PROD_W + 1)'(prod_i_r[symbol])
      );
    end
  end

  // OUTPUTS
  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      o_z_i[symbol] = z_i_r[symbol];
      o_z_q[symbol] = z_q_r[symbol];
      o_y_i[symbol] = y_i_r[ST_OUT][symbol];
      o_y_q[symbol] = y_q_r[ST_OUT][symbol];
    end
  end

  assign o_theta = theta_r[ST_OUT];
  assign o_valid = valid_r[ST_OUT];
  assign o_apply = apply_r[ST_OUT];
  assign o_slip  = slip_r[ST_OUT];
  assign o_swap  = swap_r[ST_OUT];

  // DECISIONS AND DETECTOR PRODUCTS
  function automatic logic signed [DEC_W-1:0] decide(input logic signed [SOFT_W-1:0] value,
                                                     input logic dd_mode, input logic qam64);
    logic signed [DEC_W:0] level;
    logic signed [DEC_W:0] edge_level;
    edge_level = qam64 ? (DEC_W + 1)'(7) : (DEC_W + 1)'(3);
    if (!dd_mode) begin
      level = value[SOFT_W-1] ? -edge_level : edge_level;
    end else begin
      level = 2 * (DEC_W + 1)'(value >>> 8) + (DEC_W + 1)'(1);
      if (level > edge_level) level = edge_level;
      if (level < -edge_level) level = -edge_level;
    end
    return DEC_W'(level);
  endfunction

  logic signed [DPROD_W-1:0] cross_iq_r[SYMBOLS];
  logic signed [DPROD_W-1:0] cross_qi_r[SYMBOLS];
  logic        [ RING_W-2:0] square_i_r[SYMBOLS];
  logic        [ RING_W-2:0] square_q_r[SYMBOLS];

  always_ff @(posedge i_clk) begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      logic signed [ DEC_W-1:0] decision_i;
      logic signed [ DEC_W-1:0] decision_q;
      logic signed [SOFT_W-5:0] coarse_i;
      logic signed [SOFT_W-5:0] coarse_q;
      decision_i = decide(z_i_r[symbol], dd_mode_r[ST_OUT], qam64_r[ST_OUT]);
      decision_q = decide(z_q_r[symbol], dd_mode_r[ST_OUT], qam64_r[ST_OUT]);
      coarse_i   = (SOFT_W - 4)'(z_i_r[symbol] >>> 4);
      coarse_q   = (SOFT_W - 4)'(z_q_r[symbol] >>> 4);
      cross_iq_r[symbol] <= DPROD_W'(z_q_r[symbol] * decision_i);
      cross_qi_r[symbol] <= DPROD_W'(z_i_r[symbol] * decision_q);
      square_i_r[symbol] <= (RING_W - 1)'(coarse_i * coarse_i);
      square_q_r[symbol] <= (RING_W - 1)'(coarse_q * coarse_q);
    end
  end

  // DETECTOR TERMS AND ADDER TREE
  logic signed [SUM_W-1:0] term[SYMBOLS];

  always_comb begin
    for (int symbol = 0; symbol < SYMBOLS; symbol++) begin
      logic [RING_W-1:0] radius;
      logic              counted;
      radius = RING_W'(square_i_r[symbol]) + RING_W'(square_q_r[symbol]);
      counted = dd_mode_r[ST_DETECT] || (radius >= (qam64_r[ST_DETECT] ? RING_QAM64 : RING_QAM16));
      term[symbol] = counted ?
          SUM_W'(TERM_W'(cross_iq_r[symbol]) - TERM_W'(cross_qi_r[symbol])) : '0;
    end
  end

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned INPUTS = (SYMBOLS + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int unsigned NODES = (INPUTS + 1) / 2;
    logic signed [SUM_W-1:0] source[SYMBOLS];
    logic signed [SUM_W-1:0] node  [SYMBOLS];
    logic signed [SUM_W-1:0] result[SYMBOLS];

    if (level == 1) begin : g_first
      assign source = term;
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

  logic signed [SUM_W-1:0] detector_r[TREE_PAD+1];

  assign detector_r[0] = g_level[TREE_LEVELS].result[0];

  for (genvar stage = 1; stage <= TREE_PAD; stage++) begin : g_pad
    always_ff @(posedge i_clk) detector_r[stage] <= detector_r[stage-1];
  end

  // NORMALIZE PER SYMBOL
  logic        [         1:0] gain_shift;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [  NORM_W-1:0] norm_r;

  always_comb begin
    if (!dd_mode_r[ST_SUM]) begin
      gain_shift = 2'd3;
    end else begin
      gain_shift = qam64_r[ST_SUM] ? 2'd0 : 2'd2;
    end
    scaled = SCALED_W'(detector_r[TREE_PAD]) <<< gain_shift;
  end

  always_ff @(posedge i_clk) begin
    norm_r <= NORM_W'(scaled * $signed({1'b0, RECIP_W'(RECIP)}));
  end

  // GAIN SHIFTS
  function automatic logic signed [NORM_W-1:0] round_shift(input logic signed [NORM_W-1:0] value,
                                                           input logic [4:0] shift);
    logic signed [NORM_W:0] half;
    if (shift == 0) return value;
    half = (NORM_W + 1)'(1) <<< (shift - 1);
    return NORM_W'(((NORM_W + 1)'(value) + half) >>> shift);
  endfunction

  logic        [ ACC_W-1:0] prop_step_r;
  logic signed [NORM_W-1:0] integ_step_r;
  cpr_cfg_t                 cfg_norm_r;  // shifts of the block in norm_r

  // Select the shifts with the RECIP multiply, so that the apply multiplexer
  // stays out of the rounding shifters.
  assign cfg_block = apply_r[ST_SUM] ? cfg_staged_r : cfg_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_active_r <= CFG_RESET;
    end else if (apply_r[ST_SUM]) begin
      cfg_active_r <= cfg_staged_r;
    end
  end

  always_ff @(posedge i_clk) cfg_norm_r <= cfg_block;

  always_ff @(posedge i_clk) begin
    prop_step_r  <= ACC_W'(round_shift(norm_r, 5'(cfg_norm_r.kp_shift)));
    integ_step_r <= round_shift(norm_r, cfg_norm_r.ki_shift);
  end

  // LOOP UPDATE
  // A step of magnitude 2^INTEG_W or more saturates the integrator whatever
  // its value, so it is detected from the upper bits and the add is kept
  // two bits wider than the integrator to shorten the loop.
  localparam int unsigned SUM_NARROW_W = INTEG_W + 2;
  localparam logic signed [SUM_NARROW_W-1:0] INTEG_MAX = SUM_NARROW_W'(2 ** (INTEG_W - 1) - 1);
  localparam logic signed [SUM_NARROW_W-1:0] INTEG_MIN = -SUM_NARROW_W'(2 ** (INTEG_W - 1));

  logic                           step_fits;  // the step fits in INTEG_W + 1 bits
  logic signed [SUM_NARROW_W-1:0] integ_sum;

  assign step_fits = (integ_step_r[NORM_W-1:INTEG_W] == '0)
      || (integ_step_r[NORM_W-1:INTEG_W] == '1);
  assign integ_sum = SUM_NARROW_W'(integ_r) + SUM_NARROW_W'($signed(integ_step_r[INTEG_W:0]));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      acc_r   <= ACC_RESET;
      integ_r <= '0;
    end else if (valid_r[ST_GAIN]) begin
      acc_r <= acc_r + prop_step_r + ACC_W'(integ_r);
      if (!step_fits) begin
        integ_r <= integ_step_r[NORM_W-1] ? INTEG_W'(INTEG_MIN) : INTEG_W'(INTEG_MAX);
      end else if (integ_sum > INTEG_MAX) begin
        integ_r <= INTEG_W'(INTEG_MAX);
      end else if (integ_sum < INTEG_MIN) begin
        integ_r <= INTEG_W'(INTEG_MIN);
      end else begin
        integ_r <= INTEG_W'(integ_sum);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
    assert (ST_GAIN == 10 || TREE_LEVELS > 7)
    else $error("loop delay is not 12 blocks");
  end

  a_reset_clears_valid :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && valid_r == '0);

  a_soft_reset_clears_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |=> valid_r == '0);

  a_phase_holds_without_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_rst_n && !i_soft_rst && !valid_r[ST_GAIN] |=> $stable(
      acc_r
  ) && $stable(
      integ_r
  ));

  a_rounding_offset_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |=> acc_r == ACC_RESET);

  a_outputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_apply, o_theta}
  ));
`endif

endmodule
