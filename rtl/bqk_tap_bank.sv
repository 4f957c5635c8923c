// Two FFE tap banks with window phase, LMS update, guard shift, firmware load and snapshot.
module bqk_tap_bank
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter bit VOLTERRA = 1'b0
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_soft_rst,
    input  logic                                      i_apply,
    input  ffe_cfg_t                                  i_cfg,
    input  logic                                      i_tap_wr,
    input  logic                                      i_tap_bank,
    input  logic     [TAP_INDEX_W-1:0]                i_tap_index,
    input  logic     [ APB_DATA_W-1:0]                i_tap_wdata,
    input  logic                                      i_upd_valid,
    input  logic                                      i_upd_bank,
    input  logic     [   FFE_TAPS-1:0][TAP_ACC_W-1:0] i_upd_delta_i,
    input  logic     [   FFE_TAPS-1:0][TAP_ACC_W-1:0] i_upd_delta_q,
    input  logic                                      i_shift_valid,
    input  logic                                      i_shift_dir,    // 0 for s = +1, 1 for s = -1
    input  logic                                      i_snap_req,
    input  logic     [TAP_INDEX_W-1:0]                i_snap_index,
    output logic     [ APB_DATA_W-1:0]                o_snap_data,
    output logic                                      o_snap_done,
    output logic                                      o_active_bank,
    output logic                                      o_tap_sat,
    output logic     [   FFE_TAPS-1:0][TAP_ACC_W-1:0] o_acc_i,
    output logic     [   FFE_TAPS-1:0][TAP_ACC_W-1:0] o_acc_q,
    output logic     [   FFE_TAPS-1:0][    TAP_W-1:0] o_tap_i,
    output logic     [   FFE_TAPS-1:0][    TAP_W-1:0] o_tap_q,
    output logic     [   FFE_TAPS-1:0][      TAP_W:0] o_tap_sum,
    output logic     [   FFE_TAPS-1:0][      TAP_W:0] o_tap_diff,
    output logic                                      o_tap_p,
    output logic                                      o_tap_swap,
    output logic                                      o_tap_slip,

    // VOLTERRA KERNEL
    input  logic [        FREQ_W-1:0]                  i_shift_freq,
    input  logic                                       i_kupd_valid,
    input  logic [       V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kupd_delta_i,
    input  logic [       V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kupd_delta_q,
    input  logic                                       i_kernel_wr,
    input  logic                                       i_kernel_bank,
    input  logic [KERNEL_INDEX_W-1:0]                  i_kernel_index,
    input  logic [    APB_DATA_W-1:0]                  i_kernel_wdata,
    input  logic                                       i_kernel_rd_bank,
    input  logic [KERNEL_INDEX_W-1:0]                  i_kernel_rd_index,
    output logic [    APB_DATA_W-1:0]                  o_kernel_rdata,
    input  logic [KERNEL_INDEX_W-1:0]                  i_ksnap_index,
    output logic [    APB_DATA_W-1:0]                  o_ksnap_data,
    output logic                                       o_kernel_sat,
    output logic [       V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kacc_i,
    output logic [       V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kacc_q,
    output logic [         PSI_W-1:0]                  o_psi_acc,
    output logic [       V_TERMS-1:0][    KCOEF_W-1:0] o_kcoef_i,
    output logic [       V_TERMS-1:0][    KCOEF_W-1:0] o_kcoef_q,
    output logic [       V_TERMS-1:0][      KCOEF_W:0] o_kcoef_sum,
    output logic [       V_TERMS-1:0][      KCOEF_W:0] o_kcoef_diff,
    output logic [         PSI_W-1:0]                  o_psi
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CENTRE = FFE_TAPS / 2;
  localparam int unsigned LOAD_PAD = TAP_ACC_W - TAP_REG_W;
  localparam int unsigned USE_SHIFT = TAP_ACC_W - TAP_W;
  localparam logic signed [TAP_ACC_W-1:0] SPIKE = TAP_ACC_W'(32'h02A0_0000);  // 10.5
  localparam logic signed [TAP_ACC_W-1:0] ACC_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] ACC_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};

  function automatic logic signed [TAP_ACC_W:0] wide(input logic signed [TAP_ACC_W-1:0] value);
    return (TAP_ACC_W + 1)'(value);
  endfunction

  // BANK STATE
  logic signed [TAP_ACC_W-1:0] acc_i_r    [BANKS][FFE_TAPS];
  logic signed [TAP_ACC_W-1:0] acc_q_r    [BANKS][FFE_TAPS];
  logic signed [TAP_ACC_W-1:0] acc_i_nxt  [BANKS][FFE_TAPS];
  logic signed [TAP_ACC_W-1:0] acc_q_nxt  [BANKS][FFE_TAPS];
  logic        [    BANKS-1:0] p_r;
  logic        [    BANKS-1:0] p_nxt;
  logic                        active_r;
  logic                        active_nxt;

  // EVENTS OF THE CYCLE
  logic                        swap;
  logic                        shift;
  logic                        update;
  logic                        slip;
  logic                        write;

  // No tap moves in a soft reset, though swaps and firmware writes still act.
  assign swap = i_apply && (i_cfg.bank_sel != active_r);
  assign shift = i_shift_valid && !swap && !i_soft_rst;
  assign update = i_upd_valid && !i_shift_valid && !swap && !i_soft_rst && (i_upd_bank == active_r);
  assign slip = shift && (i_shift_dir == p_r[active_r]);
  assign write = i_tap_wr && (i_tap_bank != active_r);

  // UPDATE SUMS
  logic signed [TAP_ACC_W:0] upd_sum_i[FFE_TAPS];
  logic signed [TAP_ACC_W:0] upd_sum_q[FFE_TAPS];

  always_comb begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      upd_sum_i[t] = wide(acc_i_r[active_r][t]) + wide($signed(i_upd_delta_i[t]));
      upd_sum_q[t] = wide(acc_q_r[active_r][t]) + wide($signed(i_upd_delta_q[t]));
    end
  end

  // RANGE TESTS
  // The sum lies above ACC_MAX exactly when its top two bits are 01 and below
  // ACC_MIN when they are 10, so no compare follows the adder.
  logic [FFE_TAPS-1:0] high_i;
  logic [FFE_TAPS-1:0] low_i;
  logic [FFE_TAPS-1:0] high_q;
  logic [FFE_TAPS-1:0] low_q;

  always_comb begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      high_i[t] = !upd_sum_i[t][TAP_ACC_W] && upd_sum_i[t][TAP_ACC_W-1];
      low_i[t]  = upd_sum_i[t][TAP_ACC_W] && !upd_sum_i[t][TAP_ACC_W-1];
      high_q[t] = !upd_sum_q[t][TAP_ACC_W] && upd_sum_q[t][TAP_ACC_W-1];
      low_q[t]  = upd_sum_q[t][TAP_ACC_W] && !upd_sum_q[t][TAP_ACC_W-1];
    end
  end

  // NEXT BANK STATE
  always_comb begin
    active_nxt = swap ? i_cfg.bank_sel : active_r;
    p_nxt      = p_r;

    for (int b = 0; b < BANKS; b++) begin
      for (int t = 0; t < FFE_TAPS; t++) begin
        acc_i_nxt[b][t] = acc_i_r[b][t];
        acc_q_nxt[b][t] = acc_q_r[b][t];
      end
    end

    // guard shift, w'(t) = w(t+s)
    if (shift) begin
      p_nxt[active_r] = !p_r[active_r];
      for (int t = 0; t < FFE_TAPS; t++) begin
        if (!i_shift_dir) begin
          acc_i_nxt[active_r][t] = (t == FFE_TAPS - 1) ? '0 : acc_i_r[active_r][t+1];
          acc_q_nxt[active_r][t] = (t == FFE_TAPS - 1) ? '0 : acc_q_r[active_r][t+1];
        end else begin
          acc_i_nxt[active_r][t] = (t == 0) ? '0 : acc_i_r[active_r][t-1];
          acc_q_nxt[active_r][t] = (t == 0) ? '0 : acc_q_r[active_r][t-1];
        end
      end
    end

    // saturating update
    if (update) begin
      for (int t = 0; t < FFE_TAPS; t++) begin
        if (high_i[t]) begin
          acc_i_nxt[active_r][t] = ACC_MAX;
        end else if (low_i[t]) begin
          acc_i_nxt[active_r][t] = ACC_MIN;
        end else begin
          acc_i_nxt[active_r][t] = TAP_ACC_W'(upd_sum_i[t]);
        end
        if (high_q[t]) begin
          acc_q_nxt[active_r][t] = ACC_MAX;
        end else if (low_q[t]) begin
          acc_q_nxt[active_r][t] = ACC_MIN;
        end else begin
          acc_q_nxt[active_r][t] = TAP_ACC_W'(upd_sum_q[t]);
        end
      end
    end

    // firmware load of the inactive bank
    if (write) begin
      if (i_tap_index == TAP_INDEX_W'(TAP_INDEX_P)) begin
        p_nxt[i_tap_bank] = i_tap_wdata[0];
      end else if (i_tap_index < TAP_INDEX_W'(FFE_TAPS)) begin
        acc_i_nxt[i_tap_bank][i_tap_index] = {i_tap_wdata[TAP_REG_W-1:0], LOAD_PAD'(0)};
        acc_q_nxt[i_tap_bank][i_tap_index] = {i_tap_wdata[2*TAP_REG_W-1:TAP_REG_W], LOAD_PAD'(0)};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int t = 0; t < FFE_TAPS; t++) begin
          acc_i_r[b][t] <= (t == CENTRE) ? SPIKE : '0;
          acc_q_r[b][t] <= '0;
        end
      end
      p_r      <= '0;
      active_r <= 1'b0;
    end else begin
      acc_i_r  <= acc_i_nxt;
      acc_q_r  <= acc_q_nxt;
      p_r      <= p_nxt;
      active_r <= active_nxt;
    end
  end

  // ACTIVE BANK VIEW
  always_comb begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      o_acc_i[t] = acc_i_r[active_r][t];
      o_acc_q[t] = acc_q_r[active_r][t];
    end
  end

  assign o_active_bank = active_r;

  // TAPS TO THE FFE
  // Event flags wait one cycle so that they leave with the taps they caused.
  // The saturation flag is kept per tap and component and ORed after the
  // register, because the OR over all taps behind the update adders was the
  // unit's longest path.
  logic                swap_r;
  logic                slip_r;
  logic [FFE_TAPS-1:0] sat_i_r;
  logic [FFE_TAPS-1:0] sat_q_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      logic signed [TAP_W-1:0] tap_c;
      logic signed [TAP_W-1:0] tap_d;
      tap_c = TAP_W'(acc_i_r[active_r][t] >>> USE_SHIFT);
      tap_d = TAP_W'(acc_q_r[active_r][t] >>> USE_SHIFT);
      o_tap_i[t]    <= tap_c;
      o_tap_q[t]    <= tap_d;
      o_tap_sum[t]  <= (TAP_W + 1)'(tap_c) + (TAP_W + 1)'(tap_d);
      o_tap_diff[t] <= (TAP_W + 1)'(tap_d) - (TAP_W + 1)'(tap_c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_r     <= 1'b0;
      slip_r     <= 1'b0;
      sat_i_r    <= '0;
      sat_q_r    <= '0;
      o_tap_p    <= 1'b0;
      o_tap_swap <= 1'b0;
      o_tap_slip <= 1'b0;
    end else begin
      swap_r     <= swap;
      slip_r     <= slip;
      sat_i_r    <= {FFE_TAPS{update}} & (high_i | low_i);
      sat_q_r    <= {FFE_TAPS{update}} & (high_q | low_q);
      o_tap_p    <= p_r[active_r];
      o_tap_swap <= swap_r;
      o_tap_slip <= slip_r;
    end
  end

  assign o_tap_sat = |{sat_i_r, sat_q_r};

  // SNAPSHOT
  logic                                snap_armed_r;
  logic                                snap_take_r;
  logic                                snap_done_r;
  logic [FFE_TAPS-1:0][APB_DATA_W-1:0] snap_taps_r;
  logic                                snap_p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_armed_r <= 1'b1;
      snap_take_r  <= 1'b0;
      snap_done_r  <= 1'b0;
    end else begin
      snap_armed_r <= !i_snap_req;
      snap_take_r  <= i_snap_req && snap_armed_r;
      snap_done_r  <= snap_take_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_taps_r <= '0;
      snap_p_r    <= 1'b0;
    end else if (snap_take_r) begin
      for (int t = 0; t < FFE_TAPS; t++) begin
        snap_taps_r[t] <= {
          acc_q_r[active_r][t][TAP_ACC_W-1-:TAP_REG_W], acc_i_r[active_r][t][TAP_ACC_W-1-:TAP_REG_W]
        };
      end
      snap_p_r <= p_r[active_r];
    end
  end

  always_comb begin
    o_snap_data = '0;
    if (i_snap_index == TAP_INDEX_W'(TAP_INDEX_P)) begin
      o_snap_data[0] = snap_p_r;
    end else if (i_snap_index < TAP_INDEX_W'(FFE_TAPS)) begin
      o_snap_data = snap_taps_r[i_snap_index];
    end
  end

  assign o_snap_done = snap_done_r;

  // VOLTERRA KERNEL
  if (VOLTERRA) begin : g_kernel
    bqk_tap_bank_kernel u_kernel (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_active         (active_r),
        .i_swap           (swap),
        .i_shift          (shift),
        .i_shift_dir      (i_shift_dir),
        .i_shift_freq     (i_shift_freq),
        .i_update         (update),
        .i_kupd_valid     (i_kupd_valid),
        .i_kupd_delta_i   (i_kupd_delta_i),
        .i_kupd_delta_q   (i_kupd_delta_q),
        .i_kernel_wr      (i_kernel_wr),
        .i_kernel_bank    (i_kernel_bank),
        .i_kernel_index   (i_kernel_index),
        .i_kernel_wdata   (i_kernel_wdata),
        .i_kernel_rd_bank (i_kernel_rd_bank),
        .i_kernel_rd_index(i_kernel_rd_index),
        .o_kernel_rdata   (o_kernel_rdata),
        .i_snap_take      (snap_take_r),
        .i_ksnap_index    (i_ksnap_index),
        .o_ksnap_data     (o_ksnap_data),
        .o_kernel_sat     (o_kernel_sat),
        .o_kacc_i         (o_kacc_i),
        .o_kacc_q         (o_kacc_q),
        .o_psi_acc        (o_psi_acc),
        .o_kcoef_i        (o_kcoef_i),
        .o_kcoef_q        (o_kcoef_q),
        .o_kcoef_sum      (o_kcoef_sum),
        .o_kcoef_diff     (o_kcoef_diff),
        .o_psi            (o_psi)
    );
  end else begin : g_no_kernel
    // verilator lint_off UNUSEDSIGNAL
    // The kernel port is idle in a build without the kernel
    logic unused_kernel;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_kernel = ^{i_shift_freq, i_kupd_valid, i_kupd_delta_i, i_kupd_delta_q,
                             i_kernel_wr, i_kernel_bank, i_kernel_index, i_kernel_wdata,
                             i_kernel_rd_bank, i_kernel_rd_index, i_ksnap_index};

    assign o_kernel_rdata = '0;
    assign o_ksnap_data = '0;
    assign o_kernel_sat = 1'b0;
    assign o_kacc_i = '0;
    assign o_kacc_q = '0;
    assign o_psi_acc = '0;
    assign o_kcoef_i = '0;
    assign o_kcoef_q = '0;
    assign o_kcoef_sum = '0;
    assign o_kcoef_diff = '0;
    assign o_psi = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [TAP_ACC_W:0] SUM_MAX = (TAP_ACC_W + 1)'(ACC_MAX);
  localparam logic signed [TAP_ACC_W:0] SUM_MIN = (TAP_ACC_W + 1)'(ACC_MIN);

  a_no_write_to_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tap_wr |-> i_tap_bank != active_r);

  a_snap_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_done |=> !o_snap_done);

  for (genvar t = 0; t < FFE_TAPS; t++) begin : g_tap_check
    a_tap_pre_adds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> $signed(
        o_tap_sum[t]
    ) == $signed(
        o_tap_i[t]
    ) + $signed(
        o_tap_q[t]
    ) && $signed(
        o_tap_diff[t]
    ) == $signed(
        o_tap_q[t]
    ) - $signed(
        o_tap_i[t]
    ));

    a_range_test_i :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {high_i[t], low_i[t]} == {upd_sum_i[t] > SUM_MAX, upd_sum_i[t] < SUM_MIN});

    a_range_test_q :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {high_q[t], low_q[t]} == {upd_sum_q[t] > SUM_MAX, upd_sum_q[t] < SUM_MIN});
  end

  a_no_move_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |-> !shift && !update);

  a_swap_flag_follows_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |=> o_active_bank != $past(
      o_active_bank
  ));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {active_r, p_r, o_tap_swap, o_tap_slip, o_tap_sat, o_snap_done}
  ));
`endif

endmodule
