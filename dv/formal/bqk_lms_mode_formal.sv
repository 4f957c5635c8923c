module bqk_lms_mode_formal
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_soft_rst,
    input logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,
    input logic     [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input logic                                      i_early_valid,
    input logic                                      i_valid,
    input logic                                      i_apply,
    input logic                                      i_qam64,
    input logic     [         MSE_W-1:0]             i_mse,
    input lms_cfg_t                                  i_cfg
);

  // HOLD LENGTHS
  // Short-span shifts of the LMS notes' table, 16-QAM and 64-QAM
  localparam int unsigned SHORT_16 = (LANES == 14) ? 7 : 4;
  localparam int unsigned SHORT_64 = SHORT_16 + 1;
  localparam int unsigned HOLD_16 = 2 ** SHORT_16;
  localparam int unsigned HOLD_64 = 2 ** SHORT_64;
  localparam int unsigned COUNT_W = $clog2(HOLD_64 + 2);
  localparam logic [COUNT_W-1:0] COUNT_TOP = COUNT_W'(HOLD_64 + 1);

  // DESIGN UNDER TEST
  logic                     qam64;
  logic [BLOCK_POWER_W-1:0] power_early;
  logic                     k_bin;
  logic                     dd_mode;
  logic                     mode_change;
  logic                     mode_hold;
  logic                     cm_stage;
  logic                     block_cm;
  logic [     LMS_Z2_W-1:0] z2_mean;
  logic [     LMS_Z4_W-1:0] z4_mean;

  bqk_lms_mode #(
      .LANES(LANES)
  ) dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_rst   (i_soft_rst),
      .i_z_i        (i_z_i),
      .i_z_q        (i_z_q),
      .i_early_valid(i_early_valid),
      .i_valid      (i_valid),
      .i_apply      (i_apply),
      .i_qam64      (i_qam64),
      .i_mse        (i_mse),
      .i_cfg        (i_cfg),
      .o_qam64      (qam64),
      .o_power_early(power_early),
      .o_k_bin      (k_bin),
      .o_dd_mode    (dd_mode),
      .o_mode_change(mode_change),
      .o_mode_hold  (mode_hold),
      .o_cm_stage   (cm_stage),
      .o_block_cm   (block_cm),
      .o_z2_mean    (z2_mean),
      .o_z4_mean    (z4_mean)
  );

  // SETTINGS MODEL
  logic [1:0] force_r;
  logic       order_r;
  logic [1:0] block_force;
  logic       block_order;
  logic       block_automatic;
  logic       returning;

  assign block_force = i_apply ? i_cfg.force_mode : force_r;
  assign block_order = i_apply ? i_qam64 : order_r;
  assign block_automatic = !(block_force inside {FORCE_RD, FORCE_DD});
  assign returning = i_apply && (force_r inside {FORCE_RD, FORCE_DD}) && block_automatic;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r <= FORCE_AUTO;
      order_r <= 1'b0;
    end else if (i_apply) begin
      force_r <= i_cfg.force_mode;
      order_r <= i_qam64;
    end
  end

  // HOLD MODEL
  // Every automatic change, every return to automatic and every change of
  // the 64-QAM stage by K starts a hold of the block's order. The counts are
  // of valid blocks after that block.
  logic               power_below;
  logic               change_by_power;
  logic               change_by_mse_k;
  logic               stage_change;
  logic               hold_start;
  logic [COUNT_W-1:0] hold_length;
  logic               loaded_r;
  logic [COUNT_W-1:0] length_r;
  logic [COUNT_W-1:0] since_start_r;
  logic [COUNT_W-1:0] since_mse_k_r;
  logic               held;

  assign power_below = dut.power_below;
  assign change_by_power = dut.change_by_power;
  assign change_by_mse_k = dut.change_by_mse_k;
  assign stage_change = dut.stage_change;
  assign hold_start = returning || change_by_power || change_by_mse_k || stage_change;
  assign hold_length = block_order ? COUNT_W'(HOLD_64) : COUNT_W'(HOLD_16);
  assign held = returning || (loaded_r && since_start_r < length_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      loaded_r      <= 1'b0;
      length_r      <= '0;
      since_start_r <= COUNT_TOP;
      since_mse_k_r <= COUNT_TOP;
    end else begin
      if (hold_start) begin
        loaded_r      <= 1'b1;
        length_r      <= hold_length;
        since_start_r <= '0;
      end else if (i_valid && since_start_r != COUNT_TOP) begin
        since_start_r <= since_start_r + 1'b1;
      end
      if (change_by_mse_k) begin
        since_mse_k_r <= '0;
      end else if (i_valid && since_mse_k_r != COUNT_TOP) begin
        since_mse_k_r <= since_mse_k_r + 1'b1;
      end
    end
  end

  // BLOCK CLASSES
  logic automatic_block;
  logic entry_barred;
  logic exit_barred;
  logic changes;

  assign automatic_block = i_rst_n && !i_soft_rst && i_valid && block_automatic;
  assign entry_barred = automatic_block && held && !dd_mode;
  assign exit_barred = automatic_block && held && dd_mode && !power_below;
  assign changes = change_by_power || change_by_mse_k;

`ifdef FORMAL

  // HISTORY FOR ONE-CYCLE CHECKS
  logic past_automatic;
  logic past_entry_barred;
  logic past_exit_barred;
  logic past_changes;
  logic past_dd_mode;

  always_ff @(posedge i_clk) begin
    past_automatic    <= automatic_block;
    past_entry_barred <= entry_barred;
    past_exit_barred  <= exit_barred;
    past_changes      <= changes;
    past_dd_mode      <= dd_mode;
  end

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  // PROPERTIES
  // The change flags count only outside both resets, which clear the mode
  // and the hold in the same cycle.
  always @(posedge i_clk) begin
    if (started) begin
      mode_hold_bound : assert (dut.hold_r <= (loaded_r ? length_r : '0) && dut.hold_r <= HOLD_64);
      mode_hold_count :
      assert (dut.hold_r == (loaded_r && since_start_r < length_r ? length_r - since_start_r : '0));
      if (i_rst_n && !i_soft_rst) begin
        mode_mse_k_after_hold : assert (!change_by_mse_k || !loaded_r || since_start_r >= length_r);
        mode_mse_k_spacing : assert (!change_by_mse_k || since_mse_k_r >= COUNT_W'(HOLD_16));
        mode_stage_after_hold : assert (!stage_change || !loaded_r || since_start_r >= length_r);
        mode_held : assert (dut.held == held && dut.returning == returning);
        mode_change_kinds :
        assert (!(change_by_power && change_by_mse_k)
                && (!change_by_power || (automatic_block && dd_mode && power_below))
                && (!change_by_mse_k || (automatic_block && !held)));
      end
      if (past_automatic) begin
        mode_changes : assert (dd_mode == (past_dd_mode ^ past_changes));
      end
      if (past_entry_barred) begin
        mode_no_entry_held : assert (!dd_mode);
      end
      if (past_exit_barred) begin
        mode_no_exit_held : assert (dd_mode);
      end
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (started && i_rst_n && !i_soft_rst) begin
      cover_enter_at_hold_end : cover (change_by_mse_k && !dd_mode && since_start_r == length_r);
      cover_leave_at_hold_end : cover (change_by_mse_k && dd_mode && since_start_r == length_r);
      cover_power_in_hold : cover (change_by_power && since_start_r == COUNT_W'(1));
      cover_return_in_hold : cover (returning && dut.hold_r != '0);
      cover_64_hold_end :
      cover (change_by_mse_k && length_r == COUNT_W'(HOLD_64) && since_start_r == length_r);
    end
  end

`else

  // PROPERTIES
  default clocking cb @(posedge i_clk);
  endclocking

  mode_mse_k_after_hold :
  assert property (disable iff (!i_rst_n || i_soft_rst) change_by_mse_k |-> !loaded_r || since_start_r >= length_r)
  else $error("formal lms_mode: change by MSE or K inside a hold");

  mode_mse_k_spacing :
  assert property (disable iff (!i_rst_n || i_soft_rst) change_by_mse_k |-> since_mse_k_r >= COUNT_W'(HOLD_16))
  else $error("formal lms_mode: two changes by MSE or K closer than a hold");

  mode_stage_after_hold :
  assert property (disable iff (!i_rst_n || i_soft_rst) stage_change |-> !loaded_r || since_start_r >= length_r)
  else $error("formal lms_mode: change of the 64-QAM stage inside a hold");

  mode_hold_bound :
  assert property (disable iff (!i_rst_n)
      dut.hold_r <= (loaded_r ? length_r : '0) && dut.hold_r <= HOLD_64)
  else $error("formal lms_mode: hold counter above its load");

  mode_hold_count :
  assert property (disable iff (!i_rst_n)
      dut.hold_r == (loaded_r && since_start_r < length_r ? length_r - since_start_r : '0))
  else $error("formal lms_mode: hold counter disagrees with the blocks since its load");

  mode_held :
  assert property (disable iff (!i_rst_n || i_soft_rst) dut.held == held && dut.returning == returning)
  else $error("formal lms_mode: held block or return disagrees with the model");

  mode_change_kinds :
  assert property (disable iff (!i_rst_n || i_soft_rst) !(change_by_power && change_by_mse_k)
      && (!change_by_power || (automatic_block && dd_mode && power_below))
      && (!change_by_mse_k || (automatic_block && !held)))
  else $error("formal lms_mode: change flags disagree with the block");

  mode_changes_to_dd :
  assert property (disable iff (!i_rst_n) automatic_block && (dd_mode ^ changes) |=> dd_mode)
  else $error("formal lms_mode: mode changed without a change flag, or not with one");

  mode_changes_to_rd :
  assert property (disable iff (!i_rst_n) automatic_block && !(dd_mode ^ changes) |=> !dd_mode)
  else $error("formal lms_mode: mode changed without a change flag, or not with one");

  mode_no_entry_held :
  assert property (disable iff (!i_rst_n) entry_barred |=> !dd_mode)
  else $error("formal lms_mode: automatic entry while held");

  mode_no_exit_held :
  assert property (disable iff (!i_rst_n) exit_barred |=> dd_mode)
  else $error("formal lms_mode: exit by MSE or K while held");

`endif

endmodule
