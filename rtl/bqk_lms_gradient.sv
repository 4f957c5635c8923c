// Sample delay line, gradient sums and tap increments of the LMS engine.
module bqk_lms_gradient
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140,
    parameter int unsigned DEPTH = 11
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    input logic [LANES-1:0][FIELD_W-1:0] i_x_i,  // written every cycle
    input logic [LANES-1:0][FIELD_W-1:0] i_x_q,
    input logic i_valid,  // window stage
    input logic i_apply,
    input logic i_dd_mode,
    input logic i_qam64,
    input logic i_k_bin,
    input logic i_cm,  // 64-QAM block with S = 1
    input logic i_bank,
    input logic [3:0] i_offset,  // 2m + p
    input logic [err_symbols(LANES)-1:0][SOFT_W-1:0] i_e_i,  // one cycle after i_valid
    input logic [err_symbols(LANES)-1:0][SOFT_W-1:0] i_e_q,
    input logic [LMS_FACTOR_W-1:0] i_gain_dd,
    input logic [1:0][1:0][LMS_FACTOR_W-1:0] i_gain_rd,  // by order, then K bin
    input logic [1:0][LMS_FACTOR_W-1:0] i_gain_cm,  // by K bin
    input logic [5:0] i_lead,
    input logic [4:0] i_step_k,
    input logic i_freeze,
    input logic [4:0] i_leak_shift,
    input logic [FFE_TAPS-1:0][TAP_ACC_W-1:0] i_acc_i,
    input logic [FFE_TAPS-1:0][TAP_ACC_W-1:0] i_acc_q,
    input logic i_suppress,
    output logic o_upd_valid,
    output logic o_upd_bank,
    output logic [FFE_TAPS-1:0][TAP_ACC_W-1:0] o_delta_i,
    output logic [FFE_TAPS-1:0][TAP_ACC_W-1:0] o_delta_q,
    output logic o_valid,
    output logic o_apply
);

  localparam int unsigned ERRORS = err_symbols(LANES);
  localparam int unsigned HIST_SAMPLES = FFE_TAPS - 1;
  localparam int unsigned SPAN = LANES + HIST_SAMPLES;
  localparam int unsigned BLOCK_W = 2 * LANES * FIELD_W;
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PRODUCT_W = SOFT_W + FIELD_W + 1;  // two products summed
  localparam int unsigned GRAD_W = PRODUCT_W + $clog2(ERRORS);
  localparam int unsigned FACTOR_W = LMS_FACTOR_W;
  localparam int unsigned SCALED_W = GRAD_W + FACTOR_W + 1;
  localparam int unsigned SUM_W = SCALED_W + 2;
  localparam int unsigned LEAK_W = TAP_ACC_W + 6;
  localparam int unsigned STEP_OFFSET = 17;
  localparam logic [4:0] STEP_RESET = 5'd10;
  localparam int unsigned RD_STEP_K_MIN = 9;
  localparam int unsigned RD_STEP_K_ADD = span_shift(LMS_STEP_SPAN, LANES);
  localparam int unsigned CM_STEP_LESS = 2;

  function automatic logic [TAP_ACC_W-1:0] sat_acc(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (TAP_ACC_W - 1) - 1)) return TAP_ACC_W'(2 ** (TAP_ACC_W - 1) - 1);
    if (value < -$signed(SUM_W'(2 ** (TAP_ACC_W - 1)))) return TAP_ACC_W'(2 ** (TAP_ACC_W - 1));
    return value[TAP_ACC_W-1:0];
  endfunction

  // Sign extension that is also valid for one error symbol
  function automatic logic signed [GRAD_W-1:0] widen(input logic [PRODUCT_W-1:0] value);
    logic signed [GRAD_W-1:0] wide;
    for (int b = 0; b < GRAD_W; b++) begin
      wide[b] = value[(b<PRODUCT_W)?b : PRODUCT_W-1];
    end
    return wide;
  endfunction

  // DELAY LINE
  logic [ ADDR_W-1:0] wr_addr_r;
  logic [ ADDR_W-1:0] rd_addr;
  logic [BLOCK_W-1:0] wr_data;
  logic [BLOCK_W-1:0] rd_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
    end else begin
      wr_addr_r <= (wr_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;
    end
  end

  assign rd_addr = (wr_addr_r == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_r + 1'b1;
  assign wr_data = {i_x_q, i_x_i};

  bqk_ram_1r1w #(
      .WIDTH        (BLOCK_W),
      .DEPTH        (DEPTH),
      .ADDRESS_STAGE(1'b1)
  ) u_delay (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(wr_data),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // WINDOW ACROSS BLOCKS
  // Span index q holds sample n = q - HIST_SAMPLES of the block read out.
  logic [LANES-1:0][FIELD_W-1:0] read_i;
  logic [LANES-1:0][FIELD_W-1:0] read_q;
  logic [SPAN-1:0][FIELD_W-1:0] span_i;
  logic [SPAN-1:0][FIELD_W-1:0] span_q;
  logic [HIST_SAMPLES-1:0][FIELD_W-1:0] hist_i_r;
  logic [HIST_SAMPLES-1:0][FIELD_W-1:0] hist_q_r;

  assign {read_q, read_i} = rd_data;
  assign span_i = {read_i, hist_i_r};
  assign span_q = {read_q, hist_q_r};

  always_ff @(posedge i_clk) begin
    hist_i_r <= span_i[LANES+:HIST_SAMPLES];
    hist_q_r <= span_q[LANES+:HIST_SAMPLES];
  end

  // WINDOW SELECT
  logic [ERRORS-1:0][FFE_TAPS-1:0][FIELD_W-1:0] win_i_r;
  logic [ERRORS-1:0][FFE_TAPS-1:0][FIELD_W-1:0] win_q_r;
  logic                                         win_valid_r;
  logic                                         win_apply_r;
  logic                                         win_dd_r;
  logic                                         win_qam64_r;
  logic                                         win_bin_r;
  logic                                         win_cm_r;
  logic                                         win_bank_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      for (int t = 0; t < FFE_TAPS; t++) begin
        for (int k = 0; k < 14; k++) begin
          if (i_offset == 4'(k)) begin
            win_i_r[i][t] <= span_i[HIST_SAMPLES+14*i-t+k];
            win_q_r[i][t] <= span_q[HIST_SAMPLES+14*i-t+k];
          end
        end
      end
    end
    win_dd_r    <= i_dd_mode;
    win_qam64_r <= i_qam64;
    win_bin_r   <= i_k_bin;
    win_cm_r    <= i_cm;
    win_bank_r  <= i_bank;
  end

  // PRODUCTS
  logic [ERRORS-1:0][FFE_TAPS-1:0][PRODUCT_W-1:0] prod_i_r;
  logic [ERRORS-1:0][FFE_TAPS-1:0][PRODUCT_W-1:0] prod_q_r;
  logic                                           prod_valid_r;
  logic                                           prod_apply_r;
  logic                                           prod_dd_r;
  logic                                           prod_qam64_r;
  logic                                           prod_bin_r;
  logic                                           prod_cm_r;
  logic                                           prod_bank_r;

  logic [ERRORS-1:0][FFE_TAPS-1:0][PRODUCT_W-1:0] prod_i;
  logic [ERRORS-1:0][FFE_TAPS-1:0][PRODUCT_W-1:0] prod_q;

  for (genvar i = 0; i < ERRORS; i++) begin : g_error
    for (genvar t = 0; t < FFE_TAPS; t++) begin : g_tap
      bqk_lms_complex_product #(
          .A_W  (SOFT_W),
          .B_W  (FIELD_W),
          .OUT_W(PRODUCT_W)
      ) u_product (
          .i_a_i (i_e_i[i]),
          .i_a_q (i_e_q[i]),
          .i_b_i (win_i_r[i][t]),
          .i_b_q (win_q_r[i][t]),
          .o_real(prod_i[i][t]),
          .o_imag(prod_q[i][t])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    prod_i_r <= prod_i;
    prod_q_r <= prod_q;
    prod_dd_r    <= win_dd_r;
    prod_qam64_r <= win_qam64_r;
    prod_bin_r   <= win_bin_r;
    prod_cm_r    <= win_cm_r;
    prod_bank_r  <= win_bank_r;
  end

  // SUM OVER ERROR SYMBOLS
  logic [FFE_TAPS-1:0][GRAD_W-1:0] grad_i_r;
  logic [FFE_TAPS-1:0][GRAD_W-1:0] grad_q_r;
  logic                            grad_valid_r;
  logic                            grad_apply_r;
  logic                            grad_bank_r;
  logic                            grad_dd_r;
  logic                            grad_cm_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      logic signed [GRAD_W-1:0] sum_i;
      logic signed [GRAD_W-1:0] sum_q;
      sum_i = '0;
      sum_q = '0;
      for (int i = 0; i < ERRORS; i++) begin
        sum_i = sum_i + widen(prod_i_r[i][t]);
        sum_q = sum_q + widen(prod_q_r[i][t]);
      end
      grad_i_r[t] <= sum_i;
      grad_q_r[t] <= sum_q;
    end
    grad_bank_r <= prod_bank_r;
    grad_dd_r   <= prod_dd_r;
    grad_cm_r   <= prod_cm_r;
  end

  // NORMALIZATION
  logic [4:0] step_k_r;
  logic [FFE_TAPS-1:0][SCALED_W-1:0] scaled_i_r;
  logic [FFE_TAPS-1:0][SCALED_W-1:0] scaled_q_r;
  logic [5:0] shift_r;
  logic scaled_valid_r;
  logic scaled_apply_r;
  logic scaled_bank_r;
  logic [FACTOR_W-1:0] gain_r;
  logic [5:0] lead_r;
  logic [4:0] step_k_clamped;
  logic [4:0] step_k;

  // Gain of the block's mode, selected with the sum stage to keep the
  // multiplexer out of the multiply. The power unit is one stage shorter to
  // match, so the gain and L still come from the same P.
  always_ff @(posedge i_clk) begin
    if (!prod_dd_r && prod_cm_r) begin
      gain_r <= i_gain_cm[prod_bin_r];
    end else if (!prod_dd_r) begin
      gain_r <= i_gain_rd[prod_qam64_r][prod_bin_r];
    end else begin
      gain_r <= i_gain_dd;
    end
    lead_r <= i_lead;
  end

  // Settings load one stage ahead, so the tagged block already sees them
  always_comb begin
    if (i_step_k < 5'(STEP_K_MIN)) begin
      step_k_clamped = 5'(STEP_K_MIN);
    end else if (i_step_k > 5'(STEP_K_MAX)) begin
      step_k_clamped = 5'(STEP_K_MAX);
    end else begin
      step_k_clamped = i_step_k;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_k_r <= STEP_RESET;
    end else if (prod_apply_r) begin
      step_k_r <= step_k_clamped;
    end
  end

  // RD blocks take at most the step of RD_STEP_K_MIN, less below 140 lanes,
  // and constant-modulus blocks four times the RD step
  assign step_k = grad_dd_r ? step_k_r
      : ((step_k_r < 5'(RD_STEP_K_MIN)) ? 5'(RD_STEP_K_MIN) : step_k_r) + 5'(RD_STEP_K_ADD)
      - (grad_cm_r ? 5'(CM_STEP_LESS) : 5'd0);

  logic [FFE_TAPS-1:0][SCALED_W-1:0] scaled_i;
  logic [FFE_TAPS-1:0][SCALED_W-1:0] scaled_q;

  for (genvar t = 0; t < FFE_TAPS; t++) begin : g_scale
    bqk_lms_product #(
        .A_W     (GRAD_W),
        .B_W     (FACTOR_W + 1),
        .OUT_W   (SCALED_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_scaled_i (
        .i_a      (grad_i_r[t]),
        .i_b      ({1'b0, gain_r}),
        .o_product(scaled_i[t])
    );

    bqk_lms_product #(
        .A_W     (GRAD_W),
        .B_W     (FACTOR_W + 1),
        .OUT_W   (SCALED_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_scaled_q (
        .i_a      (grad_q_r[t]),
        .i_b      ({1'b0, gain_r}),
        .o_product(scaled_q[t])
    );
  end

  always_ff @(posedge i_clk) begin
    scaled_i_r    <= scaled_i;
    scaled_q_r    <= scaled_q;
    shift_r       <= lead_r + 6'(step_k) - 6'(STEP_OFFSET);
    scaled_bank_r <= grad_bank_r;
  end

  // STEP, LEAKAGE AND SATURATION
  logic freeze_r;
  logic [4:0] leak_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r     <= 1'b0;
      leak_shift_r <= '0;
    end else if (grad_apply_r) begin
      freeze_r     <= i_freeze;
      leak_shift_r <= i_leak_shift;
    end
  end

  // Both roundings add the bit below the cut as a carry, so the stage
  // has one carry-propagate add after the shifters.
  function automatic logic [TAP_ACC_W-1:0] increment(
      input logic [SCALED_W-1:0] scaled, input logic [5:0] shift, input logic [TAP_ACC_W-1:0] acc,
      input logic [4:0] leak_shift);
    logic signed [SUM_W-1:0] step;
    logic signed [SUM_W-1:0] leak;
    logic signed [LEAK_W-1:0] acc_wide;
    logic step_round;
    logic leak_round;
    acc_wide = LEAK_W'($signed(acc));
    step = SUM_W'($signed(scaled) >>> shift);
    step_round = 1'(scaled >> (shift - 6'd1));
    if (leak_shift == 5'd0) begin
      leak = '0;
      leak_round = 1'b0;
    end else begin
      leak = SUM_W'(acc_wide >>> leak_shift);
      leak_round = 1'(acc_wide >> (leak_shift - 5'd1));
    end
    return sat_acc(step + SUM_W'(step_round) - leak - SUM_W'(leak_round));
  endfunction

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      o_delta_i[t] <= increment(scaled_i_r[t], shift_r, i_acc_i[t], leak_shift_r);
      o_delta_q[t] <= increment(scaled_q_r[t], shift_r, i_acc_q[t], leak_shift_r);
    end
    o_upd_bank <= scaled_bank_r;
  end

  // BLOCK VALID AND TAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      win_valid_r    <= 1'b0;
      prod_valid_r   <= 1'b0;
      grad_valid_r   <= 1'b0;
      scaled_valid_r <= 1'b0;
      o_valid        <= 1'b0;
      o_upd_valid    <= 1'b0;
    end else begin
      win_valid_r    <= i_valid;
      prod_valid_r   <= win_valid_r;
      grad_valid_r   <= prod_valid_r;
      scaled_valid_r <= grad_valid_r;
      o_valid        <= scaled_valid_r;
      o_upd_valid    <= scaled_valid_r && !freeze_r && !i_suppress;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_apply_r    <= 1'b0;
      prod_apply_r   <= 1'b0;
      grad_apply_r   <= 1'b0;
      scaled_apply_r <= 1'b0;
      o_apply        <= 1'b0;
    end else begin
      win_apply_r    <= i_apply;
      prod_apply_r   <= win_apply_r;
      grad_apply_r   <= prod_apply_r;
      scaled_apply_r <= grad_apply_r;
      o_apply        <= scaled_apply_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("delay line needs at least two entries");
  end

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scaled_valid_r |-> (shift_r >= 6'd4 && shift_r < 6'(SCALED_W)));

  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_offset <= 4'd13);

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_k_r >= 5'(STEP_K_MIN) && step_k_r <= 5'(STEP_K_MAX));

  a_rd_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !grad_dd_r && !grad_cm_r |-> step_k >= 5'(RD_STEP_K_MIN + RD_STEP_K_ADD)
      && step_k <= 5'(STEP_K_MAX + RD_STEP_K_ADD));

  a_update_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_upd_valid, o_valid, o_apply}
  ));
`endif

endmodule
