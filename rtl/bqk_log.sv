// Log amplitude 0.5 ln(I/IREF) per lane with floor clamp.
module bqk_log
  import bqk_pkg::*;
#(
    parameter  int unsigned LANES = 140,
    localparam int unsigned CNT_W = $clog2(LANES + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_soft_rst,
    input  logic                            i_valid,
    input  logic                            i_apply,
    input  logic     [LANES-1:0][INT_W-1:0] i_int,
    input  log_cfg_t                        i_cfg,
    output logic                            o_valid,
    output logic                            o_apply,
    output logic     [LANES-1:0][LOG_W-1:0] o_log,
    output logic     [CNT_W-1:0]            o_floor_count
);

  localparam int unsigned EXP_W = $clog2(INT_W);
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned FRAC_W = INT_W - 1 - INDEX_W;
  localparam int unsigned BASE_W = 12;
  localparam int unsigned SLOPE_W = 7;
  localparam int unsigned MANT_W = BASE_W + FRAC_W;
  localparam int unsigned TERM_W = 23;
  localparam int unsigned SUM_W = TERM_W + 1;
  localparam int unsigned OUT_SHIFT = MANT_W - LOG_FRAC + 1;
  localparam int signed EXP_STEP = 181704;  // 0.5 ln 2 in units of 2^-19
  localparam int signed IREF_EXP = $clog2(IREF);
  localparam logic [SUM_W-1:0] OUT_ROUND = SUM_W'(1 << (OUT_SHIFT - 1));
  localparam logic [INT_W-1:0] FLOOR_RESET = INT_W'(1);
  localparam logic [INT_W-1:0] FLOOR_MIN = INT_W'(1);
  localparam int unsigned PIPE = 5;

  // FLOOR CLAMP
  logic [INT_W-1:0] floor_r;
  logic [INT_W-1:0] floor_level;
  logic [INT_W-1:0] floor_min;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_r <= FLOOR_RESET;
    end else if (i_apply) begin
      floor_r <= i_cfg.floor_level;
    end
  end

  assign floor_level = i_apply ? i_cfg.floor_level : floor_r;
  assign floor_min   = (floor_level == '0) ? FLOOR_MIN : floor_level;

  logic [LANES-1:0][INT_W-1:0] x_r;
  logic [LANES-1:0]            clamp_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if ($signed({i_int[lane][INT_W-1], i_int[lane]}) <= $signed({1'b0, floor_min})) begin
        x_r[lane]     <= floor_min;
        clamp_r[lane] <= 1'b1;
      end else begin
        x_r[lane]     <= i_int[lane];
        clamp_r[lane] <= 1'b0;
      end
    end
  end

  // LEADING ONE AND NORMALIZATION
  logic [LANES-1:0][  EXP_W-1:0] exp_r;
  logic [LANES-1:0][INDEX_W-1:0] index_r;
  logic [LANES-1:0][ FRAC_W-1:0] frac_r;
  logic [CNT_W-1:0]              clamp_count;
  logic [ PIPE-1:1][  CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [EXP_W-1:0] position;
      logic [INT_W-2:0] fraction;
      position = '0;
      for (int bit_index = 0; bit_index < INT_W; bit_index++) begin
        if (x_r[lane][bit_index]) begin
          position = EXP_W'(bit_index);
        end
      end
      fraction = (INT_W - 1)'(x_r[lane] << (EXP_W'(INT_W - 1) - position));
      exp_r[lane]   <= position;
      index_r[lane] <= fraction[INT_W-2-:INDEX_W];
      frac_r[lane]  <= fraction[FRAC_W-1:0];
    end
  end

  always_comb begin
    clamp_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      clamp_count = clamp_count + CNT_W'(clamp_r[lane]);
    end
  end

  // TABLE READ
  logic [LANES-1:0][ BASE_W-1:0] base;
  logic [LANES-1:0][SLOPE_W-1:0] slope;
  logic [LANES-1:0][ BASE_W-1:0] base_r;
  logic [LANES-1:0][SLOPE_W-1:0] slope_r;
  logic [LANES-1:0][ FRAC_W-1:0] frac_table_r;
  logic [LANES-1:0][  EXP_W-1:0] exp_table_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    bqk_log_table u_table (
        .i_index(index_r[lane]),
        .o_base (base[lane]),
        .o_slope(slope[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    base_r       <= base;
    slope_r      <= slope;
    frac_table_r <= frac_r;
    exp_table_r  <= exp_r;
  end

  // INTERPOLATION AND EXPONENT TERM
  logic [LANES-1:0][MANT_W-1:0] mant_r;
  logic [LANES-1:0][TERM_W-1:0] term_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      mant_r[lane] <= (MANT_W'(base_r[lane]) << FRAC_W) + MANT_W'(slope_r[lane]) * MANT_W'(frac_table_r[lane]);
      term_r[lane] <= TERM_W'((int'(exp_table_r[lane]) - IREF_EXP) * EXP_STEP);
    end
  end

  // SUM AND ROUNDING
  logic [LANES-1:0][LOG_W-1:0] log_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-1:0] total;
      total = SUM_W'(mant_r[lane]) + SUM_W'($signed(term_r[lane])) + OUT_ROUND;
      log_r[lane] <= LOG_W'(total >>> OUT_SHIFT);
    end
  end

  // VALID, TAG AND COUNT
  logic [PIPE-1:0] valid_r;
  logic [PIPE-1:0] apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      apply_r <= '0;
      count_r <= '0;
    end else begin
      valid_r <= i_soft_rst ? '0 : {valid_r[PIPE-2:0], i_valid};
      apply_r <= {apply_r[PIPE-2:0], i_apply};
      count_r[1] <= (valid_r[0] && !i_soft_rst) ? clamp_count : '0;
      for (int stage = 2; stage < PIPE; stage++) begin
        count_r[stage] <= i_soft_rst ? '0 : count_r[stage-1];
      end
    end
  end

  assign o_valid       = valid_r[PIPE-1];
  assign o_apply       = apply_r[PIPE-1];
  assign o_log         = log_r;
  assign o_floor_count = count_r[PIPE-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_floor_count == '0)
  else $error("floor count outside a valid block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) x_r[0] != '0 || !valid_r[0])
  else $error("zero reached the leading-one detector");

  assert property (@(posedge i_clk) i_soft_rst |=> valid_r == '0)
  else $error("valid bit survived a soft reset");

  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_apply && o_floor_count == '0)
  else $error("control outputs not cleared by reset");
`endif

endmodule
