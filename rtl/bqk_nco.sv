// Parallel NCO mixer that shifts the field to baseband.
module bqk_nco
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          LOW_CSPR = 1'b0,
    parameter bit          VOLTERRA = 1'b0
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_soft_rst,
    input  logic                                i_valid,
    input  logic                                i_apply,
    input  logic     [  LANES-1:0][FIELD_W-1:0] i_i,
    input  logic     [  LANES-1:0][FIELD_W-1:0] i_q,
    input  nco_cfg_t                            i_cfg,
    output logic                                o_valid,
    output logic                                o_apply,
    output logic     [  LANES-1:0][FIELD_W-1:0] o_i,
    output logic     [  LANES-1:0][FIELD_W-1:0] o_q,
    output logic     [THETA_W-1:0]              o_theta,     // block phase of the slot on o_i
    output logic     [ FREQ_W-1:0]              o_freq       // word the slot was rotated with
);

  localparam int unsigned PIPE = 8;
  localparam int unsigned TRIG_PHASE_W = 14;
  localparam int unsigned TRIG_W = 14;
  localparam int unsigned SINCOS_LATENCY = 3;
  localparam int unsigned ALIGN = 2 + SINCOS_LATENCY;
  localparam int unsigned FACTOR_DIGITS = $clog2(LANES) + 2;
  localparam int unsigned WORD_W = NCO_W + (LOW_CSPR ? 1 : 0);  // extra bit keeps F/2 exact
  localparam logic [WORD_W-1:0] PHASE_ROUND = WORD_W'(1) << (WORD_W - TRIG_PHASE_W - 1);
  localparam int unsigned SUM_AB_W = FIELD_W + 1;
  localparam int unsigned TRIG_SUM_W = TRIG_W + 1;
  localparam int unsigned PROD_W = FIELD_W + TRIG_SUM_W;
  localparam int unsigned TOTAL_W = PROD_W + 1;
  localparam int unsigned OUT_SHIFT = 12;
  localparam int unsigned SHIFTED_W = TOTAL_W - OUT_SHIFT;
  localparam logic signed [TOTAL_W-1:0] OUT_ROUND = TOTAL_W'(1 << (OUT_SHIFT - 1));
  localparam logic signed [SHIFTED_W-1:0] OUT_MAX = SHIFTED_W'((1 << (FIELD_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] OUT_MIN = -SHIFTED_W'(1 << (FIELD_W - 1));

  // Multiply by a constant as signed-digit shifts, left in carry-save form.
  // The carry-propagate add waits for the next stage, because a full add
  // here after the frequency select leaves almost no slack at 400 MHz.
  function automatic logic [1:0][WORD_W-1:0] times_constant(input logic [WORD_W-1:0] value,
                                                            input int unsigned factor);
    logic        [WORD_W-1:0] sum;
    logic        [WORD_W-1:0] carry;
    logic        [WORD_W-1:0] term;
    logic        [WORD_W-1:0] negatives;
    logic                     active;
    int unsigned              rest;
    sum       = '0;
    carry     = '0;
    negatives = '0;
    rest      = factor;
    for (int digit = 0; digit <= FACTOR_DIGITS; digit++) begin
      active = 1'b1;
      if (digit == FACTOR_DIGITS) begin
        term = negatives;
      end else if (rest[1:0] == 2'b11) begin
        term      = ~(value << digit);
        negatives = negatives + 1'b1;
        rest      = rest + 1;
      end else if (rest[1:0] == 2'b01) begin
        term = value << digit;
        rest = rest - 1;
      end else begin
        term   = '0;
        active = 1'b0;
      end
      if (active) begin
        {carry, sum} = {((sum & carry) | (sum & term) | (carry & term)) << 1, sum ^ carry ^ term};
      end
      rest = rest >> 1;
    end
    return {carry, sum};
  endfunction

  // FREQUENCY AND LANE STEPS
  logic [ NCO_W-1:0]                         freq_r;
  logic [ NCO_W-1:0]                         freq;
  logic [WORD_W-1:0]                         freq_word;
  logic [ LANES-1:0][       1:0][WORD_W-1:0] lane_step_r;  // sum and carry
  logic [       1:0][WORD_W-1:0]             block_step_r;  // sum and carry
  logic [WORD_W-1:0]                         theta_r;

  assign freq      = i_apply ? i_cfg.freq : freq_r;
  // Sign-extend so that a negative offset stays negative at the half-sample
  // step; zero extension would add half a turn to every odd lane.
  assign freq_word = WORD_W'($signed(freq));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freq_r       <= '0;
      block_step_r <= '0;
      theta_r      <= '0;
    end else begin
      freq_r       <= freq;
      block_step_r <= times_constant(freq_word, LANES);
      theta_r      <= i_soft_rst ? '0 : theta_r + block_step_r[0] + block_step_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_step_r[lane] <= times_constant(freq_word, lane);
    end
  end

  // LANE PHASE
  logic [LANES-1:0][TRIG_PHASE_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      phase_r[lane] <= TRIG_PHASE_W'((theta_r + lane_step_r[lane][0] + lane_step_r[lane][1] +
                                      PHASE_ROUND) >> (WORD_W - TRIG_PHASE_W));
    end
  end

  // SINE AND COSINE
  logic [LANES-1:0][TRIG_W-1:0] sin;
  logic [LANES-1:0][TRIG_W-1:0] cos;

  bqk_sincos #(
      .LANES  (LANES),
      .PHASE_W(TRIG_PHASE_W),
      .OUT_W  (TRIG_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_phase(phase_r),
      .o_sin  (sin),
      .o_cos  (cos)
  );

  // SAMPLE ALIGNMENT
  logic [LANES-1:0][FIELD_W-1:0] x_i_r[ALIGN];
  logic [LANES-1:0][FIELD_W-1:0] x_q_r[ALIGN];

  always_ff @(posedge i_clk) begin
    x_i_r[0] <= i_i;
    x_q_r[0] <= i_q;
    for (int stage = 1; stage < ALIGN; stage++) begin
      x_i_r[stage] <= x_i_r[stage-1];
      x_q_r[stage] <= x_q_r[stage-1];
    end
  end

  // PRE-ADDS
  logic [LANES-1:0][  SUM_AB_W-1:0] sum_ab_r;
  logic [LANES-1:0][   FIELD_W-1:0] a_r;
  logic [LANES-1:0][   FIELD_W-1:0] b_r;
  logic [LANES-1:0][    TRIG_W-1:0] cos_r;
  logic [LANES-1:0][TRIG_SUM_W-1:0] neg_sum_r;
  logic [LANES-1:0][TRIG_SUM_W-1:0] diff_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_ab_r[lane] <= SUM_AB_W'($signed(
          x_i_r[ALIGN-1][lane]
      )) + SUM_AB_W'($signed(
          x_q_r[ALIGN-1][lane]
      ));
      neg_sum_r[lane] <= -TRIG_SUM_W'($signed(sin[lane])) - TRIG_SUM_W'($signed(cos[lane]));
      diff_r[lane] <= TRIG_SUM_W'($signed(cos[lane])) - TRIG_SUM_W'($signed(sin[lane]));
    end
    a_r   <= x_i_r[ALIGN-1];
    b_r   <= x_q_r[ALIGN-1];
    cos_r <= cos;
  end

  // THREE PRODUCTS
  logic [LANES-1:0][PROD_W-1:0] k1_r;
  logic [LANES-1:0][PROD_W-1:0] k2_r;
  logic [LANES-1:0][PROD_W-1:0] k3_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      k1_r[lane] <= $signed(cos_r[lane]) * $signed(sum_ab_r[lane]);
      k2_r[lane] <= $signed(a_r[lane]) * $signed(neg_sum_r[lane]);
      k3_r[lane] <= $signed(b_r[lane]) * $signed(diff_r[lane]);
    end
  end

  // SUMS, ROUNDING AND SATURATION
  logic [LANES-1:0][FIELD_W-1:0] out_i_r;
  logic [LANES-1:0][FIELD_W-1:0] out_q_r;

  function automatic logic [FIELD_W-1:0] round_field(input logic signed [TOTAL_W-1:0] total);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'((total + OUT_ROUND) >>> OUT_SHIFT);
    if (shifted > OUT_MAX) begin
      return FIELD_W'(OUT_MAX);
    end else if (shifted < OUT_MIN) begin
      return FIELD_W'(OUT_MIN);
    end
    return FIELD_W'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_i_r[lane] <= round_field(TOTAL_W'($signed(k1_r[lane])) - TOTAL_W'($signed(k3_r[lane])));
      out_q_r[lane] <= round_field(TOTAL_W'($signed(k1_r[lane])) + TOTAL_W'($signed(k2_r[lane])));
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
  assign o_i     = out_i_r;
  assign o_q     = out_q_r;

  // PHASE AND WORD WITH THE BLOCK
  if (VOLTERRA) begin : g_volterra
    // theta_r and freq_r hold the phase and word of the slot that entered
    // one cycle earlier, so the line is one stage shorter than PIPE.
    logic [   PIPE-2:0][THETA_W-1:0] theta_line_r;
    logic [   PIPE-2:0][ FREQ_W-1:0] freq_line_r;
    logic [THETA_W-1:0]              theta_turns;

    // The low-CSPR phase has one more fraction bit, and that bit is always zero.
    assign theta_turns = THETA_W'(theta_r >> (WORD_W - THETA_W));

    always_ff @(posedge i_clk) begin
      theta_line_r <= {theta_line_r[PIPE-3:0], theta_turns};
      freq_line_r  <= {freq_line_r[PIPE-3:0], freq_r};
    end

    assign o_theta = theta_line_r[PIPE-2];
    assign o_freq  = freq_line_r[PIPE-2];

`ifndef SYNTHESIS
    a_theta_lsb_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (WORD_W == THETA_W) || !theta_r[0])
    else $error("half-sample bit of the block phase set");

    a_freq_with_block :
    assert property (@(posedge i_clk) i_rst_n [* PIPE + 1] |-> o_freq == $past(freq, PIPE))
    else $error("NCO word not delayed with its block");
`endif
  end else begin : g_no_volterra
    assign o_theta = '0;
    assign o_freq  = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_soft_rst |=> theta_r == '0 && valid_r == '0)
  else $error("NCO phase not cleared by soft reset");

  assert property (@(posedge i_clk) !i_rst_n |=> theta_r == '0 && !o_valid && !o_apply)
  else $error("NCO not reset");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_apply |=> freq_r == $past(
      freq_r
  ))
  else $error("frequency changed without the tag");
`endif

endmodule
