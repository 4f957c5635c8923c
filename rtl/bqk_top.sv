// Kramers-Kronig receiver top: ADC blocks in, LLR blocks out.
module bqk_top
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          LOW_CSPR = 1'b0,
    parameter bit          CDC      = 1'b0,
    parameter bit          VOLTERRA = 1'b0,

    localparam int unsigned RLANES  = rlanes(LANES, LOW_CSPR),
    localparam int unsigned TDATA_W = tdata_w(LANES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC
    input logic                   i_adc_valid,
    input logic [LANES*ADC_W-1:0] i_adc_data,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // PPROT is part of the APB4 port but no register is protected
    input  logic [           2:0] i_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4-STREAM LLR OUTPUT
    output logic                 o_tvalid,
    input  logic                 i_tready,
    output logic [  TDATA_W-1:0] o_tdata,
    output logic [TDATA_W/8-1:0] o_tkeep,
    output logic                 o_tlast,
    output logic [  TUSER_W-1:0] o_tuser,

    output logic o_irq
);

  localparam int unsigned CLIP_INC_W = $clog2(LANES + 1);
  localparam int unsigned FLOOR_INC_W = $clog2(RLANES + 1);
  localparam int unsigned CDC_INDEX_W = $clog2(cdc_n(LANES, CDC_OVERLAP));

  // Behind the compensator the beat terms spread over the whole 80 km
  // response, which a five-sample kernel cannot model.
  if (CDC && VOLTERRA) begin : g_option_check
    $error(
        "bqk_top: VOLTERRA = 1 needs CDC = 0, the kernel cannot model the beat behind the compensator"
    );
  end

  // REGISTERS
  logic                               soft_rst;
  logic                               apply_tag;
  cfg_t                               cfg;
  logic                               apply_done;
  logic                               tap_wr;
  logic                               tap_bank;
  logic          [   TAP_INDEX_W-1:0] tap_index;
  logic          [    APB_DATA_W-1:0] tap_wdata;
  logic                               active_bank;
  logic                               snap_req;
  logic                               snap_done;
  logic          [   TAP_INDEX_W-1:0] snap_index;
  logic          [    APB_DATA_W-1:0] snap_data;
  logic          [    CLIP_INC_W-1:0] clip_count;
  logic          [   FLOOR_INC_W-1:0] floor_count;
  logic                               lost_valid;
  logic                               drop;
  logic                               slip_event;
  logic                               mode_change;
  logic                               tap_sat;
  logic          [        GAIN_W-1:0] agc_gain;
  logic          [       FIELD_W-1:0] carrier_level;
  logic          [         MSE_W-1:0] mse;
  logic          [              15:0] snr_db;
  logic          [       PHASE_W-1:0] cpr_phase;
  logic                               dd_mode;
  logic                               mode_hold;
  logic                               cm_stage;
  logic          [      LMS_Z2_W-1:0] lms_z2;
  logic          [      LMS_Z4_W-1:0] lms_z4;
  logic                               cdc_coef_wr;
  logic                               cdc_coef_bank;
  logic          [   CDC_INDEX_W-1:0] cdc_coef_index;
  logic          [    CDC_COEF_W-1:0] cdc_coef_wdata_i;
  logic          [    CDC_COEF_W-1:0] cdc_coef_wdata_q;
  logic                               cdc_coef_rd_bank;
  logic          [   CDC_INDEX_W-1:0] cdc_coef_rd_index;
  logic          [    CDC_COEF_W-1:0] cdc_coef_rdata_i;
  logic          [    CDC_COEF_W-1:0] cdc_coef_rdata_q;
  logic                               cdc_active_bank;
  logic                               cdc_sat;
  volterra_cfg_t                      vol_cfg;
  logic                               kernel_wr;
  logic                               kernel_bank;
  logic          [KERNEL_INDEX_W-1:0] kernel_index;
  logic          [    APB_DATA_W-1:0] kernel_wdata;
  logic                               kernel_rd_bank;
  logic          [KERNEL_INDEX_W-1:0] kernel_rd_index;
  logic          [    APB_DATA_W-1:0] kernel_rdata;
  logic          [KERNEL_INDEX_W-1:0] ksnap_index;
  logic          [    APB_DATA_W-1:0] ksnap_data;
  logic                               kernel_sat;

  bqk_regs #(
      .LANES   (LANES),
      .LOW_CSPR(LOW_CSPR),
      .CDC     (CDC),
      .VOLTERRA(VOLTERRA)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_soft_rst         (soft_rst),
      .o_apply            (apply_tag),
      .o_cfg              (cfg),
      .i_apply_done       (apply_done),
      .o_tap_wr           (tap_wr),
      .o_tap_bank         (tap_bank),
      .o_tap_index        (tap_index),
      .o_tap_wdata        (tap_wdata),
      .i_active_bank      (active_bank),
      .o_snap_req         (snap_req),
      .i_snap_done        (snap_done),
      .o_snap_index       (snap_index),
      .i_snap_data        (snap_data),
      .i_clip_count       (clip_count),
      .i_floor_count      (floor_count),
      .i_lost_valid       (lost_valid),
      .i_drop             (drop),
      .i_slip             (slip_event),
      .i_mode_change      (mode_change),
      .i_tap_sat          (tap_sat),
      .i_agc_gain         (agc_gain),
      .i_carrier_level    (carrier_level),
      .i_mse              (mse),
      .i_snr_db           (snr_db),
      .i_cpr_phase        (cpr_phase),
      .i_dd_mode          (dd_mode),
      .i_mode_hold        (mode_hold),
      .i_cm_stage         (cm_stage),
      .i_lms_z2           (lms_z2),
      .i_lms_z4           (lms_z4),
      .o_cdc_coef_wr      (cdc_coef_wr),
      .o_cdc_coef_bank    (cdc_coef_bank),
      .o_cdc_coef_index   (cdc_coef_index),
      .o_cdc_coef_wdata_i (cdc_coef_wdata_i),
      .o_cdc_coef_wdata_q (cdc_coef_wdata_q),
      .o_cdc_coef_rd_bank (cdc_coef_rd_bank),
      .o_cdc_coef_rd_index(cdc_coef_rd_index),
      .i_cdc_coef_rdata_i (cdc_coef_rdata_i),
      .i_cdc_coef_rdata_q (cdc_coef_rdata_q),
      .i_cdc_active_bank  (cdc_active_bank),
      .i_cdc_sat          (cdc_sat),
      .o_vol_cfg          (vol_cfg),
      .o_kernel_wr        (kernel_wr),
      .o_kernel_bank      (kernel_bank),
      .o_kernel_index     (kernel_index),
      .o_kernel_wdata     (kernel_wdata),
      .o_kernel_rd_bank   (kernel_rd_bank),
      .o_kernel_rd_index  (kernel_rd_index),
      .i_kernel_rdata     (kernel_rdata),
      .o_ksnap_index      (ksnap_index),
      .i_ksnap_data       (ksnap_data),
      .i_kernel_sat       (kernel_sat),
      .o_irq              (o_irq)
  );

  // INGRESS AND AGC
  logic                        ingress_valid;
  logic                        ingress_apply;
  logic [LANES-1:0][INT_W-1:0] ingress_int;

  bqk_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (soft_rst),
      .i_adc_valid (i_adc_valid),
      .i_adc_data  (i_adc_data),
      .i_apply     (apply_tag),
      .i_cfg       (cfg.agc),
      .o_valid     (ingress_valid),
      .o_apply     (ingress_apply),
      .o_int       (ingress_int),
      .o_clip_count(clip_count),
      .o_lost_valid(lost_valid),
      .o_gain      (agc_gain)
  );

  // INTERPOLATOR
  logic                         recon_valid;
  logic                         recon_apply;
  logic [RLANES-1:0][INT_W-1:0] recon_int;

  if (LOW_CSPR) begin : gen_interp
    bqk_interp #(
        .LANES(LANES)
    ) u_interp (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_soft_rst(soft_rst),
        .i_valid   (ingress_valid),
        .i_apply   (ingress_apply),
        .i_int     (ingress_int),
        .o_valid   (recon_valid),
        .o_apply   (recon_apply),
        .o_int     (recon_int)
    );
  end else begin : gen_no_interp
    assign recon_valid = ingress_valid;
    assign recon_apply = ingress_apply;
    assign recon_int   = ingress_int;
  end

  // LOG
  logic                         log_valid;
  logic                         log_apply;
  logic [RLANES-1:0][LOG_W-1:0] log_amp;

  bqk_log #(
      .LANES(RLANES)
  ) u_log (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (soft_rst),
      .i_valid      (recon_valid),
      .i_apply      (recon_apply),
      .i_int        (recon_int),
      .i_cfg        (cfg.log),
      .o_valid      (log_valid),
      .o_apply      (log_apply),
      .o_log        (log_amp),
      .o_floor_count(floor_count)
  );

  // HILBERT FIR
  logic                           hilbert_valid;
  logic                           hilbert_apply;
  logic [RLANES-1:0][PHASE_W-1:0] hilbert_phase;

  bqk_hilbert #(
      .LANES(RLANES)
  ) u_hilbert (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (log_valid),
      .i_apply   (log_apply),
      .i_log     (log_amp),
      .o_valid   (hilbert_valid),
      .o_apply   (hilbert_apply),
      .o_phase   (hilbert_phase)
  );

  // FIELD SYNTHESIS
  logic                           field_valid;
  logic                           field_apply;
  logic [RLANES-1:0][FIELD_W-1:0] field_i;
  logic [RLANES-1:0][FIELD_W-1:0] field_q;

  bqk_field #(
      .LANES(RLANES)
  ) u_field (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (hilbert_valid),
      .i_apply   (hilbert_apply),
      .i_log     (log_amp),
      .i_phase   (hilbert_phase),
      .o_valid   (field_valid),
      .o_apply   (field_apply),
      .o_i       (field_i),
      .o_q       (field_q)
  );

  // CARRIER REMOVAL
  logic                           carrier_valid;
  logic                           carrier_apply;
  logic [RLANES-1:0][FIELD_W-1:0] carrier_i;
  logic [RLANES-1:0][FIELD_W-1:0] carrier_q;

  bqk_carrier #(
      .LANES(RLANES)
  ) u_carrier (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (field_valid),
      .i_apply   (field_apply),
      .i_i       (field_i),
      .i_q       (field_q),
      .i_cfg     (cfg.carrier),
      .o_valid   (carrier_valid),
      .o_apply   (carrier_apply),
      .o_i       (carrier_i),
      .o_q       (carrier_q),
      .o_level   (carrier_level)
  );

  // FREQUENCY SHIFT
  logic                            nco_valid;
  logic                            nco_apply;
  logic [ RLANES-1:0][FIELD_W-1:0] nco_i;
  logic [ RLANES-1:0][FIELD_W-1:0] nco_q;
  logic [THETA_W-1:0]              nco_theta;
  logic [ FREQ_W-1:0]              nco_freq;

  bqk_nco #(
      .LANES   (RLANES),
      .LOW_CSPR(LOW_CSPR),
      .VOLTERRA(VOLTERRA)
  ) u_nco (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (carrier_valid),
      .i_apply   (carrier_apply),
      .i_i       (carrier_i),
      .i_q       (carrier_q),
      .i_cfg     (cfg.nco),
      .o_valid   (nco_valid),
      .o_apply   (nco_apply),
      .o_i       (nco_i),
      .o_q       (nco_q),
      .o_theta   (nco_theta),
      .o_freq    (nco_freq)
  );

  // DECIMATOR
  logic                            eq_valid;
  logic                            eq_apply;
  logic [  LANES-1:0][FIELD_W-1:0] eq_i;
  logic [  LANES-1:0][FIELD_W-1:0] eq_q;
  logic [THETA_W-1:0]              eq_theta;
  logic [ FREQ_W-1:0]              eq_freq;

  if (LOW_CSPR) begin : gen_decim
    bqk_decim #(
        .LANES   (LANES),
        .VOLTERRA(VOLTERRA)
    ) u_decim (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_soft_rst(soft_rst),
        .i_valid   (nco_valid),
        .i_apply   (nco_apply),
        .i_i       (nco_i),
        .i_q       (nco_q),
        .i_theta   (nco_theta),
        .i_freq    (nco_freq),
        .o_valid   (eq_valid),
        .o_apply   (eq_apply),
        .o_i       (eq_i),
        .o_q       (eq_q),
        .o_theta   (eq_theta),
        .o_freq    (eq_freq)
    );
  end else begin : gen_no_decim
    assign eq_valid = nco_valid;
    assign eq_apply = nco_apply;
    assign eq_i     = nco_i;
    assign eq_q     = nco_q;
    assign eq_theta = nco_theta;
    assign eq_freq  = nco_freq;
  end

  // DISPERSION COMPENSATOR
  logic                            ffe_in_valid;
  logic                            ffe_in_apply;
  logic [  LANES-1:0][FIELD_W-1:0] ffe_in_i;
  logic [  LANES-1:0][FIELD_W-1:0] ffe_in_q;
  logic [THETA_W-1:0]              ffe_in_theta;
  logic [ FREQ_W-1:0]              ffe_in_freq;

  if (CDC) begin : gen_cdc
    bqk_cdc #(
        .LANES(LANES)
    ) u_cdc (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_soft_rst     (soft_rst),
        .i_valid        (eq_valid),
        .i_apply        (eq_apply),
        .i_i            (eq_i),
        .i_q            (eq_q),
        .i_bank_sel     (cfg.cdc.bank_sel),
        .i_coef_wr      (cdc_coef_wr),
        .i_coef_bank    (cdc_coef_bank),
        .i_coef_index   (cdc_coef_index),
        .i_coef_wdata_i (cdc_coef_wdata_i),
        .i_coef_wdata_q (cdc_coef_wdata_q),
        .i_coef_rd_bank (cdc_coef_rd_bank),
        .i_coef_rd_index(cdc_coef_rd_index),
        .o_coef_rdata_i (cdc_coef_rdata_i),
        .o_coef_rdata_q (cdc_coef_rdata_q),
        .o_active_bank  (cdc_active_bank),
        .o_valid        (ffe_in_valid),
        .o_apply        (ffe_in_apply),
        .o_i            (ffe_in_i),
        .o_q            (ffe_in_q),
        .o_sat          (cdc_sat)
    );

    // verilator lint_off UNUSEDSIGNAL
    // A CDC build has no kernel, so the NCO phase goes no further
    logic unused_phase;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_phase = ^{eq_theta, eq_freq};
    assign ffe_in_theta = '0;
    assign ffe_in_freq  = '0;
  end else begin : gen_no_cdc
    // verilator lint_off UNUSEDSIGNAL
    // Nothing takes the coefficient port or the bank select in this build
    logic unused_cdc;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_cdc = ^{cfg.cdc.bank_sel, cdc_coef_wr, cdc_coef_bank, cdc_coef_index,
                          cdc_coef_wdata_i, cdc_coef_wdata_q, cdc_coef_rd_bank, cdc_coef_rd_index};

    assign ffe_in_valid = eq_valid;
    assign ffe_in_apply = eq_apply;
    assign ffe_in_i = eq_i;
    assign ffe_in_q = eq_q;
    assign ffe_in_theta = eq_theta;
    assign ffe_in_freq = eq_freq;
    assign cdc_coef_rdata_i = '0;
    assign cdc_coef_rdata_q = '0;
    assign cdc_active_bank = 1'b0;
    assign cdc_sat = 1'b0;
  end

  // TAP BANK
  localparam int unsigned SYMBOLS = symbols(LANES);

  logic                                 upd_valid;
  logic                                 upd_bank;
  logic [FFE_TAPS-1:0][  TAP_ACC_W-1:0] upd_delta_i;
  logic [FFE_TAPS-1:0][  TAP_ACC_W-1:0] upd_delta_q;
  logic                                 shift_valid;
  logic                                 shift_dir;
  logic [FFE_TAPS-1:0][  TAP_ACC_W-1:0] acc_i;
  logic [FFE_TAPS-1:0][  TAP_ACC_W-1:0] acc_q;
  logic [FFE_TAPS-1:0][      TAP_W-1:0] tap_i;
  logic [FFE_TAPS-1:0][      TAP_W-1:0] tap_q;
  logic [FFE_TAPS-1:0][        TAP_W:0] tap_sum;
  logic [FFE_TAPS-1:0][        TAP_W:0] tap_diff;
  logic                                 tap_p;
  logic                                 tap_swap;
  logic                                 tap_slip;
  logic                                 kupd_valid;
  logic [ V_TERMS-1:0][KCOEF_ACC_W-1:0] kupd_delta_i;
  logic [ V_TERMS-1:0][KCOEF_ACC_W-1:0] kupd_delta_q;
  logic [ V_TERMS-1:0][KCOEF_ACC_W-1:0] kacc_i;
  logic [ V_TERMS-1:0][KCOEF_ACC_W-1:0] kacc_q;
  logic [   PSI_W-1:0]                  psi_acc;
  logic [ V_TERMS-1:0][    KCOEF_W-1:0] kcoef_i;
  logic [ V_TERMS-1:0][    KCOEF_W-1:0] kcoef_q;
  logic [ V_TERMS-1:0][      KCOEF_W:0] kcoef_sum;
  logic [ V_TERMS-1:0][      KCOEF_W:0] kcoef_diff;
  logic [   PSI_W-1:0]                  kpsi;

  bqk_tap_bank #(
      .VOLTERRA(VOLTERRA)
  ) u_tap_bank (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_soft_rst       (soft_rst),
      .i_apply          (ffe_in_apply),
      .i_cfg            (cfg.ffe),
      .i_tap_wr         (tap_wr),
      .i_tap_bank       (tap_bank),
      .i_tap_index      (tap_index),
      .i_tap_wdata      (tap_wdata),
      .i_upd_valid      (upd_valid),
      .i_upd_bank       (upd_bank),
      .i_upd_delta_i    (upd_delta_i),
      .i_upd_delta_q    (upd_delta_q),
      .i_shift_valid    (shift_valid),
      .i_shift_dir      (shift_dir),
      .i_snap_req       (snap_req),
      .i_snap_index     (snap_index),
      .o_snap_data      (snap_data),
      .o_snap_done      (snap_done),
      .o_active_bank    (active_bank),
      .o_tap_sat        (tap_sat),
      .o_acc_i          (acc_i),
      .o_acc_q          (acc_q),
      .o_tap_i          (tap_i),
      .o_tap_q          (tap_q),
      .o_tap_sum        (tap_sum),
      .o_tap_diff       (tap_diff),
      .o_tap_p          (tap_p),
      .o_tap_swap       (tap_swap),
      .o_tap_slip       (tap_slip),
      .i_shift_freq     (ffe_in_freq),
      .i_kupd_valid     (kupd_valid),
      .i_kupd_delta_i   (kupd_delta_i),
      .i_kupd_delta_q   (kupd_delta_q),
      .i_kernel_wr      (kernel_wr),
      .i_kernel_bank    (kernel_bank),
      .i_kernel_index   (kernel_index),
      .i_kernel_wdata   (kernel_wdata),
      .i_kernel_rd_bank (kernel_rd_bank),
      .i_kernel_rd_index(kernel_rd_index),
      .o_kernel_rdata   (kernel_rdata),
      .i_ksnap_index    (ksnap_index),
      .o_ksnap_data     (ksnap_data),
      .o_kernel_sat     (kernel_sat),
      .o_kacc_i         (kacc_i),
      .o_kacc_q         (kacc_q),
      .o_psi_acc        (psi_acc),
      .o_kcoef_i        (kcoef_i),
      .o_kcoef_q        (kcoef_q),
      .o_kcoef_sum      (kcoef_sum),
      .o_kcoef_diff     (kcoef_diff),
      .o_psi            (kpsi)
  );

  // FFE
  logic [ V_LAGS-1:0][MEAN_W-1:0] ffe_mean_i;
  logic [ V_LAGS-1:0][MEAN_W-1:0] ffe_mean_q;
  logic                           ffe_valid;
  logic                           ffe_apply;
  logic [SYMBOLS-1:0][SOFT_W-1:0] ffe_y_i;
  logic [SYMBOLS-1:0][SOFT_W-1:0] ffe_y_q;
  logic                           ffe_swap;
  logic                           ffe_slip;
  logic                           ffe_p;

  bqk_ffe #(
      .LANES   (LANES),
      .VOLTERRA(VOLTERRA)
  ) u_ffe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_rst  (soft_rst),
      .i_valid     (ffe_in_valid),
      .i_apply     (ffe_in_apply),
      .i_x_i       (ffe_in_i),
      .i_x_q       (ffe_in_q),
      .i_tap_i     (tap_i),
      .i_tap_sum   (tap_sum),
      .i_tap_diff  (tap_diff),
      .i_tap_p     (tap_p),
      .i_tap_swap  (tap_swap),
      .i_tap_slip  (tap_slip),
      .i_theta     (ffe_in_theta),
      .i_freq      (ffe_in_freq),
      .i_vol_cfg   (vol_cfg),
      .i_kcoef_i   (kcoef_i),
      .i_kcoef_q   (kcoef_q),
      .i_kcoef_sum (kcoef_sum),
      .i_kcoef_diff(kcoef_diff),
      .i_psi       (kpsi),
      .o_valid     (ffe_valid),
      .o_apply     (ffe_apply),
      .o_y_i       (ffe_y_i),
      .o_y_q       (ffe_y_q),
      .o_swap      (ffe_swap),
      .o_slip      (ffe_slip),
      .o_p         (ffe_p),
      .o_mean_i    (ffe_mean_i),
      .o_mean_q    (ffe_mean_q)
  );

  // PHASE TRACKER
  logic                           cpr_valid;
  logic                           cpr_apply;
  logic [SYMBOLS-1:0][SOFT_W-1:0] cpr_z_i;
  logic [SYMBOLS-1:0][SOFT_W-1:0] cpr_z_q;
  // verilator lint_off UNUSEDSIGNAL
  // The LMS engine takes the FFE output directly, so the aligned copy is spare
  logic [SYMBOLS-1:0][SOFT_W-1:0] cpr_y_i;
  logic [SYMBOLS-1:0][SOFT_W-1:0] cpr_y_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                           cpr_slip;
  logic                           cpr_swap;

  bqk_cpr #(
      .LANES(LANES)
  ) u_cpr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (ffe_valid),
      .i_apply   (ffe_apply),
      .i_y_i     (ffe_y_i),
      .i_y_q     (ffe_y_q),
      .i_slip    (ffe_slip),
      .i_swap    (ffe_swap),
      .i_dd_mode (dd_mode),
      .i_cfg     (cfg.cpr),
      .i_qam64   (cfg.demap.qam64),
      .o_z_i     (cpr_z_i),
      .o_z_q     (cpr_z_q),
      .o_theta   (cpr_phase),
      .o_y_i     (cpr_y_i),
      .o_y_q     (cpr_y_q),
      .o_valid   (cpr_valid),
      .o_apply   (cpr_apply),
      .o_slip    (cpr_slip),
      .o_swap    (cpr_swap)
  );

  // LMS ENGINE
  // verilator lint_off UNUSEDSIGNAL
  // Tag outputs beside the pipeline are probed by tests only
  logic lms_valid;
  logic lms_apply;
  logic mse_valid;
  logic mse_apply;
  // verilator lint_on UNUSEDSIGNAL

  bqk_lms #(
      .LANES      (LANES),
      .FFE_LATENCY(ffe_latency(VOLTERRA)),
      .VOLTERRA   (VOLTERRA)
  ) u_lms (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_soft_rst    (soft_rst),
      .i_x_valid     (ffe_in_valid),
      .i_x_i         (ffe_in_i),
      .i_x_q         (ffe_in_q),
      .i_x_theta     (ffe_in_theta),
      .i_x_freq      (ffe_in_freq),
      .i_x_mean_i    (ffe_mean_i),
      .i_x_mean_q    (ffe_mean_q),
      .i_z_valid     (ffe_valid),
      .i_z_p         (ffe_p),
      .i_z_i         (ffe_y_i),
      .i_z_q         (ffe_y_q),
      .i_valid       (cpr_valid),
      .i_apply       (cpr_apply),
      .i_zc_i        (cpr_z_i),
      .i_zc_q        (cpr_z_q),
      .i_theta       (cpr_phase),
      .i_qam64       (cfg.demap.qam64),
      .i_mse         (mse),
      .i_cfg         (cfg.lms),
      .i_vol_cfg     (vol_cfg),
      .i_active_bank (active_bank),
      .i_acc_i       (acc_i),
      .i_acc_q       (acc_q),
      .i_tap_i       (tap_i),
      .i_tap_q       (tap_q),
      .i_tap_p       (tap_p),
      .i_kacc_i      (kacc_i),
      .i_kacc_q      (kacc_q),
      .i_psi         (psi_acc),
      .o_upd_valid   (upd_valid),
      .o_upd_bank    (upd_bank),
      .o_upd_delta_i (upd_delta_i),
      .o_upd_delta_q (upd_delta_q),
      .o_kupd_valid  (kupd_valid),
      .o_kupd_delta_i(kupd_delta_i),
      .o_kupd_delta_q(kupd_delta_q),
      .o_shift_valid (shift_valid),
      .o_shift_dir   (shift_dir),
      .o_valid       (lms_valid),
      .o_apply       (lms_apply),
      .o_dd_mode     (dd_mode),
      .o_mode_change (mode_change),
      .o_mode_hold   (mode_hold),
      .o_cm_stage    (cm_stage),
      .o_slip        (slip_event),
      .o_z2_mean     (lms_z2),
      .o_z4_mean     (lms_z4)
  );

  // MSE AND SNR
  logic [NOISE_SCALE_W-1:0] noise_scale;

  bqk_mse #(
      .LANES(LANES)
  ) u_mse (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (soft_rst),
      .i_valid      (cpr_valid),
      .i_apply      (cpr_apply),
      .i_z_i        (cpr_z_i),
      .i_z_q        (cpr_z_q),
      .i_qam64      (cfg.demap.qam64),
      .i_cfg        (cfg.mse),
      .o_mse        (mse),
      .o_snr_db     (snr_db),
      .o_noise_scale(noise_scale),
      .o_valid      (mse_valid),
      .o_apply      (mse_apply)
  );

  // DEMAPPER
  logic                           demap_valid;
  logic                           demap_apply;
  logic [SYMBOLS*SYMBOL_BITS-1:0] demap_llr;
  logic                           demap_qam64;
  logic                           demap_slip;
  logic                           demap_swap;

  bqk_demap #(
      .LANES(LANES)
  ) u_demap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (soft_rst),
      .i_valid      (cpr_valid),
      .i_apply      (cpr_apply),
      .i_z_i        (cpr_z_i),
      .i_z_q        (cpr_z_q),
      .i_slip       (cpr_slip),
      .i_swap       (cpr_swap),
      .i_cfg        (cfg.demap),
      .i_noise_scale(noise_scale),
      .o_llr        (demap_llr),
      .o_qam64      (demap_qam64),
      .o_valid      (demap_valid),
      .o_apply      (demap_apply),
      .o_slip       (demap_slip),
      .o_swap       (demap_swap)
  );

  // The demapper is the last unit that takes settings
  assign apply_done = demap_apply;

  // OUTPUT BUFFER
  bqk_out #(
      .LANES(LANES)
  ) u_out (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(soft_rst),
      .i_valid   (demap_valid),
      .i_llr     (demap_llr),
      .i_qam64   (demap_qam64),
      .i_disc    (demap_swap),
      .i_slip    (demap_slip),
      .o_tvalid  (o_tvalid),
      .i_tready  (i_tready),
      .o_tdata   (o_tdata),
      .o_tkeep   (o_tkeep),
      .o_tlast   (o_tlast),
      .o_tuser   (o_tuser),
      .o_drop    (drop)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  // Nothing is offered or accepted at the ports during reset
  assert property (!i_rst_n |-> !o_tvalid && !o_pready)
  else $error("bqk_top: port active during reset");

  // Control outputs known out of reset
  assert property (disable iff (!i_rst_n) !$isunknown({o_tvalid, o_tlast, o_pready, o_irq}))
  else $error("bqk_top: control output unknown");

  assert property (disable iff (!i_rst_n) o_pready |-> !$isunknown(o_pslverr))
  else $error("bqk_top: PSLVERR unknown");

  // Every beat is a whole block
  assert property (disable iff (!i_rst_n) o_tvalid |-> o_tlast && o_tkeep[0])
  else $error("bqk_top: partial beat");

  if (CDC) begin : gen_cdc_checks
    localparam int unsigned CDC_LATENCY = cdc_latency(LANES, CDC_OVERLAP);

    // Tag through the compensator at its fixed latency
    logic [CDC_LATENCY-1:0] tag_line_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_line_r <= '0;
      end else begin
        tag_line_r <= {tag_line_r[CDC_LATENCY-2:0], eq_apply};
      end
    end

    assert property (disable iff (!i_rst_n) ffe_in_apply == tag_line_r[CDC_LATENCY-1])
    else $error("bqk_top: apply tag not at the compensator latency");

    // The bank in use changes only in the cycle after a tag enters. The
    // first cycle after i_rst_n is skipped, where the last cycle's values
    // still come from before the reset. The condition sits in the property,
    // because disable iff sees the values after the edge.
    logic settled_r;
    logic bank_r;
    logic tag_r;

    always_ff @(posedge i_clk) begin
      settled_r <= i_rst_n;
      bank_r <= cdc_active_bank;
      tag_r <= eq_apply;
    end

    assert property (disable iff (!i_rst_n) settled_r && (cdc_active_bank != bank_r) |-> tag_r)
    else $error("bqk_top: compensator bank changed without an apply tag");
  end

  if (VOLTERRA) begin : gen_volterra_checks
    localparam int unsigned FFE_LATENCY = ffe_latency(VOLTERRA);

    // Tag through the FFE at the kernel build's latency
    logic [FFE_LATENCY-1:0] ffe_tag_line_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ffe_tag_line_r <= '0;
      end else begin
        ffe_tag_line_r <= {ffe_tag_line_r[FFE_LATENCY-2:0], ffe_in_apply};
      end
    end

    assert property (disable iff (!i_rst_n) ffe_apply == ffe_tag_line_r[FFE_LATENCY-1])
    else $error("bqk_top: apply tag not at the FFE latency of the kernel build");

    // The kernel is written only together with the taps
    assert property (disable iff (!i_rst_n) kupd_valid |-> upd_valid)
    else $error("bqk_top: kernel update without a tap update");
  end else begin : gen_no_volterra_checks
    assert property (disable iff (!i_rst_n) !kupd_valid && !kernel_sat)
    else $error("bqk_top: kernel active in a build without the kernel");
  end
`endif

endmodule
