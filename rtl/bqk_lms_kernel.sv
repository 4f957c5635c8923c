// Delayed block LMS gradient and increments of the second-order Volterra kernel.
module bqk_lms_kernel
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES      = 140,
    parameter int unsigned LOOP_DELAY = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    input logic [LANES-1:0][FIELD_W-1:0] i_x_i,  // block u in cycle u + 1
    input logic [LANES-1:0][FIELD_W-1:0] i_x_q,
    input logic [THETA_W-1:0] i_x_theta,  // cycle u
    input logic [FREQ_W-1:0] i_x_freq,
    input logic [V_LAGS-1:0][MEAN_W-1:0] i_x_mean_i,  // cycle u + 3
    // verilator lint_off UNUSEDSIGNAL
    // The mean of lag zero is real, so its imaginary part is not kept
    input logic [V_LAGS-1:0][MEAN_W-1:0] i_x_mean_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic [3:0] i_offset,  // 2m + p, cycle u + D - 10
    input logic [PSI_W-1:0] i_psi,
    input logic i_valid,  // gradient valid, cycle u + D - 5
    input logic i_dd_mode,  // with i_valid
    input logic i_apply,  // tag on i_zc, cycle u + D - 6
    input volterra_cfg_t i_cfg,  // pending kernel settings
    input logic [4:0] i_leak_shift,  // with i_valid
    input logic [err_symbols(LANES)-1:0][SOFT_W-1:0] i_e_i,  // cycle u + D - 4
    input logic [err_symbols(LANES)-1:0][SOFT_W-1:0] i_e_q,
    input logic [LMS_RECIP_W-1:0] i_recip,  // T_r, cycle u + D - 3
    input logic [5:0] i_lead,  // L, with T_r
    input logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kacc_i,
    input logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kacc_q,
    input logic i_upd_valid,  // linear update, cycle u + D
    output logic o_kupd_valid,
    output logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kupd_delta_i,
    output logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kupd_delta_q
);

  localparam int unsigned ERRORS = err_symbols(LANES);
  localparam int unsigned GRAD_W = GPRODUCT_W + $clog2(ERRORS);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned HIST_SAMPLES = V_CENTRE_TAP + V_HALF;  // 14 before the block
  localparam int unsigned SPAN = LANES + HIST_SAMPLES;
  localparam int unsigned PHASE_PAIR_W = THETA_W + FREQ_W;
  localparam int unsigned MEANS_W = (2 * V_LAGS - 1) * MEAN_W;
  localparam int unsigned OFFSET_STAGES = 3;  // offset in cycle u + D - 10 to the window select
  localparam logic [4:0] STEP_MIN = 5'(STEP_K_MIN);
  localparam logic [4:0] STEP_MAX = 5'(STEP_K_MAX);

  // The delay lines are read for the cycles below, counted back from the
  // errors in cycle u + D - 4: phase and word in u + D - 10, samples in
  // u + D - 7 and means in u + D - 6.
  localparam int unsigned PHASE_DELAY = LOOP_DELAY - 11;
  localparam int unsigned SAMPLE_DELAY = LOOP_DELAY - 8;
  localparam int unsigned MEAN_DELAY = LOOP_DELAY - 6 - MEAN_OUT_DELAY;

  // PHASE AND WORD LINE
  logic [THETA_W-1:0] theta_r;
  logic [ FREQ_W-1:0] freq_r;
  logic [THETA_W-1:0] theta_now;  // block u in cycle u + D - 10
  logic [ FREQ_W-1:0] freq_now;
  logic [THETA_W-1:0] theta_last_r;  // block u - 1 beside it
  logic [ FREQ_W-1:0] freq_last_r;

  always_ff @(posedge i_clk) begin
    theta_r      <= i_x_theta;
    freq_r       <= i_x_freq;
    theta_last_r <= theta_now;
    freq_last_r  <= freq_now;
  end

  bqk_lms_kernel_line #(
      .WIDTH(PHASE_PAIR_W),
      .DELAY(PHASE_DELAY)
  ) u_phase_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({freq_r, theta_r}),
      .o_data ({freq_now, theta_now})
  );

  // SAMPLE LINE
  // The linear gradient reads its own line two cycles later than the terms
  // need their samples, so the kernel keeps a copy of the samples.
  logic [       LANES-1:0][FIELD_W-1:0] read_i;
  logic [       LANES-1:0][FIELD_W-1:0] read_q;
  logic [        SPAN-1:0][FIELD_W-1:0] span_i;
  logic [        SPAN-1:0][FIELD_W-1:0] span_q;
  logic [HIST_SAMPLES-1:0][FIELD_W-1:0] hist_i_r;
  logic [HIST_SAMPLES-1:0][FIELD_W-1:0] hist_q_r;

  bqk_lms_kernel_line #(
      .WIDTH(2 * LANES * FIELD_W),
      .DELAY(SAMPLE_DELAY)
  ) u_sample_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({i_x_q, i_x_i}),
      .o_data ({read_q, read_i})
  );

  // Span index q holds sample q - 14 of the block read out
  assign span_i = {read_i, hist_i_r};
  assign span_q = {read_q, hist_q_r};

  always_ff @(posedge i_clk) begin
    hist_i_r <= span_i[LANES+:HIST_SAMPLES];
    hist_q_r <= span_q[LANES+:HIST_SAMPLES];
  end

  // MEAN LINE
  logic [V_LAGS-1:0][MEAN_W-1:0] mean_i;
  logic [V_LAGS-1:0][MEAN_W-1:0] mean_q;  // lag zero reads zero
  logic [V_LAGS-1:1][MEAN_W-1:0] mean_q_read;

  bqk_lms_kernel_line #(
      .WIDTH(MEANS_W),
      .DELAY(MEAN_DELAY)
  ) u_mean_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({i_x_mean_q[V_LAGS-1:1], i_x_mean_i}),
      .o_data ({mean_q_read, mean_i})
  );

  assign mean_q = {mean_q_read, MEAN_W'(0)};

  // CENTRE LANES
  // Error symbol i sits on c = 14i + off - 12. Only symbol 0 reaches back
  // into the previous slot, and then takes that slot's phase and word.
  logic [ERRORS-1:0][ LANE_W-1:0] lane_r;
  logic [ERRORS-1:0][THETA_W-1:0] centre_theta_r;
  logic [ERRORS-1:0][ FREQ_W-1:0] centre_freq_r;
  logic [ PSI_W-1:0]              psi_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      if (i == 0 && i_offset < 4'(V_CENTRE_TAP)) begin
        lane_r[i]         <= LANE_W'(LANES - V_CENTRE_TAP) + LANE_W'(i_offset);
        centre_theta_r[i] <= theta_last_r;
        centre_freq_r[i]  <= freq_last_r;
      end else begin
        lane_r[i]         <= LANE_W'(14 * i) + LANE_W'(i_offset) - LANE_W'(V_CENTRE_TAP);
        centre_theta_r[i] <= theta_now;
        centre_freq_r[i]  <= freq_now;
      end
    end
    psi_r <= i_psi;
  end

  // ROTATIONS
  logic [ERRORS-1:0][ROT_PHASE_W-1:0] table_phase;
  logic [ERRORS-1:0][      ROT_W-1:0] sine;
  logic [ERRORS-1:0][      ROT_W-1:0] cosine;

  for (genvar i = 0; i < ERRORS; i++) begin : g_phase
    bqk_lms_kernel_phase #(
        .INDEX_W(LANE_W)
    ) u_phase (
        .i_clk  (i_clk),
        .i_theta(centre_theta_r[i]),
        .i_freq (centre_freq_r[i]),
        .i_lane (lane_r[i]),
        .i_psi  (psi_r),
        .o_phase(table_phase[i])
    );
  end

  bqk_sincos #(
      .LANES  (ERRORS),
      .PHASE_W(ROT_PHASE_W),
      .OUT_W  (ROT_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_phase(table_phase),
      .o_sin  (sine),
      .o_cos  (cosine)
  );

  // WINDOW SELECT
  logic [OFFSET_STAGES-1:0][3:0] offset_r;
  logic [ERRORS-1:0][V_MEM-1:0][FIELD_W-1:0] win_i_r;  // x[c + k - 2]
  logic [ERRORS-1:0][V_MEM-1:0][FIELD_W-1:0] win_q_r;

  always_ff @(posedge i_clk) begin
    offset_r <= $bits(offset_r)'({offset_r, i_offset});
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      for (int k = 0; k < V_MEM; k++) begin
        for (int off = 0; off < 14; off++) begin
          if (offset_r[OFFSET_STAGES-1] == 4'(off)) begin
            win_i_r[i][k] <= span_i[14*i+off+k];
            win_q_r[i][k] <= span_q[14*i+off+k];
          end
        end
      end
    end
  end

  // CENTRED AND ROTATED TERMS
  logic [V_TERMS-1:0][ERRORS-1:0][TERM_W-1:0] term_i;
  logic [V_TERMS-1:0][ERRORS-1:0][TERM_W-1:0] term_q;
  logic [V_TERMS-1:0][ERRORS-1:0][GROT_W-1:0] rotated_i;
  logic [V_TERMS-1:0][ERRORS-1:0][GROT_W-1:0] rotated_q;

  for (genvar n = 0; n < V_TERMS; n++) begin : g_term
    localparam int unsigned EARLY = term_a(n) + V_HALF;
    localparam int unsigned LATE = term_b(n) + V_HALF;
    localparam int unsigned LAG = term_lag(n);

    for (genvar i = 0; i < ERRORS; i++) begin : g_symbol
      if (LAG == 0) begin : g_square
        bqk_lms_kernel_square u_square (
            .i_clk (i_clk),
            .i_x_i (win_i_r[i][EARLY]),
            .i_x_q (win_q_r[i][EARLY]),
            .i_mean(mean_i[0]),
            .o_w   (term_i[n][i])
        );

        assign term_q[n][i] = '0;
      end else begin : g_lag
        bqk_lms_kernel_lag u_lag (
            .i_clk    (i_clk),
            .i_early_i(win_i_r[i][EARLY]),
            .i_early_q(win_q_r[i][EARLY]),
            .i_late_i (win_i_r[i][LATE]),
            .i_late_q (win_q_r[i][LATE]),
            .i_mean_i (mean_i[LAG]),
            .i_mean_q (mean_q[LAG]),
            .o_w_i    (term_i[n][i]),
            .o_w_q    (term_q[n][i])
        );
      end

      bqk_lms_kernel_rotate u_rotate (
          .i_clk  (i_clk),
          .i_check(i_valid && i_rst_n),
          .i_w_i  (term_i[n][i]),
          .i_w_q  (term_q[n][i]),
          .i_cos  (cosine[i]),
          .i_sin  (sine[i]),
          .o_r_i  (rotated_i[n][i]),
          .o_r_q  (rotated_q[n][i])
      );
    end
  end

  // ERROR PRODUCTS AND SUMS
  logic [V_TERMS-1:0][GRAD_W-1:0] grad_i;
  logic [V_TERMS-1:0][GRAD_W-1:0] grad_q;

  for (genvar n = 0; n < V_TERMS; n++) begin : g_correlate
    bqk_lms_kernel_correlate #(
        .ERRORS(ERRORS),
        .GRAD_W(GRAD_W)
    ) u_correlate (
        .i_clk(i_clk),
        .i_e_i(i_e_i),
        .i_e_q(i_e_q),
        .i_r_i(rotated_i[n]),
        .i_r_q(rotated_q[n]),
        .o_g_i(grad_i[n]),
        .o_g_q(grad_q[n])
    );
  end

  // NORMALIZATION
  logic [V_TERMS-1:0][KNORM_W-1:0] factor;
  logic [        5:0]              lead_r;

  bqk_lms_kernel_norm #(
      .LANES (LANES),
      .COPIES(V_TERMS)
  ) u_norm (
      .i_clk   (i_clk),
      .i_recip (i_recip),
      .o_factor(factor)
  );

  always_ff @(posedge i_clk) begin
    lead_r <= i_lead;
  end

  // SETTINGS
  // Taken with the tag on i_zc like STEP_K, so the tagged block's update is
  // the first to use them
  volterra_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '{enable: KENABLE_RESET, freeze: KFREEZE_RESET, step: KSTEP_RESET};
    end else if (i_apply) begin
      cfg_r <= i_cfg;
    end
  end

  // BLOCK CONTROL
  // Stage s of the control line holds the block whose errors arrive in
  // cycle u + D - 4 + s, so the last stage goes with the update port.
  localparam int unsigned CONTROL_STAGES = 5;

  typedef struct packed {
    logic       keep;        // enabled, not frozen and decision-directed
    logic [4:0] step;
    logic [4:0] leak_shift;
  } control_t;

  control_t                      control_in;
  control_t [CONTROL_STAGES-1:0] control_r;
  logic     [CONTROL_STAGES-1:0] valid_r;
  logic     [               4:0] step_clamped;
  logic     [               5:0] shift_r;

  assign control_in = '{
          keep: cfg_r.enable && !cfg_r.freeze && i_dd_mode,
          step: cfg_r.step,
          leak_shift: i_leak_shift
      };

  always_ff @(posedge i_clk) begin
    control_r <= {control_r[CONTROL_STAGES-2:0], control_in};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      valid_r <= '0;
    end else begin
      valid_r <= CONTROL_STAGES'({valid_r, i_valid});
    end
  end

  // kv clamped to 6..16 and Rv = 2L + kv - 30, beside the normalization
  always_comb begin
    if (control_r[2].step < STEP_MIN) begin
      step_clamped = STEP_MIN;
    end else if (control_r[2].step > STEP_MAX) begin
      step_clamped = STEP_MAX;
    end else begin
      step_clamped = control_r[2].step;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_r <= {lead_r[4:0], 1'b0} + 6'(step_clamped) - 6'(KSTEP_OFFSET);
  end

  // INCREMENTS
  for (genvar n = 0; n < V_TERMS; n++) begin : g_update
    bqk_lms_kernel_update #(
        .GRAD_W(GRAD_W)
    ) u_update (
        .i_clk    (i_clk),
        .i_check  (valid_r[3] && i_rst_n),
        .i_g_i    (grad_i[n]),
        .i_g_q    (grad_q[n]),
        .i_factor (factor[n]),
        .i_shift  (shift_r),
        .i_leak   (control_r[3].leak_shift),
        .i_acc_i  (i_kacc_i[n]),
        .i_acc_q  (i_kacc_q[n]),
        .o_delta_i(o_kupd_delta_i[n]),
        .o_delta_q(o_kupd_delta_q[n])
    );
  end

  // The linear update is registered in the same cycle, so the kernel's
  // strobe is that register gated by the block's own conditions.
  assign o_kupd_valid = i_upd_valid && control_r[CONTROL_STAGES-1].keep;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0 && LANES >= 14)
    else $error("LANES must be a multiple of 14");
    assert (PHASE_DELAY >= 2 && MEAN_DELAY >= 2)
    else $error("loop delay too short for the kernel's delay lines");
  end

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $past(i_offset, 5) <= 4'd13);

  a_update_with_linear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kupd_valid |-> i_upd_valid);

  a_update_from_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kupd_valid |-> valid_r[CONTROL_STAGES-1]);

  a_lead_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> !lead_r[5]);

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_kupd_valid, valid_r}));
`endif

endmodule
