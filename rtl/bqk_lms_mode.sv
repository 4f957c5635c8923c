// RD/DD mode switch and 64-QAM RD stage of the LMS engine with its settings and statistics.
module bqk_lms_mode
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_soft_rst,
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,          // FFE output, 4 cycles ahead
    input  logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input  logic                                      i_early_valid,  // two cycles ahead of i_zc
    input  logic                                      i_valid,        // block on i_zc
    input  logic                                      i_apply,
    input  logic                                      i_qam64,
    input  logic     [         MSE_W-1:0]             i_mse,
    // verilator lint_off UNUSEDSIGNAL
    // The step, freeze, leakage and guard fields are taken by the engine
    input  lms_cfg_t                                  i_cfg,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      o_qam64,        // order of the block on i_zc
    output logic     [ BLOCK_POWER_W-1:0]             o_power_early,  // Pr, a cycle ahead of i_zc
    output logic                                      o_k_bin,        // K bin of the block on i_zc
    output logic                                      o_dd_mode,
    output logic                                      o_mode_change,
    output logic                                      o_mode_hold,
    output logic                                      o_cm_stage,
    output logic                                      o_block_cm,     // 64-QAM block with S = 1
    output logic     [      LMS_Z2_W-1:0]             o_z2_mean,
    output logic     [      LMS_Z4_W-1:0]             o_z4_mean
);

  // SETTINGS RESET VALUES
  localparam logic [MSE_W-1:0] ENTER_RESET = 16'h1456;
  localparam logic [MSE_W-1:0] EXIT_RESET = 16'h2000;
  localparam logic [WINDOW_W-1:0] LOW_RESET = 8'h28;
  localparam logic [WINDOW_W-1:0] HIGH_RESET = 8'h80;
  localparam logic [K_THRESH_W-1:0] K16_ENTER_RESET = 10'h188;
  localparam logic [K_THRESH_W-1:0] K16_EXIT_RESET = 10'h192;
  localparam logic [K_THRESH_W-1:0] K64_ENTER_RESET = 10'h16b;
  localparam logic [K_THRESH_W-1:0] K64_EXIT_RESET = 10'h17a;
  localparam logic [K_THRESH_W-1:0] CM64_STAGE_RESET = 10'h16c;
  localparam logic [MSE_W-1:0] ENTER64_RESET = 16'h1456;
  localparam logic [MSE_W-1:0] EXIT64_RESET = 16'h2000;

  // MODE HOLD LENGTHS
  // One short span of the block's order
  localparam int unsigned HOLD_SHIFT_16 = mean_shift(LMS_SHORT_SPAN, symbols(LANES), 1'b0);
  localparam int unsigned HOLD_SHIFT_64 = mean_shift(LMS_SHORT_SPAN, symbols(LANES), 1'b1);
  localparam int unsigned HOLD_W = HOLD_SHIFT_64 + 1;
  localparam logic [HOLD_W-1:0] HOLD_16 = HOLD_W'(2 ** HOLD_SHIFT_16);
  localparam logic [HOLD_W-1:0] HOLD_64 = HOLD_W'(2 ** HOLD_SHIFT_64);

  typedef struct packed {
    logic [1:0]            force_mode;
    logic [MSE_W-1:0]      mse_enter;
    logic [MSE_W-1:0]      mse_exit;
    logic [WINDOW_W-1:0]   power_low;
    logic [WINDOW_W-1:0]   power_high;
    logic [K_THRESH_W-1:0] k16_enter;
    logic [K_THRESH_W-1:0] k16_exit;
    logic [K_THRESH_W-1:0] k64_enter;
    logic [K_THRESH_W-1:0] k64_exit;
    logic [K_THRESH_W-1:0] cm64_stage;
    logic [MSE_W-1:0]      mse64_enter;
    logic [MSE_W-1:0]      mse64_exit;
    logic                  qam64;
  } mode_cfg_t;

  localparam mode_cfg_t MODE_CFG_RESET = '{
      force_mode: FORCE_AUTO,
      mse_enter: ENTER_RESET,
      mse_exit: EXIT_RESET,
      power_low: LOW_RESET,
      power_high: HIGH_RESET,
      k16_enter: K16_ENTER_RESET,
      k16_exit: K16_EXIT_RESET,
      k64_enter: K64_ENTER_RESET,
      k64_exit: K64_EXIT_RESET,
      cm64_stage: CM64_STAGE_RESET,
      mse64_enter: ENTER64_RESET,
      mse64_exit: EXIT64_RESET,
      qam64: 1'b0
  };

  // SETTINGS
  // The tagged block already uses the pending set, so the set in effect
  // bypasses the register in the cycle of the tag.
  mode_cfg_t pending;
  mode_cfg_t cfg_r;
  mode_cfg_t cfg;

  assign pending = '{
          force_mode: i_cfg.force_mode,
          mse_enter: i_cfg.mse_enter,
          mse_exit: i_cfg.mse_exit,
          power_low: i_cfg.power_low,
          power_high: i_cfg.power_high,
          k16_enter: i_cfg.k16_enter,
          k16_exit: i_cfg.k16_exit,
          k64_enter: i_cfg.k64_enter,
          k64_exit: i_cfg.k64_exit,
          cm64_stage: i_cfg.cm64_stage,
          mse64_enter: i_cfg.mse64_enter,
          mse64_exit: i_cfg.mse64_exit,
          qam64: i_qam64
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= MODE_CFG_RESET;
    end else if (i_apply) begin
      cfg_r <= pending;
    end
  end

  assign cfg = i_apply ? pending : cfg_r;
  assign o_qam64 = cfg.qam64;

  // BLOCK POWER
  logic [BLOCK_POWER_W-1:0] power;
  logic [ LMS_FOURTH_W-1:0] fourth;
  logic                     power_below;
  logic                     power_at_entry;

  bqk_lms_block_power #(
      .LANES(LANES)
  ) u_block_power (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_z_i        (i_z_i),
      .i_z_q        (i_z_q),
      .i_early_valid(i_early_valid),
      .i_valid      (i_valid),
      .i_qam64      (cfg.qam64),
      .i_low        (cfg.power_low),
      .i_high       (cfg.power_high),
      .o_power_early(o_power_early),
      .o_power      (power),
      .o_fourth     (fourth),
      .o_below      (power_below),
      .o_at_entry   (power_at_entry)
  );

  // RUNNING MOMENTS
  logic restart;
  logic k_below;
  logic k_short_above;
  logic k_above;
  logic stage_below;
  logic stage_above;
  logic means_qam64;

  assign restart = i_apply && (pending.qam64 != cfg_r.qam64);

  bqk_lms_moments #(
      .LANES(LANES)
  ) u_moments (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_rst     (i_soft_rst),
      .i_valid        (i_valid),
      .i_restart      (restart),
      .i_power        (power),
      .i_fourth       (fourth),
      .i_qam64        (cfg.qam64),
      .i_k_enter      (cfg.qam64 ? cfg.k64_enter : cfg.k16_enter),
      .i_k_exit       (cfg.qam64 ? cfg.k64_exit : cfg.k16_exit),
      .i_k_stage      (cfg.cm64_stage),
      .o_k_below      (k_below),
      .o_k_short_above(k_short_above),
      .o_k_above      (k_above),
      .o_k_bin        (o_k_bin),
      .o_stage_below  (stage_below),
      .o_stage_above  (stage_above),
      .o_means_qam64  (means_qam64),
      .o_z2_mean      (o_z2_mean),
      .o_z4_mean      (o_z4_mean)
  );

  // MODE STATE
  logic              dd_r;
  logic              mode_change_r;
  logic [HOLD_W-1:0] hold_r;
  logic              mode_hold_r;
  logic              automatic_mode;
  logic              returning;
  logic              held;
  logic              cm_r;  // S, 1 in the constant-modulus stage
  logic              block_cm;

  assign automatic_mode = !(cfg.force_mode inside {FORCE_RD, FORCE_DD});
  assign returning = i_apply && (cfg_r.force_mode inside {FORCE_RD, FORCE_DD})
      && !(pending.force_mode inside {FORCE_RD, FORCE_DD});
  assign held = (hold_r != '0) || returning;
  assign block_cm = cm_r && cfg.qam64;
  assign o_block_cm = block_cm;

  // AUTOMATIC CHANGES
  // A power below the window is checked ahead of the MSE and K, so a change
  // that both would make counts as a change by power.
  logic change_by_power;
  logic change_by_mse_k;
  logic enter_by_mse_k;
  logic leave_by_mse_k;
  logic [MSE_W-1:0] mse_enter;
  logic [MSE_W-1:0] mse_exit;

  assign mse_enter = cfg.qam64 ? cfg.mse64_enter : cfg.mse_enter;
  assign mse_exit = cfg.qam64 ? cfg.mse64_exit : cfg.mse_exit;
  assign enter_by_mse_k = (i_mse < mse_enter) && power_at_entry && k_below && !block_cm;
  assign leave_by_mse_k = (i_mse > mse_exit) || (k_above && k_short_above);
  assign change_by_power = i_valid && automatic_mode && dd_r && power_below;
  assign change_by_mse_k = i_valid && automatic_mode && !held
      && (dd_r ? (!power_below && leave_by_mse_k) : enter_by_mse_k);

  // MODE SWITCH
  logic dd_nxt;

  always_comb begin
    case (cfg.force_mode)
      FORCE_RD: dd_nxt = 1'b0;
      FORCE_DD: dd_nxt = 1'b1;
      default:  dd_nxt = dd_r ^ (change_by_power || change_by_mse_k);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      dd_r          <= 1'b0;
      mode_change_r <= 1'b0;
    end else begin
      mode_change_r <= i_valid && (dd_nxt != dd_r);
      if (i_valid) begin
        dd_r <= dd_nxt;
      end
    end
  end

  assign o_dd_mode     = dd_r;
  assign o_mode_change = mode_change_r;

  // 64-QAM RD STAGE
  // An order change, a return to automatic and every DD to RD change restart
  // the constant-modulus stage. A 64-QAM block that stays in RD mode outside
  // a hold moves S by the short-span K, once the tested means are of 64-QAM.
  logic stage_restart;
  logic stage_by_k;
  logic stage_change;
  logic cm_nxt;
  logic cm_stage_r;

  assign stage_restart = restart || returning;
  assign stage_by_k = i_valid && !dd_r && !dd_nxt && cfg.qam64 && means_qam64 && !held
      && (cm_r ? stage_below : stage_above);
  assign stage_change = stage_by_k && !stage_restart;

  always_comb begin
    if (stage_restart || (i_valid && dd_r && !dd_nxt)) begin
      cm_nxt = 1'b1;
    end else if (stage_by_k) begin
      cm_nxt = !cm_r;
    end else begin
      cm_nxt = cm_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      cm_r <= 1'b1;
    end else begin
      cm_r <= cm_nxt;
    end
  end

  // The mode after a soft reset is RD, and the order is kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_stage_r <= 1'b0;
    end else if (i_soft_rst) begin
      cm_stage_r <= cfg.qam64;
    end else begin
      cm_stage_r <= cm_nxt && cfg.qam64 && !(i_valid ? dd_nxt : dd_r);
    end
  end

  assign o_cm_stage = cm_stage_r;

  // MODE HOLD
  // The flag is formed from the counter before the load, so that only the
  // load decision follows the K compares.
  logic              hold_load;
  logic              hold_stays;
  logic [HOLD_W-1:0] hold_length;

  assign hold_load   = returning || change_by_power || change_by_mse_k || stage_change;
  assign hold_length = cfg.qam64 ? HOLD_64 : HOLD_16;
  assign hold_stays  = (hold_r > HOLD_W'(1)) || ((hold_r == HOLD_W'(1)) && !i_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      hold_r      <= '0;
      mode_hold_r <= 1'b0;
    end else begin
      mode_hold_r <= hold_load || hold_stays;
      if (hold_load) begin
        hold_r <= hold_length;
      end else if (i_valid && hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  assign o_mode_hold = mode_hold_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Valid blocks since the last change by MSE or K, saturating
  localparam int unsigned SPACING_W = HOLD_SHIFT_16 + 1;
  logic [SPACING_W-1:0] since_change_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      since_change_r <= SPACING_W'(HOLD_16);
    end else if (change_by_mse_k) begin
      since_change_r <= '0;
    end else if (i_valid && since_change_r != SPACING_W'(HOLD_16)) begin
      since_change_r <= since_change_r + 1'b1;
    end
  end

  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_dd_mode, o_mode_change, o_mode_hold}
  ));

  a_enter_at_entry_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && !dd_r && automatic_mode && !power_at_entry |=> !dd_r);

  a_enter_needs_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && !dd_r && automatic_mode && !k_below |=> !dd_r);

  a_no_entry_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && !dd_r && automatic_mode && held |=> !dd_r);

  a_leave_below_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && dd_r && automatic_mode && power_below |=> !dd_r);

  a_leave_on_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && dd_r && automatic_mode && !held && k_above && k_short_above |=> !dd_r);

  a_stay_while_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && dd_r && automatic_mode && held && !power_below |=> dd_r);

  a_mse_k_change_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      change_by_mse_k |-> since_change_r == SPACING_W'(HOLD_16));

  a_hold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r <= HOLD_64);

  a_hold_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      hold_load |=> hold_r == $past(
      hold_length
  ));

  a_hold_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_hold == (hold_r != '0));

  a_hold_cleared_by_reset :
  assert property (@(posedge i_clk) !i_rst_n || i_soft_rst |=> hold_r == '0 && !o_mode_hold);

  a_mode_change_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_change |-> $past(i_valid));

  a_stage_change_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      stage_change |-> !held && i_valid && !dd_r && cfg.qam64);

  a_stage_change_loads_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      stage_change |=> hold_r == HOLD_64);

  a_no_dd_from_cm_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      i_valid && !dd_r && automatic_mode && block_cm |=> !dd_r);

  a_cm_stage_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
      stage_restart || (i_valid && dd_r && !dd_nxt) |=> cm_r);
`endif

endmodule
