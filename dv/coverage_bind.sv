// ASSERTION START
// The model checks the clock edge at time 0 against its random initial
// state, before a test has driven i_rst_n low. Assertions are therefore
// switched off until the design has taken one clock edge in reset.
module bqk_assert_start (
    input logic i_clk,
    input logic i_rst_n
);

  logic reset_seen = 1'b0;
  logic enabled = 1'b0;

  initial $assertoff;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always @(negedge i_clk) begin
    if (reset_seen && !enabled) begin
      $asserton;
      enabled <= 1'b1;
    end
  end

  final begin
    if (!enabled) begin
      $error("coverage: i_rst_n was never low, so no assertion was checked");
    end
  end

endmodule

// REGISTER UNIT COVER POINTS
// The register unit sees every APB request and every event source, so the
// request collisions of the interface specification are covered here.
module bqk_regs_cover
  import bqk_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [APB_DATA_W-1:0] o_prdata,
    input logic                  o_pready,
    input logic                  o_pslverr,
    input logic                  o_soft_rst,
    input logic                  o_apply,
    input logic                  i_apply_done,
    input logic                  i_active_bank,
    input logic                  i_snap_done,
    input logic                  i_count_event,
    input logic [           6:0] i_irq_source,
    input logic                  i_dd_mode
);

  // ADDRESSES
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_FIRST = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_LAST = 12'h148;
  localparam logic [APB_ADDR_W-1:0] ADDR_AGC_CTRL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_FLOOR = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARRIER_CTRL = 12'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_LMS_CTRL = 12'h130;
  localparam logic [APB_ADDR_W-1:0] ADDR_GUARD_CTRL = 12'h13C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CPR_CTRL = 12'h140;
  localparam logic [APB_ADDR_W-1:0] ADDR_TAP_INDEX = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_TAP_WDATA = 12'h204;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_FIRST = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT_LAST = 12'h314;
  localparam int unsigned LAST_TAP_INDEX = 25;

  // DECODE
  logic                  access;
  logic                  write;
  logic [APB_ADDR_W-1:0] word;
  logic                  cmd_write;
  logic                  apply_request;
  logic                  snap_request;
  logic                  clear_request;
  logic                  shadow_write;
  logic                  tap_write;

  assign access = i_rst_n && i_psel && i_penable && o_pready;
  assign write = access && i_pwrite;
  assign word = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign cmd_write = write && word == ADDR_CMD && i_pstrb[0];
  assign apply_request = cmd_write && i_pwdata[0];
  assign snap_request = cmd_write && i_pwdata[1];
  assign clear_request = cmd_write && i_pwdata[2];
  assign shadow_write = write && word >= ADDR_SHADOW_FIRST && word <= ADDR_SHADOW_LAST;
  assign tap_write = write && word == ADDR_TAP_WDATA;

  // Smallest KI_SHIFT for the KP_SHIFT of the same write
  logic [5:0] ki_minimum;

  assign ki_minimum = (i_pwdata[3:0] + 6'd4 > 6'd8) ? i_pwdata[3:0] + 6'd4 : 6'd8;

  // BUSY AND TAP INDEX MODELS
  logic       apply_busy;
  logic       apply_busy_r;
  logic       snap_busy_r;
  logic [4:0] tap_index_r;
  logic       tap_bank_r;

  assign apply_busy = apply_busy_r || o_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_busy_r <= 1'b0;
      snap_busy_r  <= 1'b0;
      tap_index_r  <= '0;
      tap_bank_r   <= 1'b0;
    end else begin
      apply_busy_r <= apply_busy && !i_apply_done;
      if (i_snap_done) begin
        snap_busy_r <= 1'b0;
      end else if (snap_request) begin
        snap_busy_r <= 1'b1;
      end
      if (write && word == ADDR_TAP_INDEX && i_pstrb[0]) begin
        tap_index_r <= i_pwdata[4:0];
      end
      if (write && word == ADDR_TAP_INDEX && i_pstrb[1]) begin
        tap_bank_r <= i_pwdata[8];
      end
    end
  end

  // COLLISIONS
  cover_apply_while_busy :
  cover property (@(posedge i_clk) apply_request && apply_busy);

  cover_shadow_write_while_busy :
  cover property (@(posedge i_clk) shadow_write && apply_busy_r && !o_apply);

  cover_shadow_write_with_tag :
  cover property (@(posedge i_clk) shadow_write && o_apply);

  cover_apply_in_soft_reset :
  cover property (@(posedge i_clk) apply_request && !apply_busy && o_soft_rst);

  cover_reset_during_apply :
  cover property (@(posedge i_clk) !i_rst_n && apply_busy_r);

  cover_clear_on_increment :
  cover property (@(posedge i_clk) clear_request && i_count_event);

  cover_counter_at_maximum :
  cover property (@(posedge i_clk) access && !i_pwrite && word >= ADDR_COUNT_FIRST
                  && word <= ADDR_COUNT_LAST && o_prdata == '1);

  cover_w1c_on_set :
  cover property (@(posedge i_clk) write && word == ADDR_IRQ_STATUS && i_pstrb[0]
                  && (i_pwdata[6:0] & i_irq_source) != '0);

  cover_snapshot_while_busy :
  cover property (@(posedge i_clk) snap_request && snap_busy_r && !i_snap_done);

  cover_tap_write_active_bank :
  cover property (@(posedge i_clk) tap_write && !apply_busy && tap_bank_r == i_active_bank);

  cover_tap_write_while_busy :
  cover property (@(posedge i_clk) tap_write && apply_busy);

  cover_tap_write_past_index :
  cover property (@(posedge i_clk) tap_write && tap_index_r > 5'(LAST_TAP_INDEX));

  // WRITE CLAMPS
  cover_thresh_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_GUARD_CTRL && i_pstrb[0] && i_pwdata[7:0] < 8'd48);

  cover_holdoff_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_GUARD_CTRL && i_pstrb[2]
                  && i_pwdata[23:16] < 8'(D_LMS));

  cover_step_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_LMS_CTRL && i_pstrb[0] && i_pwdata[4:0] < 5'd6);

  cover_step_above_maximum :
  cover property (@(posedge i_clk) write && word == ADDR_LMS_CTRL && i_pstrb[0] && i_pwdata[4:0] > 5'd16);

  cover_agc_shift_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_AGC_CTRL && i_pstrb[0] && i_pwdata[7:4] < 4'd3);

  cover_carrier_shift_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_CARRIER_CTRL && i_pstrb[0] && i_pwdata[7:4] < 4'd2);

  cover_kp_shift_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_CPR_CTRL && i_pstrb[0] && i_pwdata[3:0] < 4'd3);

  cover_ki_shift_below_minimum :
  cover property (@(posedge i_clk) write && word == ADDR_CPR_CTRL && i_pstrb[1:0] == 2'b11
                  && i_pwdata[3:0] >= 4'd3 && {1'b0, i_pwdata[12:8]} < ki_minimum);

  cover_floor_zero :
  cover property (@(posedge i_clk) write && word == ADDR_LOG_FLOOR && i_pstrb[1:0] == 2'b11
                  && i_pwdata[11:0] == '0);

  cover_floor_above_maximum :
  cover property (@(posedge i_clk) write && word == ADDR_LOG_FLOOR && i_pstrb[1:0] == 2'b11
                  && i_pwdata[11:0] > 12'd2047);

  // MODE SWITCHES
  cover_mode_to_decision_directed :
  cover property (@(posedge i_clk) i_rst_n && $rose(i_dd_mode));

  cover_mode_to_radius_directed :
  cover property (@(posedge i_clk) i_rst_n && !o_soft_rst && $fell(i_dd_mode));

endmodule

// LMS MODE COVER POINTS
// A change by the K thresholds is one that the power window did not make,
// and an exit by K is one that the MSE alone would not have made. A forced
// mode against the automatic rule is seen as the mode unit's own enter or
// leave test passing while the mode is forced.
module bqk_lms_mode_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    input logic i_valid,
    input logic i_dd_mode,
    input logic i_forced,
    input logic i_hold,         // the hold counter is not zero
    input logic i_held,
    input logic i_by_power,
    input logic i_by_mse_k,
    input logic i_enter_test,
    input logic i_leave_test,
    input logic i_k_exit_test,
    input logic i_mse_exit_test,
    input logic i_cm_stage,     // 64-QAM stage flag S as held
    input logic i_stage_change  // change of S by K
);

  logic block;

  assign block = i_rst_n && !i_soft_rst && i_valid;

  // CHANGES BY K
  cover_k_enter :
  cover property (@(posedge i_clk) block && i_by_mse_k && !i_dd_mode);

  cover_k_exit :
  cover property (@(posedge i_clk) block && i_by_mse_k && i_dd_mode && i_k_exit_test && !i_mse_exit_test);

  // MODE HOLD
  cover_hold_power_exit :
  cover property (@(posedge i_clk) block && i_by_power && i_held);

  cover_hold_forced :
  cover property (@(posedge i_clk) block && i_forced && i_hold);

  // FORCED AGAINST THE RULE
  cover_forced_radius_against_k_enter :
  cover property (@(posedge i_clk) block && i_forced && !i_dd_mode && i_enter_test);

  cover_forced_decision_against_k_exit :
  cover property (@(posedge i_clk) block && i_forced && i_dd_mode && i_leave_test);

  // 64-QAM STAGES
  cover_stage_to_ring :
  cover property (@(posedge i_clk) block && i_stage_change && i_cm_stage);

  cover_stage_to_constant_modulus :
  cover property (@(posedge i_clk) block && i_stage_change && !i_cm_stage);

  cover_stage_change_forced :
  cover property (@(posedge i_clk) block && i_stage_change && i_forced);

endmodule

// TAP BANK COVER POINTS
module bqk_tap_bank_cover
  import bqk_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input logic     i_apply,
    input ffe_cfg_t i_cfg,
    input logic     i_shift_valid,
    input logic     i_shift_dir,
    input logic     i_snap_req,
    input logic     o_active_bank,
    input logic     o_tap_p
);

  logic shift;

  assign shift = i_rst_n && i_shift_valid;

  // GUARD SHIFTS
  cover_guard_late_phase_0 :
  cover property (@(posedge i_clk) shift && !i_shift_dir && !o_tap_p);
  cover_guard_late_phase_1 :
  cover property (@(posedge i_clk) shift && !i_shift_dir && o_tap_p);
  cover_guard_early_phase_0 :
  cover property (@(posedge i_clk) shift && i_shift_dir && !o_tap_p);
  cover_guard_early_phase_1 :
  cover property (@(posedge i_clk) shift && i_shift_dir && o_tap_p);

  // SNAPSHOT AT A BOUNDARY
  // The snapshot copies the taps of the first cycle of the request level.
  cover_snapshot_at_shift :
  cover property (@(posedge i_clk) $rose(i_snap_req) && shift);

  cover_snapshot_at_swap :
  cover property (@(posedge i_clk) i_rst_n && $rose(
      i_snap_req
  ) && i_apply && i_cfg.bank_sel != o_active_bank);

endmodule

// OUTPUT BUFFER COVER POINTS
module bqk_out_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    input logic i_valid,
    input logic i_slip,
    input logic o_drop
);

  logic arrive_r;
  logic arrive_slip_r;
  logic dropped_slip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r <= 1'b0;
      arrive_slip_r <= 1'b0;
      dropped_slip_r <= 1'b0;
    end else begin
      arrive_r <= i_valid && !i_soft_rst;
      arrive_slip_r <= i_valid && !i_soft_rst && i_slip;
      if (i_soft_rst || (arrive_r && !o_drop)) begin
        dropped_slip_r <= 1'b0;
      end else if (o_drop && arrive_slip_r) begin
        dropped_slip_r <= 1'b1;
      end
    end
  end

  cover_drop_with_slip :
  cover property (@(posedge i_clk) i_rst_n && o_drop && arrive_slip_r);

  cover_drop_with_pending_slip :
  cover property (@(posedge i_clk) i_rst_n && o_drop && dropped_slip_r);

endmodule

// VOLTERRA KERNEL COVER POINTS
// The kernel is on for a block when the enable in use at the FFE input is
// set and the active kernel is not zero. The enable in use is modelled from
// the pending settings and the FFE's tag, as the kernel takes it.
module bqk_kernel_cover #(
    parameter bit          VOLTERRA     = 1'b0,
    parameter bit          ENABLE_RESET = 1'b1,
    parameter int unsigned FREQ_BITS    = 32,
    parameter int unsigned COEF_BITS    = 1,
    parameter int unsigned PSI_BITS     = 32
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_soft_rst,
    input logic                   i_valid,          // block at the FFE input
    input logic                   i_apply,
    input logic                   i_bank_sel,
    input logic                   i_active_bank,
    input logic                   i_pending_enable,
    input logic [  FREQ_BITS-1:0] i_freq,
    input logic                   i_shift_valid,
    input logic                   i_shift_dir,
    input logic                   i_kernel_sat,
    input logic [  COEF_BITS-1:0] i_coef,           // active kernel
    input logic [   PSI_BITS-1:0] i_psi
);

  if (VOLTERRA) begin : g_kernel
    logic                   enable_r;
    logic                   enable;
    logic                   swap;
    logic                   swap_r;
    logic                   on;
    logic [  FREQ_BITS-1:0] freq_r;
    logic [  COEF_BITS-1:0] coef_r;
    logic [   PSI_BITS-1:0] psi_r;

    assign enable = i_apply ? i_pending_enable : enable_r;
    assign swap = i_apply && (i_bank_sel != i_active_bank);
    assign on = enable && (i_coef != '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        enable_r <= ENABLE_RESET;
        swap_r   <= 1'b0;
      end else begin
        enable_r <= enable;
        swap_r   <= swap;
      end
      freq_r   <= i_freq;
      coef_r   <= i_coef;
      psi_r    <= i_psi;
    end

    // GUARD SHIFTS
    cover_kernel_shift_late :
    cover property (@(posedge i_clk) i_rst_n && !i_soft_rst && i_shift_valid && !swap
                    && !i_shift_dir && on);

    cover_kernel_shift_early :
    cover property (@(posedge i_clk) i_rst_n && !i_soft_rst && i_shift_valid && !swap
                    && i_shift_dir && on);

    // SATURATION
    cover_kernel_saturation :
    cover property (@(posedge i_clk) i_rst_n && i_kernel_sat);

    // The first block of a new NCO word, whose early symbols take the old one
    cover_kernel_word_change :
    cover property (@(posedge i_clk) i_rst_n && !i_soft_rst && i_valid && on && i_freq != freq_r);

    // A swap that brings in another nonzero kernel for an enabled block
    cover_kernel_swap :
    cover property (@(posedge i_clk) i_rst_n && swap_r && enable_r && i_coef != '0
                    && {i_coef, i_psi} != {coef_r, psi_r});
  end

endmodule

// BINDINGS
bind bqk_top bqk_assert_start u_assert_start (.*);
bind bqk_hilbert bqk_assert_start u_assert_start (.*);
bind bqk_out bqk_assert_start u_assert_start (.*);

bind bqk_regs bqk_regs_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .o_prdata(o_prdata),
    .o_pready(o_pready),
    .o_pslverr(o_pslverr),
    .o_soft_rst(o_soft_rst),
    .o_apply(o_apply),
    .i_apply_done(i_apply_done),
    .i_active_bank(i_active_bank),
    .i_snap_done(i_snap_done),
    .i_count_event(|i_clip_count || |i_floor_count || i_lost_valid || i_drop || i_slip || i_mode_change),
    .i_irq_source({1'b0, i_mode_change, i_tap_sat, i_snap_done, i_slip, i_drop, i_lost_valid}),
    .i_dd_mode(i_dd_mode)
);

bind bqk_lms_mode bqk_lms_mode_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_soft_rst(i_soft_rst),
    .i_valid(i_valid),
    .i_dd_mode(o_dd_mode),
    .i_forced(!automatic_mode),
    .i_hold(hold_r != '0),
    .i_held(held),
    .i_by_power(change_by_power),
    .i_by_mse_k(change_by_mse_k),
    .i_enter_test(enter_by_mse_k),
    .i_leave_test(leave_by_mse_k),
    .i_k_exit_test(k_above && k_short_above),
    .i_mse_exit_test(i_mse > cfg.mse_exit),
    .i_cm_stage(cm_r),
    .i_stage_change(stage_change)
);

bind bqk_tap_bank bqk_tap_bank_cover u_cover (.*);
bind bqk_out bqk_out_cover u_cover (.*);

bind bqk_top bqk_kernel_cover #(
    .VOLTERRA    (VOLTERRA),
    .ENABLE_RESET(KENABLE_RESET),
    .FREQ_BITS   (FREQ_W),
    .COEF_BITS   (2 * V_TERMS * KCOEF_ACC_W),
    .PSI_BITS    (PSI_W)
) u_kernel_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_soft_rst      (soft_rst),
    .i_valid         (ffe_in_valid),
    .i_apply         (ffe_in_apply),
    .i_bank_sel      (cfg.ffe.bank_sel),
    .i_active_bank   (active_bank),
    .i_pending_enable(vol_cfg.enable),
    .i_freq          (ffe_in_freq),
    .i_shift_valid   (shift_valid),
    .i_shift_dir     (shift_dir),
    .i_kernel_sat    (kernel_sat),
    .i_coef          ({kacc_i, kacc_q}),
    .i_psi           (psi_acc)
);
