// Volterra kernel coefficients and kernel phase of both tap banks.
module bqk_tap_bank_kernel
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,  // active bank before the cycle's events
    input logic i_swap,
    input logic i_shift,
    input logic i_shift_dir,  // 0 for s = +1, 1 for s = -1
    input logic [FREQ_W-1:0] i_shift_freq,
    input logic i_update,  // linear update applied this cycle
    input logic i_kupd_valid,
    input logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kupd_delta_i,
    input logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] i_kupd_delta_q,
    input logic i_kernel_wr,
    input logic i_kernel_bank,
    input logic [KERNEL_INDEX_W-1:0] i_kernel_index,
    input logic [APB_DATA_W-1:0] i_kernel_wdata,
    input logic i_kernel_rd_bank,
    input logic [KERNEL_INDEX_W-1:0] i_kernel_rd_index,
    output logic [APB_DATA_W-1:0] o_kernel_rdata,
    input logic i_snap_take,
    input logic [KERNEL_INDEX_W-1:0] i_ksnap_index,
    output logic [APB_DATA_W-1:0] o_ksnap_data,
    output logic o_kernel_sat,
    output logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kacc_i,
    output logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] o_kacc_q,
    output logic [PSI_W-1:0] o_psi_acc,
    output logic [V_TERMS-1:0][KCOEF_W-1:0] o_kcoef_i,
    output logic [V_TERMS-1:0][KCOEF_W-1:0] o_kcoef_q,
    output logic [V_TERMS-1:0][KCOEF_W:0] o_kcoef_sum,
    output logic [V_TERMS-1:0][KCOEF_W:0] o_kcoef_diff,
    output logic [PSI_W-1:0] o_psi
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned LOAD_PAD = KCOEF_ACC_W - KCOEF_REG_W;
  localparam logic signed [KCOEF_ACC_W-1:0] ACC_MAX = {1'b0, {(KCOEF_ACC_W - 1) {1'b1}}};
  localparam logic signed [KCOEF_ACC_W-1:0] ACC_MIN = {1'b1, {(KCOEF_ACC_W - 1) {1'b0}}};

  function automatic logic signed [KCOEF_ACC_W:0] wide(input logic signed [KCOEF_ACC_W-1:0] value);
    return (KCOEF_ACC_W + 1)'(value);
  endfunction

  // BANK STATE
  logic [BANKS-1:0][V_TERMS-1:0][KCOEF_ACC_W-1:0] acc_i_r;
  logic [BANKS-1:0][V_TERMS-1:0][KCOEF_ACC_W-1:0] acc_q_r;
  logic [BANKS-1:0][V_TERMS-1:0][KCOEF_ACC_W-1:0] acc_i_nxt;
  logic [BANKS-1:0][V_TERMS-1:0][KCOEF_ACC_W-1:0] acc_q_nxt;
  logic [BANKS-1:0][  PSI_W-1:0]                  psi_r;
  logic [BANKS-1:0][  PSI_W-1:0]                  psi_nxt;

  // APB image of every entry, the 16 most significant bits of each
  // accumulator and the kernel phase last, so that every index is in range
  localparam int unsigned ENTRIES = KERNEL_INDEX_PSI + 1;

  logic [BANKS-1:0][ENTRIES-1:0][APB_DATA_W-1:0] image;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int n = 0; n < V_TERMS; n++) begin
        image[b][n] = {
          acc_q_r[b][n][KCOEF_ACC_W-1-:KCOEF_REG_W], acc_i_r[b][n][KCOEF_ACC_W-1-:KCOEF_REG_W]
        };
      end
      image[b][KERNEL_INDEX_PSI] = psi_r[b];
    end
  end

  // EVENTS OF THE CYCLE
  logic update;
  logic write;

  assign update = i_update && i_kupd_valid;
  assign write  = i_kernel_wr && (i_kernel_bank != i_active);

  // UPDATE SUMS AND RANGE TESTS
  logic signed [KCOEF_ACC_W:0] upd_sum_i[V_TERMS];
  logic signed [KCOEF_ACC_W:0] upd_sum_q[V_TERMS];
  logic        [  V_TERMS-1:0] high_i;
  logic        [  V_TERMS-1:0] low_i;
  logic        [  V_TERMS-1:0] high_q;
  logic        [  V_TERMS-1:0] low_q;

  always_comb begin
    for (int n = 0; n < V_TERMS; n++) begin
      upd_sum_i[n] = wide(acc_i_r[i_active][n]) + wide($signed(i_kupd_delta_i[n]));
      upd_sum_q[n] = wide(acc_q_r[i_active][n]) + wide($signed(i_kupd_delta_q[n]));
      high_i[n] = !upd_sum_i[n][KCOEF_ACC_W] && upd_sum_i[n][KCOEF_ACC_W-1];
      low_i[n] = upd_sum_i[n][KCOEF_ACC_W] && !upd_sum_i[n][KCOEF_ACC_W-1];
      high_q[n] = !upd_sum_q[n][KCOEF_ACC_W] && upd_sum_q[n][KCOEF_ACC_W-1];
      low_q[n] = upd_sum_q[n][KCOEF_ACC_W] && !upd_sum_q[n][KCOEF_ACC_W-1];
    end
  end

  // SHIFTED ACTIVE KERNEL
  logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] shifted_i;
  logic [V_TERMS-1:0][KCOEF_ACC_W-1:0] shifted_q;

  always_comb begin
    int unsigned source;
    for (int n = 0; n < V_TERMS; n++) begin
      source = shift_source(n, i_shift_dir);
      if (source < V_TERMS) begin
        shifted_i[n] = acc_i_r[i_active][source];
        shifted_q[n] = acc_q_r[i_active][source];
      end else begin
        shifted_i[n] = '0;
        shifted_q[n] = '0;
      end
    end
  end

  // NEXT BANK STATE
  always_comb begin
    acc_i_nxt = acc_i_r;
    acc_q_nxt = acc_q_r;
    psi_nxt   = psi_r;

    // guard shift, h'(a,b) = h(a-s,b-s) and psi' = psi + s F
    if (i_shift) begin
      acc_i_nxt[i_active] = shifted_i;
      acc_q_nxt[i_active] = shifted_q;
      psi_nxt[i_active] = i_shift_dir ? psi_r[i_active] - i_shift_freq
                                      : psi_r[i_active] + i_shift_freq;
    end

    // saturating update
    if (update) begin
      for (int n = 0; n < V_TERMS; n++) begin
        if (high_i[n]) begin
          acc_i_nxt[i_active][n] = ACC_MAX;
        end else if (low_i[n]) begin
          acc_i_nxt[i_active][n] = ACC_MIN;
        end else begin
          acc_i_nxt[i_active][n] = KCOEF_ACC_W'(upd_sum_i[n]);
        end
        if (high_q[n]) begin
          acc_q_nxt[i_active][n] = ACC_MAX;
        end else if (low_q[n]) begin
          acc_q_nxt[i_active][n] = ACC_MIN;
        end else begin
          acc_q_nxt[i_active][n] = KCOEF_ACC_W'(upd_sum_q[n]);
        end
      end
    end

    // firmware load of the inactive bank
    if (write) begin
      if (i_kernel_index == KERNEL_INDEX_W'(KERNEL_INDEX_PSI)) begin
        psi_nxt[i_kernel_bank] = i_kernel_wdata;
      end else begin
        acc_i_nxt[i_kernel_bank][i_kernel_index] = {i_kernel_wdata[KCOEF_REG_W-1:0], LOAD_PAD'(0)};
        acc_q_nxt[i_kernel_bank][i_kernel_index] = {
          i_kernel_wdata[2*KCOEF_REG_W-1:KCOEF_REG_W], LOAD_PAD'(0)
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_i_r <= '0;
      acc_q_r <= '0;
      psi_r   <= '0;
    end else begin
      acc_i_r <= acc_i_nxt;
      acc_q_r <= acc_q_nxt;
      psi_r   <= psi_nxt;
    end
  end

  // FIRMWARE READ
  assign o_kernel_rdata = image[i_kernel_rd_bank][i_kernel_rd_index];

  // ACTIVE BANK VIEW
  always_comb begin
    for (int n = 0; n < V_TERMS; n++) begin
      o_kacc_i[n] = acc_i_r[i_active][n];
      o_kacc_q[n] = acc_q_r[i_active][n];
    end
  end

  assign o_psi_acc = psi_r[i_active];

  // COEFFICIENTS TO THE KERNEL
  always_ff @(posedge i_clk) begin
    for (int n = 0; n < V_TERMS; n++) begin
      logic signed [KCOEF_W-1:0] coef_g;
      logic signed [KCOEF_W-1:0] coef_k;
      coef_g = KCOEF_W'($signed(acc_i_r[i_active][n]) >>> KCOEF_SHIFT);
      coef_k = KCOEF_W'($signed(acc_q_r[i_active][n]) >>> KCOEF_SHIFT);
      o_kcoef_i[n]    <= coef_g;
      o_kcoef_q[n]    <= coef_k;
      o_kcoef_sum[n]  <= (KCOEF_W + 1)'(coef_g) + (KCOEF_W + 1)'(coef_k);
      o_kcoef_diff[n] <= (KCOEF_W + 1)'(coef_k) - (KCOEF_W + 1)'(coef_g);
    end
    o_psi <= psi_r[i_active];
  end

  // SATURATION FLAG
  logic [V_TERMS-1:0] sat_i_r;
  logic [V_TERMS-1:0] sat_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_i_r <= '0;
      sat_q_r <= '0;
    end else begin
      sat_i_r <= {V_TERMS{update}} & (high_i | low_i);
      sat_q_r <= {V_TERMS{update}} & (high_q | low_q);
    end
  end

  assign o_kernel_sat = |{sat_i_r, sat_q_r};

  // SNAPSHOT
  logic [ENTRIES-1:0][APB_DATA_W-1:0] snap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_r <= '0;
    end else if (i_snap_take) begin
      snap_r <= image[i_active];
    end
  end

  assign o_ksnap_data = snap_r[i_ksnap_index];

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic signed [KCOEF_ACC_W:0] SUM_MAX = (KCOEF_ACC_W + 1)'(ACC_MAX);
  localparam logic signed [KCOEF_ACC_W:0] SUM_MIN = (KCOEF_ACC_W + 1)'(ACC_MIN);

  a_no_kernel_write_to_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kernel_wr |-> i_kernel_bank != i_active);

  a_one_move_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_swap && i_shift) && !(i_shift && update));

  a_kernel_update_with_taps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> i_update);

  for (genvar n = 0; n < V_TERMS; n++) begin : g_term_check
    a_range_test :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {high_i[n], low_i[n], high_q[n], low_q[n]} ==
        {upd_sum_i[n] > SUM_MAX, upd_sum_i[n] < SUM_MIN,
         upd_sum_q[n] > SUM_MAX, upd_sum_q[n] < SUM_MIN});

    a_coef_pre_adds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> $signed(
        o_kcoef_sum[n]
    ) == $signed(
        o_kcoef_i[n]
    ) + $signed(
        o_kcoef_q[n]
    ) && $signed(
        o_kcoef_diff[n]
    ) == $signed(
        o_kcoef_q[n]
    ) - $signed(
        o_kcoef_i[n]
    ));
  end

  // A swap leaves both banks' kernels as they were
  for (genvar b = 0; b < BANKS; b++) begin : g_swap_check
    a_swap_keeps_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap && !write |=> psi_r[b] == $past(
        psi_r[b]
    ));

    for (genvar n = 0; n < V_TERMS; n++) begin : g_term
      a_swap_keeps_coef :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_swap && !write |=> acc_i_r[b][n] == $past(
          acc_i_r[b][n]
      ) && acc_q_r[b][n] == $past(
          acc_q_r[b][n]
      ));
    end
  end

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_kernel_sat, update, write}
  ));
`endif

endmodule
