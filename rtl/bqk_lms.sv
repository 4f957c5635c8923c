// Delayed block LMS engine with RD/DD mode control and tap guard.
module bqk_lms
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES       = 140,
    parameter int unsigned FFE_LATENCY = 7,
    parameter int unsigned CPR_LATENCY = 4,
    parameter bit          VOLTERRA    = 1'b0
) (
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_soft_rst,
    input  logic                                                i_x_valid,
    input  logic          [         LANES-1:0][    FIELD_W-1:0] i_x_i,
    input  logic          [         LANES-1:0][    FIELD_W-1:0] i_x_q,
    input  logic          [       THETA_W-1:0]                  i_x_theta,
    input  logic          [        FREQ_W-1:0]                  i_x_freq,
    input  logic          [        V_LAGS-1:0][     MEAN_W-1:0] i_x_mean_i,
    input  logic          [        V_LAGS-1:0][     MEAN_W-1:0] i_x_mean_q,
    input  logic                                                i_z_valid,
    input  logic                                                i_z_p,
    input  logic          [symbols(LANES)-1:0][     SOFT_W-1:0] i_z_i,
    input  logic          [symbols(LANES)-1:0][     SOFT_W-1:0] i_z_q,
    input  logic                                                i_valid,
    input  logic                                                i_apply,
    input  logic          [symbols(LANES)-1:0][     SOFT_W-1:0] i_zc_i,
    input  logic          [symbols(LANES)-1:0][     SOFT_W-1:0] i_zc_q,
    input  logic          [       PHASE_W-1:0]                  i_theta,
    input  logic                                                i_qam64,
    input  logic          [         MSE_W-1:0]                  i_mse,
    input  lms_cfg_t                                            i_cfg,
    input  volterra_cfg_t                                       i_vol_cfg,
    input  logic                                                i_active_bank,
    input  logic          [      FFE_TAPS-1:0][  TAP_ACC_W-1:0] i_acc_i,
    input  logic          [      FFE_TAPS-1:0][  TAP_ACC_W-1:0] i_acc_q,
    input  logic          [      FFE_TAPS-1:0][      TAP_W-1:0] i_tap_i,
    input  logic          [      FFE_TAPS-1:0][      TAP_W-1:0] i_tap_q,
    input  logic                                                i_tap_p,
    input  logic          [       V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kacc_i,
    input  logic          [       V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kacc_q,
    input  logic          [         PSI_W-1:0]                  i_psi,
    output logic                                                o_upd_valid,
    output logic                                                o_upd_bank,
    output logic          [      FFE_TAPS-1:0][  TAP_ACC_W-1:0] o_upd_delta_i,
    output logic          [      FFE_TAPS-1:0][  TAP_ACC_W-1:0] o_upd_delta_q,
    output logic                                                o_kupd_valid,
    output logic          [       V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kupd_delta_i,
    output logic          [       V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kupd_delta_q,
    output logic                                                o_shift_valid,
    output logic                                                o_shift_dir,
    output logic                                                o_valid,
    output logic                                                o_apply,
    output logic                                                o_dd_mode,
    output logic                                                o_mode_change,
    output logic                                                o_mode_hold,
    output logic                                                o_cm_stage,
    output logic                                                o_slip,
    output logic          [      LMS_Z2_W-1:0]                  o_z2_mean,
    output logic          [      LMS_Z4_W-1:0]                  o_z4_mean
);

  localparam int unsigned ERRORS = err_symbols(LANES);
  localparam int unsigned LOOP_DELAY = d_lms(VOLTERRA);  // D_LMS of the build
  localparam int unsigned CORE_LATENCY = 6;
  localparam int PAD = int'(LOOP_DELAY) - int'(FFE_LATENCY + CPR_LATENCY + CORE_LATENCY);
  localparam int unsigned PAD_STAGES = (PAD > 0) ? PAD : 0;
  localparam int unsigned DEPTH = LOOP_DELAY - 6;
  localparam int unsigned HIST = (FFE_TAPS - 1 + LANES - 1) / LANES;
  localparam int unsigned Z_STAGES = (CPR_LATENCY > 1) ? CPR_LATENCY - 1 : 1;
  localparam int unsigned PHASES = 7;
  localparam int unsigned SUPPRESS_W = $clog2(LOOP_DELAY);
  localparam int unsigned RESET_HOLD = 512;  // valid blocks without tap changes after a soft reset
  localparam int unsigned HOLD_W = $clog2(RESET_HOLD + 1);
  localparam int unsigned HOLD_DELAY = PAD_STAGES + 5;  // i_zc to the update decision
  localparam int unsigned POWER_LATENCY = 4;  // i_z to the block power and the ring errors

  // SETTINGS RESET VALUES
  localparam logic [4:0] STEP_RESET = 5'd10;
  localparam logic [7:0] THRESH_RESET = 8'd64;
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_RESET = 8'd32;

  typedef struct packed {
    logic [4:0] step_k;
    logic       freeze;
    logic [4:0] leak_shift;
  } update_cfg_t;

  // LOOP DELAY BUDGET
  if (PAD < 0) begin : g_delay_over
    $error("FFE and phase tracker latencies exceed the LMS loop delay");
  end

  if (CPR_LATENCY != POWER_LATENCY) begin : g_cpr_latency
    $error("the block power and the ring residuals need a phase tracker latency of 4");
  end

  if (VOLTERRA && PAD != 0) begin : g_kernel_delay
    $error("the kernel gradient needs the FFE and phase tracker to fill the loop delay");
  end

  // SAMPLE SIDE
  logic [LANES-1:0][FIELD_W-1:0] x_i_r;
  logic [LANES-1:0][FIELD_W-1:0] x_q_r;
  logic x_valid_r;
  logic [$clog2(HIST+1)-1:0] run_r;
  logic window_ok;
  logic [DEPTH-1:0] side_ok_r;  // window valid per slot
  logic [DEPTH-1:0] side_bank_r;  // bank that equalized the slot

  always_ff @(posedge i_clk) begin
    x_i_r <= i_x_i;
    x_q_r <= i_x_q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      x_valid_r <= 1'b0;
      run_r     <= '0;
      side_ok_r <= '0;
    end else begin
      x_valid_r <= i_x_valid;
      if (!x_valid_r) begin
        run_r <= '0;
      end else if (run_r != $bits(run_r)'(HIST)) begin
        run_r <= run_r + 1'b1;
      end
      side_ok_r <= {side_ok_r[DEPTH-2:0], window_ok};
    end
  end

  assign window_ok = x_valid_r && (run_r == $bits(run_r)'(HIST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_bank_r <= '0;
    end else begin
      side_bank_r <= {side_bank_r[DEPTH-2:0], i_active_bank};
    end
  end

  // ERROR SYMBOL PHASE
  logic [2:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      phase_r <= '0;
    end else if (i_z_valid) begin
      phase_r <= (phase_r == 3'(PHASES - 1)) ? '0 : phase_r + 1'b1;
    end
  end

  // FFE OUTPUT SELECT AND DELAY
  logic [Z_STAGES-1:0][ERRORS-1:0][SOFT_W-1:0] zd_i_r;
  logic [Z_STAGES-1:0][ERRORS-1:0][SOFT_W-1:0] zd_q_r;
  logic [Z_STAGES-1:0] zd_valid_r;
  logic [Z_STAGES-1:0] zd_p_r;
  logic [Z_STAGES-1:0][2:0] zd_phase_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      for (int k = 0; k < PHASES; k++) begin
        if (phase_r == 3'(k)) begin
          zd_i_r[0][i] <= i_z_i[PHASES*i+k];
          zd_q_r[0][i] <= i_z_q[PHASES*i+k];
        end
      end
    end
    zd_p_r[0]     <= i_z_p;
    zd_phase_r[0] <= phase_r;
    for (int s = 1; s < Z_STAGES; s++) begin
      zd_i_r[s]     <= zd_i_r[s-1];
      zd_q_r[s]     <= zd_q_r[s-1];
      zd_p_r[s]     <= zd_p_r[s-1];
      zd_phase_r[s] <= zd_phase_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      zd_valid_r <= '0;
    end else begin
      zd_valid_r <= Z_STAGES'({zd_valid_r, i_z_valid});
    end
  end

  // BLOCK AT THE PHASE TRACKER OUTPUT
  logic                          at_valid_r;
  logic                          at_p_r;
  logic [       2:0]             at_phase_r;
  logic [ERRORS-1:0][SOFT_W-1:0] zc_sel_i;
  logic [ERRORS-1:0][SOFT_W-1:0] zc_sel_q;

  always_ff @(posedge i_clk) begin
    at_p_r     <= zd_p_r[Z_STAGES-1];
    at_phase_r <= zd_phase_r[Z_STAGES-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      at_valid_r <= 1'b0;
    end else begin
      at_valid_r <= zd_valid_r[Z_STAGES-1];
    end
  end

  always_comb begin
    for (int i = 0; i < ERRORS; i++) begin
      zc_sel_i[i] = i_zc_i[PHASES*i];
      zc_sel_q[i] = i_zc_q[PHASES*i];
      for (int k = 1; k < PHASES; k++) begin
        if (at_phase_r == 3'(k)) begin
          zc_sel_i[i] = i_zc_i[PHASES*i+k];
          zc_sel_q[i] = i_zc_q[PHASES*i+k];
        end
      end
    end
  end

  // SETTINGS
  update_cfg_t update_cfg_r;
  logic guard_en_r;
  logic [7:0] thresh_r;
  logic [HOLDOFF_W-1:0] holdoff_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_cfg_r  <= '{step_k: STEP_RESET, freeze: 1'b0, leak_shift: 5'd0};
      guard_en_r    <= 1'b0;
      thresh_r      <= THRESH_RESET;
      holdoff_set_r <= HOLDOFF_RESET;
    end else if (i_apply) begin
      update_cfg_r <= '{
          step_k: i_cfg.step_k,
          freeze: i_cfg.freeze,
          leak_shift: i_cfg.leak_shift
      };
      guard_en_r <= i_cfg.guard_en;
      thresh_r <= i_cfg.guard_thresh;
      holdoff_set_r <= (i_cfg.guard_holdoff < HOLDOFF_W'(LOOP_DELAY)) ? HOLDOFF_W'(LOOP_DELAY)
          : i_cfg.guard_holdoff;
    end
  end

  // MODE SWITCH
  logic block_qam64;
  logic block_cm;
  logic [BLOCK_POWER_W-1:0] power_early;
  logic k_bin;
  logic dd_r;

  bqk_lms_mode #(
      .LANES(LANES)
  ) u_mode (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_z_i        (i_z_i),
      .i_z_q        (i_z_q),
      .i_early_valid(zd_valid_r[1] && !i_soft_rst),
      .i_valid      (i_valid),
      .i_apply      (i_apply),
      .i_qam64      (i_qam64),
      .i_mse        (i_mse),
      .i_cfg        (i_cfg),
      .o_qam64      (block_qam64),
      .o_power_early(power_early),
      .o_k_bin      (k_bin),
      .o_dd_mode    (dd_r),
      .o_mode_change(o_mode_change),
      .o_mode_hold  (o_mode_hold),
      .o_cm_stage   (o_cm_stage),
      .o_block_cm   (block_cm),
      .o_z2_mean    (o_z2_mean),
      .o_z4_mean    (o_z4_mean)
  );

  assign o_dd_mode = dd_r;

  // RING ERRORS
  logic [ERRORS-1:0][LMS_RADIUS_W-1:0] radius;

  bqk_lms_rings #(
      .ERRORS(ERRORS)
  ) u_rings (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_z_i     (zd_i_r[0]),
      .i_z_q     (zd_q_r[0]),
      .i_power   (power_early),
      .i_valid   (i_valid),
      .i_qam64   (block_qam64),
      .i_cm      (block_cm),
      .o_radius  (radius)
  );

  // ERRORS
  logic [ERRORS-1:0][SOFT_W-1:0] err_i;
  logic [ERRORS-1:0][SOFT_W-1:0] err_q;

  bqk_lms_error #(
      .ERRORS(ERRORS)
  ) u_error (
      .i_clk    (i_clk),
      .i_z_i    (zd_i_r[Z_STAGES-1]),
      .i_z_q    (zd_q_r[Z_STAGES-1]),
      .i_zc_i   (zc_sel_i),
      .i_zc_q   (zc_sel_q),
      .i_theta  (i_theta),
      .i_qam64  (block_qam64),
      .i_cm     (block_cm),
      .i_radius (radius),
      .i_dd_mode(dd_r),
      .o_e_i    (err_i),
      .o_e_q    (err_q)
  );

  // BLOCK CONTROL AFTER THE ERROR INPUT
  localparam int unsigned INFO_W = 8;  // CM stage, dd, qam64, K bin, offset

  logic blk_valid_r;
  logic blk_apply_r;
  logic [INFO_W-1:0] blk_info_r;

  always_ff @(posedge i_clk) begin
    blk_info_r <= {block_cm, dd_r, block_qam64, k_bin, {at_phase_r, 1'b0} + {3'd0, at_p_r}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      blk_valid_r <= 1'b0;
    end else begin
      blk_valid_r <= i_valid && at_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blk_apply_r <= 1'b0;
    end else begin
      blk_apply_r <= i_apply;
    end
  end

  // PAD TO THE LOOP DELAY
  logic pad_valid;
  logic pad_apply;
  logic [INFO_W-1:0] pad_info;
  logic [ERRORS-1:0][SOFT_W-1:0] err_pad_i;
  logic [ERRORS-1:0][SOFT_W-1:0] err_pad_q;

  if (PAD_STAGES == 0) begin : g_no_pad
    assign pad_valid = blk_valid_r;
    assign pad_apply = blk_apply_r;
    assign pad_info  = blk_info_r;
    assign err_pad_i = err_i;
    assign err_pad_q = err_q;
  end else begin : g_pad
    logic [PAD_STAGES-1:0] valid_r;
    logic [PAD_STAGES-1:0] apply_r;
    logic [PAD_STAGES-1:0][INFO_W-1:0] info_r;
    logic [PAD_STAGES-1:0][ERRORS-1:0][SOFT_W-1:0] err_i_r;
    logic [PAD_STAGES-1:0][ERRORS-1:0][SOFT_W-1:0] err_q_r;

    always_ff @(posedge i_clk) begin
      info_r  <= $bits(info_r)'({info_r, blk_info_r});
      err_i_r <= $bits(err_i_r)'({err_i_r, err_i});
      err_q_r <= $bits(err_q_r)'({err_q_r, err_q});
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        valid_r <= '0;
      end else begin
        valid_r <= PAD_STAGES'({valid_r, blk_valid_r});
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        apply_r <= '0;
      end else begin
        apply_r <= PAD_STAGES'({apply_r, blk_apply_r});
      end
    end

    assign pad_valid = valid_r[PAD_STAGES-1];
    assign pad_apply = apply_r[PAD_STAGES-1];
    assign pad_info  = info_r[PAD_STAGES-1];
    assign err_pad_i = err_i_r[PAD_STAGES-1];
    assign err_pad_q = err_q_r[PAD_STAGES-1];
  end

  // GRADIENT AND UPDATE
  logic [LMS_FACTOR_W-1:0] gain_dd;
  logic [1:0][1:0][LMS_FACTOR_W-1:0] gain_rd;
  logic [1:0][LMS_FACTOR_W-1:0] gain_cm;
  logic [5:0] lead;
  logic suppress;

  bqk_lms_power #(
      .LANES(LANES)
  ) u_power (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_valid   (x_valid_r),
      .i_x_i     (x_i_r),
      .i_x_q     (x_q_r),
      .o_gain_dd (gain_dd),
      .o_gain_rd (gain_rd),
      .o_gain_cm (gain_cm),
      .o_lead    (lead)
  );

  bqk_lms_gradient #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_gradient (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (i_soft_rst),
      .i_x_i       (x_i_r),
      .i_x_q       (x_q_r),
      .i_valid     (pad_valid && side_ok_r[DEPTH-1]),
      .i_apply     (pad_apply),
      .i_dd_mode   (pad_info[6]),
      .i_qam64     (pad_info[5]),
      .i_k_bin     (pad_info[4]),
      .i_cm        (pad_info[7]),
      .i_bank      (side_bank_r[DEPTH-1]),
      .i_offset    (pad_info[3:0]),
      .i_e_i       (err_pad_i),
      .i_e_q       (err_pad_q),
      .i_gain_dd   (gain_dd),
      .i_gain_rd   (gain_rd),
      .i_gain_cm   (gain_cm),
      .i_lead      (lead),
      .i_step_k    (update_cfg_r.step_k),
      .i_freeze    (update_cfg_r.freeze),
      .i_leak_shift(update_cfg_r.leak_shift),
      .i_acc_i     (i_acc_i),
      .i_acc_q     (i_acc_q),
      .i_suppress  (suppress),
      .o_upd_valid (o_upd_valid),
      .o_upd_bank  (o_upd_bank),
      .o_delta_i   (o_upd_delta_i),
      .o_delta_q   (o_upd_delta_q),
      .o_valid     (o_valid),
      .o_apply     (o_apply)
  );

  // KERNEL GRADIENT
  if (VOLTERRA) begin : g_volterra
    // The DD factor is 2 T_r exactly, because its mode constant is 2048
    bqk_lms_kernel #(
        .LANES     (LANES),
        .LOOP_DELAY(LOOP_DELAY)
    ) u_kernel (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_soft_rst    (i_soft_rst),
        .i_x_i         (x_i_r),
        .i_x_q         (x_q_r),
        .i_x_theta     (i_x_theta),
        .i_x_freq      (i_x_freq),
        .i_x_mean_i    (i_x_mean_i),
        .i_x_mean_q    (i_x_mean_q),
        .i_offset      ({phase_r, 1'b0} + {3'd0, i_z_p}),
        .i_psi         (i_psi),
        .i_valid       (pad_valid && side_ok_r[DEPTH-1]),
        .i_dd_mode     (pad_info[6]),
        .i_apply       (i_apply),
        .i_cfg         (i_vol_cfg),
        .i_leak_shift  (update_cfg_r.leak_shift),
        .i_e_i         (err_pad_i),
        .i_e_q         (err_pad_q),
        .i_recip       (LMS_RECIP_W'(gain_dd >> 1)),
        .i_lead        (lead),
        .i_kacc_i      (i_kacc_i),
        .i_kacc_q      (i_kacc_q),
        .i_upd_valid   (o_upd_valid),
        .o_kupd_valid  (o_kupd_valid),
        .o_kupd_delta_i(o_kupd_delta_i),
        .o_kupd_delta_q(o_kupd_delta_q)
    );
  end else begin : g_no_volterra
    // verilator lint_off UNUSEDSIGNAL
    // Nothing takes the kernel's inputs in a build without the kernel
    logic unused_kernel;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_kernel = ^{i_x_theta, i_x_freq, i_x_mean_i, i_x_mean_q, i_vol_cfg, i_kacc_i,
                             i_kacc_q, i_psi};

    assign o_kupd_valid = 1'b0;
    assign o_kupd_delta_i = '0;
    assign o_kupd_delta_q = '0;
  end

  // HOLD AFTER A SOFT RESET
  // Hold tap changes for RESET_HOLD valid blocks after a soft reset, because
  // the carrier and phase trackers restart from zero while the banks keep
  // their trained taps.
  logic [    HOLD_W-1:0] hold_r;
  logic                  held;
  logic [HOLD_DELAY-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else if (i_soft_rst) begin
      hold_r <= HOLD_W'(RESET_HOLD);
    end else if (i_valid && held) begin
      hold_r <= hold_r - 1'b1;
    end
  end

  assign held = hold_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= HOLD_DELAY'({held_r, held});
    end
  end

  // TAP GUARD
  logic guard_ready;
  logic guard_late;
  logic guard_early;
  logic bank_seen_r;
  logic swap_seen;
  logic [HOLDOFF_W-1:0] holdoff_r;
  logic decide;
  logic shift_r;
  logic shift_dir_r;
  logic shown_r;
  logic shown_dir_r;
  logic slip_r;
  logic [SUPPRESS_W-1:0] suppress_r;

  bqk_lms_guard u_guard (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_tap_i   (i_tap_i),
      .i_tap_q   (i_tap_q),
      .i_thresh  (thresh_r),
      .o_ready   (guard_ready),
      .o_late    (guard_late),
      .o_early   (guard_early)
  );

  assign swap_seen = i_active_bank != bank_seen_r;
  assign decide = guard_ready && (guard_late || guard_early) && guard_en_r
      && (holdoff_r == '0) && !held && !swap_seen && !i_soft_rst;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_seen_r <= 1'b0;
    end else begin
      bank_seen_r <= i_active_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      holdoff_r <= '0;
    end else if (decide || swap_seen) begin
      holdoff_r <= holdoff_set_r;
    end else if (holdoff_r != '0) begin
      holdoff_r <= holdoff_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r     <= 1'b0;
      shift_dir_r <= 1'b0;
      shown_r     <= 1'b0;
      shown_dir_r <= 1'b0;
      slip_r      <= 1'b0;
    end else begin
      shift_r     <= decide;
      shift_dir_r <= !guard_late;
      shown_r     <= o_shift_valid;
      shown_dir_r <= shift_dir_r;
      slip_r      <= shown_r && !swap_seen && (shown_dir_r == i_tap_p);
    end
  end

  // Drop a shift that leaves in the cycle after a swap. It was computed from
  // the old bank, and the bank shows the swap only one cycle late.
  assign o_shift_valid = shift_r && !swap_seen && !i_soft_rst;
  assign o_shift_dir   = shift_dir_r;
  assign o_slip        = slip_r;

  // UPDATES IN FLIGHT AT A SHIFT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      suppress_r <= '0;
    end else if (o_shift_valid) begin
      suppress_r <= SUPPRESS_W'(LOOP_DELAY - 2);
    end else if (suppress_r != '0) begin
      suppress_r <= suppress_r - 1'b1;
    end
  end

  assign suppress = decide || o_shift_valid || (suppress_r != '0) || held_r[HOLD_DELAY-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_upd_valid, o_shift_valid, o_dd_mode, o_mode_change, o_mode_hold, o_slip, o_valid, o_apply}
  ));

  a_ffe_before_cpr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) i_valid |-> at_valid_r);

  a_no_update_with_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shift_valid |-> !o_upd_valid);

  a_shift_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      o_shift_valid |=> !o_shift_valid [* LOOP_DELAY]);

  a_no_shift_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> !decide);

  a_no_shift_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |-> !o_shift_valid);

  a_slip_after_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip |-> $past(o_shift_valid, 2));

`endif

endmodule
