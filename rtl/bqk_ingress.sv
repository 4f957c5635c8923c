// ADC ingress: dark level, AGC gain, clips and lost valid.
module bqk_ingress
  import bqk_pkg::*;
#(
    parameter  int unsigned LANES = 140,
    localparam int unsigned CNT_W = $clog2(LANES + 1)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_soft_rst,
    input  logic                             i_adc_valid,
    input  logic     [ LANES-1:0][ADC_W-1:0] i_adc_data,
    input  logic                             i_apply,
    input  agc_cfg_t                         i_cfg,
    output logic                             o_valid,
    output logic                             o_apply,
    output logic     [ LANES-1:0][INT_W-1:0] o_int,
    output logic     [ CNT_W-1:0]            o_clip_count,
    output logic                             o_lost_valid,
    output logic     [GAIN_W-1:0]            o_gain
);

  localparam int unsigned DIFF_W = ADC_W + 1;
  localparam int unsigned PROD_W = DIFF_W + GAIN_W;
  localparam int unsigned SHIFTED_W = PROD_W - GAIN_FRAC;
  localparam logic signed [PROD_W-1:0] PROD_ROUND = PROD_W'(1 << (GAIN_FRAC - 1));
  localparam logic signed [SHIFTED_W-1:0] INT_MAX = SHIFTED_W'((1 << (INT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] INT_MIN = -SHIFTED_W'(1 << (INT_W - 1));
  localparam logic [ADC_W-1:0] CODE_LOW = '0;
  localparam logic [ADC_W-1:0] CODE_HIGH = '1;
  localparam logic [DARK_W-1:0] DARK_RESET = '0;

  // S1 INPUT REGISTER
  logic [ LANES-1:0][ADC_W-1:0] code_s1_r;
  logic                         adc_valid_s1_r;
  logic                         soft_rst_s1_r;
  logic                         apply_s1_r;
  logic                         valid_s1;
  logic                         accepted_prev_r;
  logic                         lost_valid_r;
  logic [DARK_W-1:0]            dark_level_r;

  always_ff @(posedge i_clk) begin
    code_s1_r <= i_adc_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adc_valid_s1_r <= 1'b0;
      soft_rst_s1_r  <= 1'b0;
      apply_s1_r     <= 1'b0;
    end else begin
      adc_valid_s1_r <= i_adc_valid;
      soft_rst_s1_r  <= i_soft_rst;
      apply_s1_r     <= i_apply;
    end
  end

  assign valid_s1 = adc_valid_s1_r & ~soft_rst_s1_r;

  // dark level for the slot entering S1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dark_level_r <= DARK_RESET;
    end else if (i_apply) begin
      dark_level_r <= i_cfg.dark_level;
    end
  end

  // LOST VALID
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_prev_r <= 1'b0;
      lost_valid_r    <= 1'b0;
    end else begin
      accepted_prev_r <= valid_s1;
      lost_valid_r    <= ~adc_valid_s1_r & ~soft_rst_s1_r & accepted_prev_r;
    end
  end

  assign o_lost_valid = lost_valid_r;

  // S2 DARK LEVEL AND RAILS
  logic [LANES-1:0][DIFF_W-1:0] diff_s2_r;
  logic [LANES-1:0]             rail_s2_r;
  logic                         valid_s2_r;
  logic                         apply_s2_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      diff_s2_r[lane] <= {1'b0, code_s1_r[lane]} - {1'b0, dark_level_r};
      rail_s2_r[lane] <= (code_s1_r[lane] == CODE_LOW) || (code_s1_r[lane] == CODE_HIGH);
    end
  end

  // S3 GAIN PRODUCT
  logic [ LANES-1:0][PROD_W-1:0] prod_s3_r;
  logic [ LANES-1:0]             rail_s3_r;
  logic [GAIN_W-1:0]             gain_s3_r;
  logic [GAIN_W-1:0]             gain;
  logic                          valid_s3_r;
  logic                          apply_s3_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      prod_s3_r[lane] <= $signed(diff_s2_r[lane]) * $signed({1'b0, gain}) + PROD_ROUND;
    end
    rail_s3_r <= rail_s2_r;
    gain_s3_r <= gain;
  end

  // S4 SATURATION AND CLIP COUNT
  logic [ LANES-1:0][SHIFTED_W-1:0] shifted;
  logic [ LANES-1:0]                clip;
  logic [ LANES-1:0][    INT_W-1:0] int_s4_r;
  logic [ CNT_W-1:0]                clip_count;
  logic [ CNT_W-1:0]                clip_count_s4_r;
  logic [GAIN_W-1:0]                gain_s4_r;
  logic                             valid_s4_r;
  logic                             apply_s4_r;

  always_comb begin
    clip_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      shifted[lane] = SHIFTED_W'($signed(prod_s3_r[lane]) >>> GAIN_FRAC);
      clip[lane] = rail_s3_r[lane] || ($signed(shifted[lane]) > INT_MAX) ||
          ($signed(shifted[lane]) < INT_MIN);
      clip_count = clip_count + CNT_W'(clip[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if ($signed(shifted[lane]) > INT_MAX) begin
        int_s4_r[lane] <= INT_W'(INT_MAX);
      end else if ($signed(shifted[lane]) < INT_MIN) begin
        int_s4_r[lane] <= INT_W'(INT_MIN);
      end else begin
        int_s4_r[lane] <= INT_W'(shifted[lane]);
      end
    end
    gain_s4_r <= gain_s3_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_count_s4_r <= '0;
    end else begin
      clip_count_s4_r <= (valid_s3_r && !i_soft_rst) ? clip_count : '0;
    end
  end

  // VALID AND TAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_s2_r <= 1'b0;
      valid_s3_r <= 1'b0;
      valid_s4_r <= 1'b0;
      apply_s2_r <= 1'b0;
      apply_s3_r <= 1'b0;
      apply_s4_r <= 1'b0;
    end else begin
      valid_s2_r <= valid_s1 & ~i_soft_rst;
      valid_s3_r <= valid_s2_r & ~i_soft_rst;
      valid_s4_r <= valid_s3_r & ~i_soft_rst;
      apply_s2_r <= apply_s1_r;
      apply_s3_r <= apply_s2_r;
      apply_s4_r <= apply_s3_r;
    end
  end

  // GAIN LOOP
  bqk_agc #(
      .LANES(LANES)
  ) u_agc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (i_soft_rst),
      .i_valid     (valid_s4_r),
      .i_apply     (apply_s4_r),
      .i_int       (int_s4_r),
      .i_loop_shift(i_cfg.loop_shift),
      .i_freeze    (i_cfg.freeze),
      .i_override  (i_cfg.use_set),
      .i_gain_set  (i_cfg.gain_set),
      .o_gain      (gain)
  );

  assign o_valid      = valid_s4_r;
  assign o_apply      = apply_s4_r;
  assign o_int        = int_s4_r;
  assign o_clip_count = clip_count_s4_r;
  assign o_gain       = gain_s4_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (LANES % 14 != 0) begin : g_lanes_check
    $error("LANES must be a multiple of 14");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid |-> o_clip_count == '0)
  else $error("clip count outside a valid block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_valid |=> !o_lost_valid)
  else $error("lost valid longer than one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_valid |-> !$past(valid_s1))
  else $error("lost valid after a block that was not a gap");

  assert property (@(posedge i_clk) i_soft_rst |=> !valid_s2_r && !valid_s3_r && !valid_s4_r)
  else $error("valid bit survived a soft reset");

  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_apply && !o_lost_valid)
  else $error("control outputs not cleared by reset");
`endif

endmodule
