// Field synthesis from log amplitude and Hilbert phase.
module bqk_field
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_soft_rst,
    input  logic                          i_valid,
    input  logic                          i_apply,
    input  logic [LANES-1:0][  LOG_W-1:0] i_log,
    input  logic [LANES-1:0][PHASE_W-1:0] i_phase,
    output logic                          o_valid,
    output logic                          o_apply,
    output logic [LANES-1:0][FIELD_W-1:0] o_i,
    output logic [LANES-1:0][FIELD_W-1:0] o_q
);

  localparam int unsigned DELAY = hilbert_latency(LANES);
  localparam int unsigned PIPE = 5;
  localparam int unsigned TRIG_W = 14;
  localparam int unsigned AMP_W = 14;
  localparam int unsigned INDEX_W = 7;
  localparam int unsigned FRAC_W = LOG_W - INDEX_W;
  localparam int unsigned SLOPE_W = 10;
  localparam int unsigned INTERP_W = AMP_W + FRAC_W + 1;
  localparam int unsigned PROD_W = AMP_W + 1 + TRIG_W;
  localparam int unsigned OUT_SHIFT = 16;
  localparam int unsigned SHIFTED_W = PROD_W - OUT_SHIFT;
  localparam logic [INTERP_W-1:0] INTERP_ROUND = INTERP_W'(1 << (FRAC_W - 1));
  localparam logic signed [PROD_W-1:0] OUT_ROUND = PROD_W'(1 << (OUT_SHIFT - 1));
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((1 << (FIELD_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = -SHIFTED_W'(1 << (FIELD_W - 1));

  // LOG DELAY
  logic [LANES-1:0][LOG_W-1:0] log_delay_r[DELAY];

  always_ff @(posedge i_clk) begin
    log_delay_r[0] <= i_log;
    for (int stage = 1; stage < DELAY; stage++) begin
      log_delay_r[stage] <= log_delay_r[stage-1];
    end
  end

  // EXPONENTIAL TABLE READ
  logic [LANES-1:0][  AMP_W-1:0] exp_base;
  logic [LANES-1:0][SLOPE_W-1:0] exp_slope;
  logic [LANES-1:0][  AMP_W-1:0] exp_base_r;
  logic [LANES-1:0][SLOPE_W-1:0] exp_slope_r;
  logic [LANES-1:0][ FRAC_W-1:0] exp_frac_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_exp_table
    bqk_exp_table u_table (
        .i_index({
          ~log_delay_r[DELAY-1][lane][LOG_W-1], log_delay_r[DELAY-1][lane][LOG_W-2-:INDEX_W-1]
        }),
        .o_base(exp_base[lane]),
        .o_slope(exp_slope[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    exp_base_r  <= exp_base;
    exp_slope_r <= exp_slope;
    for (int lane = 0; lane < LANES; lane++) begin
      exp_frac_r[lane] <= log_delay_r[DELAY-1][lane][FRAC_W-1:0];
    end
  end

  // EXPONENTIAL INTERPOLATION
  logic [LANES-1:0][AMP_W-1:0] amp_r;
  logic [LANES-1:0][AMP_W-1:0] amp_delay_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [INTERP_W-1:0] interp;
      interp = (INTERP_W'(exp_base_r[lane]) << FRAC_W)
          + INTERP_W'(exp_slope_r[lane]) * INTERP_W'(exp_frac_r[lane])
          + INTERP_ROUND;
      amp_r[lane] <= AMP_W'(interp >> FRAC_W);
    end
    amp_delay_r <= amp_r;
  end

  // SINE AND COSINE
  logic [LANES-1:0][TRIG_W-1:0] sin;
  logic [LANES-1:0][TRIG_W-1:0] cos;

  bqk_sincos #(
      .LANES  (LANES),
      .PHASE_W(PHASE_W),
      .OUT_W  (TRIG_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_phase(i_phase),
      .o_sin  (sin),
      .o_cos  (cos)
  );

  // POLAR TO CARTESIAN
  logic [LANES-1:0][PROD_W-1:0] prod_i_r;
  logic [LANES-1:0][PROD_W-1:0] prod_q_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_i_r[lane] <= $signed({1'b0, amp_delay_r[lane]}) * $signed(cos[lane]);
      prod_q_r[lane] <= $signed({1'b0, amp_delay_r[lane]}) * $signed(sin[lane]);
    end
  end

  // ROUNDING AND SATURATION
  logic [LANES-1:0][FIELD_W-1:0] field_i_r;
  logic [LANES-1:0][FIELD_W-1:0] field_q_r;

  function automatic logic [FIELD_W-1:0] round_field(input logic [PROD_W-1:0] prod);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(($signed(prod) + OUT_ROUND) >>> OUT_SHIFT);
    if (shifted > OUT_MAX) begin
      return FIELD_W'(OUT_MAX);
    end else if (shifted < OUT_MIN) begin
      return FIELD_W'(OUT_MIN);
    end
    return FIELD_W'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      field_i_r[lane] <= round_field(prod_i_r[lane]);
      field_q_r[lane] <= round_field(prod_q_r[lane]);
    end
  end

  // VALID AND TAG
  logic [PIPE-1:0] valid_r;
  logic [PIPE-1:0] apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      apply_r <= '0;
    end else begin
      valid_r <= i_soft_rst ? '0 : {valid_r[PIPE-2:0], i_valid};
      apply_r <= {apply_r[PIPE-2:0], i_apply};
    end
  end

  assign o_valid = valid_r[PIPE-1];
  assign o_apply = apply_r[PIPE-1];
  assign o_i     = field_i_r;
  assign o_q     = field_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_soft_rst |=> valid_r == '0)
  else $error("valid bit survived a soft reset");

  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_apply)
  else $error("control outputs not cleared by reset");

  // The quiet window is in the antecedent, so a reset inside it needs no disable
  assert property (@(posedge i_clk) i_rst_n && !i_soft_rst && i_valid ##1
      (i_rst_n && !i_soft_rst) [* PIPE - 1] |=> o_valid)
  else $error("valid block lost in the field pipeline");
`endif

endmodule
