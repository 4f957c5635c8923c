// Feed-forward equalizer, 25 complex taps at T/2, one block of SYMBOLS soft symbols per clock.
module bqk_ffe
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          VOLTERRA = 1'b0
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_soft_rst,
    input  logic                                            i_valid,
    input  logic                                            i_apply,
    input  logic          [         LANES-1:0][FIELD_W-1:0] i_x_i,
    input  logic          [         LANES-1:0][FIELD_W-1:0] i_x_q,
    input  logic          [      FFE_TAPS-1:0][  TAP_W-1:0] i_tap_i,
    input  logic          [      FFE_TAPS-1:0][    TAP_W:0] i_tap_sum,
    input  logic          [      FFE_TAPS-1:0][    TAP_W:0] i_tap_diff,
    input  logic                                            i_tap_p,
    input  logic                                            i_tap_swap,
    input  logic                                            i_tap_slip,
    input  logic          [       THETA_W-1:0]              i_theta,
    input  logic          [        FREQ_W-1:0]              i_freq,
    input  volterra_cfg_t                                   i_vol_cfg,
    input  logic          [       V_TERMS-1:0][KCOEF_W-1:0] i_kcoef_i,
    input  logic          [       V_TERMS-1:0][KCOEF_W-1:0] i_kcoef_q,
    input  logic          [       V_TERMS-1:0][  KCOEF_W:0] i_kcoef_sum,
    input  logic          [       V_TERMS-1:0][  KCOEF_W:0] i_kcoef_diff,
    input  logic          [         PSI_W-1:0]              i_psi,
    output logic                                            o_valid,
    output logic                                            o_apply,
    output logic          [symbols(LANES)-1:0][ SOFT_W-1:0] o_y_i,
    output logic          [symbols(LANES)-1:0][ SOFT_W-1:0] o_y_q,
    output logic                                            o_swap,
    output logic                                            o_slip,
    output logic                                            o_p,
    output logic          [        V_LAGS-1:0][ MEAN_W-1:0] o_mean_i,
    output logic          [        V_LAGS-1:0][ MEAN_W-1:0] o_mean_q
);

  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned WIN = FFE_TAPS + 1;  // window of one symbol, both phases
  localparam int unsigned HIST_SAMPLES = FFE_TAPS - 1;
  localparam int unsigned HIST = (HIST_SAMPLES + LANES - 1) / LANES;  // earlier blocks in a window
  localparam int unsigned SPAN = HIST_SAMPLES + LANES;
  localparam int unsigned PRESUM_W = FIELD_W + 1;
  localparam int unsigned SLICE_STAGES = 5 + (VOLTERRA ? V_EXTRA_STAGES : 0);  // products to output
  localparam int unsigned LATENCY = 2 + SLICE_STAGES;

  // INPUT REGISTER
  logic [LANES-1:0][FIELD_W-1:0] in_a_r;
  logic [LANES-1:0][FIELD_W-1:0] in_b_r;
  logic                          in_valid_r;
  logic                          in_apply_r;

  always_ff @(posedge i_clk) begin
    in_a_r <= i_x_i;
    in_b_r <= i_x_q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_apply_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && !i_soft_rst;
      in_apply_r <= i_apply;
    end
  end

  // SAMPLE PRE-ADD
  logic [LANES-1:0][ FIELD_W-1:0] cur_a_r;
  logic [LANES-1:0][ FIELD_W-1:0] cur_b_r;
  logic [LANES-1:0][PRESUM_W-1:0] cur_s_r;
  logic                           cur_valid_r;
  logic [ HIST-1:0]               hist_valid_r;
  logic                           cur_apply_r;

  always_ff @(posedge i_clk) begin
    cur_a_r <= in_a_r;
    cur_b_r <= in_b_r;
    for (int l = 0; l < LANES; l++) begin
      cur_s_r[l] <= PRESUM_W'($signed(in_a_r[l])) + PRESUM_W'($signed(in_b_r[l]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      cur_valid_r  <= 1'b0;
      hist_valid_r <= '0;
    end else begin
      cur_valid_r  <= in_valid_r;
      hist_valid_r <= HIST'({hist_valid_r, cur_valid_r});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_apply_r <= 1'b0;
    end else begin
      cur_apply_r <= in_apply_r;
    end
  end

  // WINDOW ACROSS BLOCKS
  // Span index q holds sample n = q - HIST_SAMPLES of the current block, and
  // the history keeps the newest HIST_SAMPLES samples of the earlier blocks.
  logic [        SPAN-1:0][ FIELD_W-1:0] span_a;
  logic [        SPAN-1:0][ FIELD_W-1:0] span_b;
  logic [        SPAN-1:0][PRESUM_W-1:0] span_s;
  logic [HIST_SAMPLES-1:0][ FIELD_W-1:0] hist_a_r;
  logic [HIST_SAMPLES-1:0][ FIELD_W-1:0] hist_b_r;
  logic [HIST_SAMPLES-1:0][PRESUM_W-1:0] hist_s_r;
  logic                                  window_valid;

  assign span_a = {cur_a_r, hist_a_r};
  assign span_b = {cur_b_r, hist_b_r};
  assign span_s = {cur_s_r, hist_s_r};

  always_ff @(posedge i_clk) begin
    hist_a_r <= span_a[LANES+:HIST_SAMPLES];
    hist_b_r <= span_b[LANES+:HIST_SAMPLES];
    hist_s_r <= span_s[LANES+:HIST_SAMPLES];
  end

  assign window_valid = cur_valid_r && (&hist_valid_r);

  // VOLTERRA KERNEL
  logic [SYMBOLS-1:0][K_W-1:0] kernel_i;
  logic [SYMBOLS-1:0][K_W-1:0] kernel_q;

  if (VOLTERRA) begin : g_volterra
    logic [LANES-1:0][PRESUM_W-1:0] cur_d_r;  // a - b

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LANES; l++) begin
        cur_d_r[l] <= PRESUM_W'($signed(in_a_r[l])) - PRESUM_W'($signed(in_b_r[l]));
      end
    end

    bqk_volterra #(
        .LANES(LANES)
    ) u_volterra (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_soft_rst  (i_soft_rst),
        .i_valid     (i_valid),
        .i_apply     (i_apply),
        .i_cfg       (i_vol_cfg),
        .i_theta     (i_theta),
        .i_freq      (i_freq),
        .i_span_i    (span_a),
        .i_span_q    (span_b),
        .i_span_sum  (span_s),
        .i_diff      (cur_d_r),
        .i_p         (i_tap_p),
        .i_kcoef_i   (i_kcoef_i),
        .i_kcoef_q   (i_kcoef_q),
        .i_kcoef_sum (i_kcoef_sum),
        .i_kcoef_diff(i_kcoef_diff),
        .i_psi       (i_psi),
        .o_k_i       (kernel_i),
        .o_k_q       (kernel_q),
        .o_mean_i    (o_mean_i),
        .o_mean_q    (o_mean_q)
    );
  end else begin : g_no_volterra
    // verilator lint_off UNUSEDSIGNAL
    // Nothing takes the kernel's inputs in this build
    logic unused_kernel;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_kernel = ^{i_theta, i_freq, i_vol_cfg, i_kcoef_i, i_kcoef_q, i_kcoef_sum,
                             i_kcoef_diff, i_psi};

    assign kernel_i = '0;
    assign kernel_q = '0;
    assign o_mean_i = '0;
    assign o_mean_q = '0;
  end

  // SYMBOL SLICES
  for (genvar j = 0; j < SYMBOLS; j++) begin : g_symbol
    bqk_ffe_symbol #(
        .VOLTERRA(VOLTERRA)
    ) u_symbol (
        .i_clk     (i_clk),
        .i_win_a   (span_a[2*j+:WIN]),
        .i_win_b   (span_b[2*j+:WIN]),
        .i_win_s   (span_s[2*j+:WIN]),
        .i_tap_i   (i_tap_i),
        .i_tap_sum (i_tap_sum),
        .i_tap_diff(i_tap_diff),
        .i_tap_p   (i_tap_p),
        .i_k_i     (kernel_i[j]),
        .i_k_q     (kernel_q[j]),
        .o_y_i     (o_y_i[j]),
        .o_y_q     (o_y_q[j])
    );
  end

  // BLOCK FLAGS ALONG THE SLICE PIPELINE
  logic [SLICE_STAGES-2:0] pipe_valid_r;
  logic [SLICE_STAGES-2:0] pipe_apply_r;
  logic [SLICE_STAGES-2:0] pipe_swap_r;
  logic [SLICE_STAGES-2:0] pipe_slip_r;
  logic [SLICE_STAGES-2:0] pipe_p_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
      pipe_apply_r <= '0;
      pipe_swap_r  <= '0;
      pipe_slip_r  <= '0;
      pipe_p_r     <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[SLICE_STAGES-3:0], window_valid} & {(SLICE_STAGES - 1) {!i_soft_rst}};
      pipe_apply_r <= {pipe_apply_r[SLICE_STAGES-3:0], cur_apply_r};
      pipe_swap_r <= {pipe_swap_r[SLICE_STAGES-3:0], i_tap_swap};
      pipe_slip_r <= {pipe_slip_r[SLICE_STAGES-3:0], i_tap_slip};
      pipe_p_r <= {pipe_p_r[SLICE_STAGES-3:0], i_tap_p};
    end
  end

  // OUTPUT FLAGS
  // A swap or slip met on an invalid block waits for the next valid block,
  // because the output unit drops invalid blocks and would lose the flag.
  logic last_valid;
  logic last_swap;
  logic last_slip;
  logic swap_wait_r;
  logic slip_wait_r;

  assign last_valid = pipe_valid_r[SLICE_STAGES-2] && !i_soft_rst;
  assign last_swap  = pipe_swap_r[SLICE_STAGES-2] || swap_wait_r;
  assign last_slip  = pipe_slip_r[SLICE_STAGES-2] || slip_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid     <= 1'b0;
      o_apply     <= 1'b0;
      o_swap      <= 1'b0;
      o_slip      <= 1'b0;
      o_p         <= 1'b0;
      swap_wait_r <= 1'b0;
      slip_wait_r <= 1'b0;
    end else begin
      o_valid     <= last_valid;
      o_apply     <= pipe_apply_r[SLICE_STAGES-2];
      o_swap      <= last_valid && last_swap;
      o_slip      <= last_valid && last_slip;
      o_p         <= pipe_p_r[SLICE_STAGES-2];
      swap_wait_r <= !last_valid && last_swap;
      slip_wait_r <= !last_valid && last_slip;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
    assert (LATENCY == ffe_latency(VOLTERRA))
    else $error("FFE latency differs from the kernel package");
  end

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_valid, o_apply, o_swap, o_slip, o_p}
  ));

  a_swap_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap |-> o_valid);

  a_slip_on_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip |-> o_valid);

  a_valid_needs_input :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, LATENCY
  ) && !$past(
      i_soft_rst, 1
  ));

  a_valid_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_y_i, o_y_q}));
`endif

endmodule
