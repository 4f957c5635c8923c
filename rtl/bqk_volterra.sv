// Second-order Volterra kernel of the FFE window, rotated by the NCO phase of each centre sample.
module bqk_volterra
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_soft_rst,
    input  logic                                            i_valid,
    input  logic                                            i_apply,
    input  volterra_cfg_t                                   i_cfg,
    input  logic          [       THETA_W-1:0]              i_theta,
    input  logic          [        FREQ_W-1:0]              i_freq,
    input  logic          [LANES+FFE_TAPS-2:0][FIELD_W-1:0] i_span_i,      // cycle c + 2
    input  logic          [LANES+FFE_TAPS-2:0][FIELD_W-1:0] i_span_q,
    input  logic          [LANES+FFE_TAPS-2:0][  FIELD_W:0] i_span_sum,    // a + b
    input  logic          [         LANES-1:0][  FIELD_W:0] i_diff,        // a - b of the block
    input  logic                                            i_p,
    input  logic          [       V_TERMS-1:0][KCOEF_W-1:0] i_kcoef_i,
    input  logic          [       V_TERMS-1:0][KCOEF_W-1:0] i_kcoef_q,
    input  logic          [       V_TERMS-1:0][  KCOEF_W:0] i_kcoef_sum,
    input  logic          [       V_TERMS-1:0][  KCOEF_W:0] i_kcoef_diff,
    input  logic          [         PSI_W-1:0]              i_psi,
    output logic          [symbols(LANES)-1:0][    K_W-1:0] o_k_i,         // cycle c + 9
    output logic          [symbols(LANES)-1:0][    K_W-1:0] o_k_q,
    output logic          [        V_LAGS-1:0][ MEAN_W-1:0] o_mean_i,      // cycle c + 3
    output logic          [        V_LAGS-1:0][ MEAN_W-1:0] o_mean_q
);

  // GEOMETRY
  // Product position q holds the lag products of sample q - LOOK_BACK, where
  // LOOK_BACK samples of the previous block come from the product history.
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned HIST_SAMPLES = FFE_TAPS - 1;
  localparam int unsigned LOOK_BACK = V_CENTRE_TAP + V_HALF;
  localparam int unsigned POSITIONS = LANES + 2 * V_HALF;
  localparam int unsigned COMPLEX_LAGS = V_LAGS - 1;

  // WIDTHS
  localparam int unsigned CENTRE_W = LAG_W + 2;
  localparam int unsigned CENTRED_W = CENTRE_W - TERM_SHIFT;
  localparam logic signed [CENTRED_W-1:0] TERM_MAX = CENTRED_W'((1 << (TERM_W - 1)) - 1);
  localparam logic signed [CENTRED_W-1:0] TERM_MIN = -CENTRED_W'(1 << (TERM_W - 1));
  localparam int unsigned MEAN_ROUND_SHIFT = MEAN_ACC_W - MEAN_W;
  localparam logic signed [MEAN_ACC_W-1:0] MEAN_HALF = MEAN_ACC_W'(1) <<< (MEAN_ROUND_SHIFT - 1);
  localparam logic [THETA_W-1:0] PHASE_HALF = THETA_W'(1) << ROT_ROUND_BIT;
  localparam int unsigned FACTOR_DIGITS = $clog2(LANES) + 2;
  localparam int unsigned ENABLE_STAGES = 8;  // cycle c to the rotated output stage

  // The value already holds the rounding half, which rides in the offset.
  function automatic logic [TERM_W-1:0] centre(input logic signed [CENTRE_W-1:0] value);
    logic signed [CENTRED_W-1:0] shifted;
    shifted = CENTRED_W'(value >>> TERM_SHIFT);
    if (shifted > TERM_MAX) begin
      return TERM_W'(TERM_MAX);
    end
    if (shifted < TERM_MIN) begin
      return TERM_W'(TERM_MIN);
    end
    return TERM_W'(shifted);
  endfunction

  // Three rows to two, bit by bit.
  function automatic logic [1:0][THETA_W-1:0] compress(
      input logic [THETA_W-1:0] x, input logic [THETA_W-1:0] y, input logic [THETA_W-1:0] z);
    return {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
  endfunction

  // Word times a constant as signed-digit rows in carry-save form.
  function automatic logic [1:0][THETA_W-1:0] times_factor(input logic [FREQ_W-1:0] word,
                                                           input int unsigned factor);
    logic        [        1:0][THETA_W-1:0] rows;
    logic        [THETA_W-1:0]              term;
    logic        [THETA_W-1:0]              negatives;
    logic                                   active;
    int unsigned                            rest;
    rows      = '0;
    negatives = '0;
    rest      = factor;
    for (int digit = 0; digit <= FACTOR_DIGITS; digit++) begin
      active = 1'b1;
      if (digit == FACTOR_DIGITS) begin
        term = negatives;
      end else if (rest[1:0] == 2'b11) begin
        term      = ~(THETA_W'(word) << digit);
        negatives = negatives + 1'b1;
        rest      = rest + 1;
      end else if (rest[1:0] == 2'b01) begin
        term = THETA_W'(word) << digit;
        rest = rest - 1;
      end else begin
        term   = '0;
        active = 1'b0;
      end
      if (active) begin
        rows = compress(rows[0], rows[1], term);
      end
      rest = rest >> 1;
    end
    return rows;
  endfunction

  // LAG PRODUCTS, ONE PER SAMPLE OF THE BLOCK
  logic [LANES-1:0][     LAG_W-1:0]            square_a;
  logic [LANES-1:0][     LAG_W-1:0]            square_b;
  logic [LANES-1:0][COMPLEX_LAGS:1][LAG_W-1:0] first;
  logic [LANES-1:0][COMPLEX_LAGS:1][LAG_W-1:0] second;
  logic [LANES-1:0][COMPLEX_LAGS:1][LAG_W-1:0] third;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lag
    logic [V_LAGS-1:0][FIELD_W-1:0] lag_a;
    logic [V_LAGS-1:0][FIELD_W-1:0] lag_b;
    logic [V_LAGS-1:0][  FIELD_W:0] lag_sum;

    for (genvar d = 0; d < V_LAGS; d++) begin : g_sample
      assign lag_a[d]   = i_span_i[HIST_SAMPLES+lane-d];
      assign lag_b[d]   = i_span_q[HIST_SAMPLES+lane-d];
      assign lag_sum[d] = i_span_sum[HIST_SAMPLES+lane-d];
    end

    bqk_volterra_lag u_lag (
        .i_clk     (i_clk),
        .i_a       (lag_a),
        .i_b       (lag_b),
        .i_sum     (lag_sum),
        .i_diff    (i_diff[lane]),
        .o_square_a(square_a[lane]),
        .o_square_b(square_b[lane]),
        .o_first   (first[lane]),
        .o_second  (second[lane]),
        .o_third   (third[lane])
    );
  end

  // PRODUCT HISTORY
  logic [LOOK_BACK-1:0][     LAG_W-1:0]            hist_square_a_r;
  logic [LOOK_BACK-1:0][     LAG_W-1:0]            hist_square_b_r;
  logic [LOOK_BACK-1:0][COMPLEX_LAGS:1][LAG_W-1:0] hist_first_r;
  logic [LOOK_BACK-1:0][COMPLEX_LAGS:1][LAG_W-1:0] hist_second_r;
  logic [LOOK_BACK-1:0][COMPLEX_LAGS:1][LAG_W-1:0] hist_third_r;

  always_ff @(posedge i_clk) begin
    hist_square_a_r <= square_a[LANES-LOOK_BACK+:LOOK_BACK];
    hist_square_b_r <= square_b[LANES-LOOK_BACK+:LOOK_BACK];
    hist_first_r    <= first[LANES-LOOK_BACK+:LOOK_BACK];
    hist_second_r   <= second[LANES-LOOK_BACK+:LOOK_BACK];
    hist_third_r    <= third[LANES-LOOK_BACK+:LOOK_BACK];
  end

  // MEAN SUMS
  localparam int unsigned SUM_W = MEAN_SUM_W;

  logic [V_LAGS-1:0][SUM_W-1:0] mean_sum_re_r;
  logic [V_LAGS-1:0][SUM_W-1:0] mean_sum_im_r;

  always_ff @(posedge i_clk) begin
    logic signed [SUM_W-1:0] power;
    power = '0;
    for (int k = 0; k < MEAN_LANES; k++) begin
      power = power + SUM_W'($signed(square_a[mean_lane(k)])) +
          SUM_W'($signed(square_b[mean_lane(k)]));
    end
    mean_sum_re_r[0] <= power;
    mean_sum_im_r[0] <= '0;
    for (int d = 1; d < V_LAGS; d++) begin
      logic signed [SUM_W-1:0] sum_re;
      logic signed [SUM_W-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int k = 0; k < MEAN_LANES; k++) begin
        sum_re = sum_re + SUM_W'($signed(first[mean_lane(k)][d])) -
            SUM_W'($signed(third[mean_lane(k)][d]));
        sum_im = sum_im + SUM_W'($signed(first[mean_lane(k)][d])) -
            SUM_W'($signed(second[mean_lane(k)][d]));
      end
      mean_sum_re_r[d] <= sum_re;
      mean_sum_im_r[d] <= sum_im;
    end
  end

  // COUNTED BLOCKS
  // A block counts when it was valid and no reset came in its cycle or the
  // four after it, the last of which loads the running means.
  logic                         in_reset;
  logic [MEAN_COUNT_CYCLES-1:0] count_r;

  assign in_reset = !i_rst_n || i_soft_rst;

  always_ff @(posedge i_clk) begin
    if (in_reset) begin
      count_r <= '0;
    end else begin
      count_r <= {count_r[MEAN_COUNT_CYCLES-2:0], i_valid};
    end
  end

  // RUNNING MEANS
  logic                              mean_empty_r;
  logic [V_LAGS-1:0][MEAN_ACC_W-1:0] mean_acc_re_r;
  logic [V_LAGS-1:0][MEAN_ACC_W-1:0] mean_acc_im_r;

  // The rounded decay (M + 2^5) >> 6 is (M >> 6) + M[5], so the update is
  // three rows and a carry-in, M + ~(M >> 6) + S + 1 - M[5], with one carry
  // chain in the stage.
  function automatic logic [MEAN_ACC_W-1:0] mean_step(input logic signed [MEAN_ACC_W-1:0] acc,
                                                      input logic signed [SUM_W-1:0] sum,
                                                      input logic empty);
    logic [MEAN_ACC_W-1:0] wide_sum;
    logic [MEAN_ACC_W-1:0] decay;
    logic [MEAN_ACC_W-1:0] carry_in;
    wide_sum = MEAN_ACC_W'(sum);
    decay    = acc >>> MEAN_SHIFT;
    carry_in = MEAN_ACC_W'(!acc[MEAN_SHIFT-1]);
    if (empty) begin
      return wide_sum << MEAN_SHIFT;
    end
    return acc + ~decay + wide_sum + carry_in;
  endfunction

  always_ff @(posedge i_clk) begin
    if (in_reset) begin
      mean_empty_r  <= 1'b1;
      mean_acc_re_r <= '0;
      mean_acc_im_r <= '0;
    end else if (count_r[MEAN_COUNT_CYCLES-1]) begin
      mean_empty_r <= 1'b0;
      for (int d = 0; d < V_LAGS; d++) begin
        mean_acc_re_r[d] <= mean_step(mean_acc_re_r[d], mean_sum_re_r[d], mean_empty_r);
        mean_acc_im_r[d] <= mean_step(mean_acc_im_r[d], mean_sum_im_r[d], mean_empty_r);
      end
    end
  end

  // MEANS IN USE
  // The block's means leave on o_mean. Each group of positions takes its own
  // copy of the centring offset 2^4 - mu, because one register would reach
  // every centring add through a deep buffer tree. The keep attribute stops
  // synthesis from joining the equal copies.
  localparam int unsigned MEAN_GROUP = 6;  // positions per offset copy
  localparam int unsigned MEAN_COPIES = (POSITIONS + MEAN_GROUP - 1) / MEAN_GROUP;
  localparam int unsigned OFFSET_W = MEAN_W + 1;
  localparam logic signed [OFFSET_W-1:0] TERM_HALF = OFFSET_W'(1) <<< (TERM_SHIFT - 1);

  logic [V_LAGS-1:0][  MEAN_W-1:0] mean_re;
  logic [V_LAGS-1:0][  MEAN_W-1:0] mean_im;
  logic [V_LAGS-1:0][OFFSET_W-1:0] offset_re;
  logic [V_LAGS-1:1][OFFSET_W-1:0] offset_im;
  logic [V_LAGS-1:0][  MEAN_W-1:0] mean_re_r;
  logic [V_LAGS-1:0][  MEAN_W-1:0] mean_im_r;

  always_comb begin
    for (int d = 0; d < V_LAGS; d++) begin
      mean_re[d]   = MEAN_W'(($signed(mean_acc_re_r[d]) + MEAN_HALF) >>> MEAN_ROUND_SHIFT);
      mean_im[d]   = MEAN_W'(($signed(mean_acc_im_r[d]) + MEAN_HALF) >>> MEAN_ROUND_SHIFT);
      offset_re[d] = TERM_HALF - OFFSET_W'($signed(mean_re[d]));
    end
    for (int d = 1; d < V_LAGS; d++) begin
      offset_im[d] = TERM_HALF - OFFSET_W'($signed(mean_im[d]));
    end
  end

  always_ff @(posedge i_clk) begin
    mean_re_r <= mean_re;
    mean_im_r <= mean_im;
  end

  assign o_mean_i = mean_re_r;
  assign o_mean_q = mean_im_r;

  logic [MEAN_COPIES-1:0][V_LAGS-1:0][OFFSET_W-1:0] group_offset_re;
  logic [MEAN_COPIES-1:0][V_LAGS-1:1][OFFSET_W-1:0] group_offset_im;

  for (genvar group = 0; group < MEAN_COPIES; group++) begin : g_offset
    (* keep *)logic [V_LAGS-1:0][OFFSET_W-1:0] offset_re_r;
    (* keep *)logic [V_LAGS-1:1][OFFSET_W-1:0] offset_im_r;

    always_ff @(posedge i_clk) begin
      offset_re_r <= offset_re;
      offset_im_r <= offset_im;
    end

    assign group_offset_re[group] = offset_re_r;
    assign group_offset_im[group] = offset_im_r;
  end

  // CENTRED TERMS AND THEIR PRE-ADDS
  // The first positions serve only the short lags, and the real lag has no
  // imaginary part, so synthesis trims the terms that no slice selects.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [POSITIONS-1:0][TERM_W-1:0] real_r;
  logic [POSITIONS-1:0][COMPLEX_LAGS:1][TERM_W-1:0] term_re_r;
  logic [POSITIONS-1:0][COMPLEX_LAGS:1][TERM_W-1:0] term_im_r;
  logic [POSITIONS-1:0][COMPLEX_LAGS:1][TERM_W:0] term_sum_r;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar position = 0; position < POSITIONS; position++) begin : g_centre
    localparam int unsigned GROUP = position / MEAN_GROUP;

    logic [LAG_W-1:0] power_a;
    logic [LAG_W-1:0] power_b;
    logic [COMPLEX_LAGS:1][LAG_W-1:0] product_first;
    logic [COMPLEX_LAGS:1][LAG_W-1:0] product_second;
    logic [COMPLEX_LAGS:1][LAG_W-1:0] product_third;

    if (position < LOOK_BACK) begin : g_history
      assign power_a        = hist_square_a_r[position];
      assign power_b        = hist_square_b_r[position];
      assign product_first  = hist_first_r[position];
      assign product_second = hist_second_r[position];
      assign product_third  = hist_third_r[position];
    end else begin : g_block
      assign power_a        = square_a[position-LOOK_BACK];
      assign power_b        = square_b[position-LOOK_BACK];
      assign product_first  = first[position-LOOK_BACK];
      assign product_second = second[position-LOOK_BACK];
      assign product_third  = third[position-LOOK_BACK];
    end

    // Each part is three rows and one carry chain: product, negated product
    // and offset.
    logic signed [CENTRE_W-1:0] power_value;
    logic signed [CENTRE_W-1:0] value_re    [1:COMPLEX_LAGS];
    logic signed [CENTRE_W-1:0] value_im    [1:COMPLEX_LAGS];
    logic        [  TERM_W-1:0] centred_re  [1:COMPLEX_LAGS];
    logic        [  TERM_W-1:0] centred_im  [1:COMPLEX_LAGS];

    always_comb begin
      power_value = CENTRE_W'($signed(power_a)) + CENTRE_W'($signed(power_b)) +
          CENTRE_W'($signed(group_offset_re[GROUP][0]));
      for (int d = 1; d < V_LAGS; d++) begin
        value_re[d] = CENTRE_W'($signed(product_first[d])) - CENTRE_W'($signed(product_third[d])) +
            CENTRE_W'($signed(group_offset_re[GROUP][d]));
        value_im[d] = CENTRE_W'($signed(product_first[d])) - CENTRE_W'($signed(product_second[d])) +
            CENTRE_W'($signed(group_offset_im[GROUP][d]));
        centred_re[d] = centre(value_re[d]);
        centred_im[d] = centre(value_im[d]);
      end
    end

    always_ff @(posedge i_clk) begin
      real_r[position] <= centre(power_value);
      for (int d = 1; d < V_LAGS; d++) begin
        term_re_r[position][d] <= centred_re[d];
        term_im_r[position][d] <= centred_im[d];
        term_sum_r[position][d] <= (TERM_W + 1)'($signed(
            centred_re[d]
        )) + (TERM_W + 1)'($signed(
            centred_im[d]
        ));
      end
    end
  end

  // PHASE OF EACH CENTRE SAMPLE
  // Symbols 0 to 5 take their centre from the previous slot in both window
  // phases, so the slot choice is fixed per symbol, and p = 1 adds one F.
  logic [THETA_W-1:0] theta_r;
  logic [ FREQ_W-1:0] freq_r;
  logic [THETA_W-1:0] theta_prev_r;
  logic [ FREQ_W-1:0] freq_prev_r;
  logic [ FREQ_W-1:0] step_r;
  logic [ FREQ_W-1:0] step_prev_r;

  always_ff @(posedge i_clk) begin
    theta_r      <= i_theta;
    freq_r       <= i_freq;
    theta_prev_r <= theta_r;
    freq_prev_r  <= freq_r;
    step_r       <= freq_r;
    step_prev_r  <= freq_prev_r;
  end

  logic [SYMBOLS-1:0][    THETA_W-1:0] base_r;
  logic [SYMBOLS-1:0][ROT_PHASE_W-1:0] phase_r;

  for (genvar j = 0; j < SYMBOLS; j++) begin : g_phase
    localparam bit PREVIOUS = 2 * j + 1 < V_CENTRE_TAP;
    localparam int unsigned FACTOR = PREVIOUS ? LANES + 2 * j - V_CENTRE_TAP : 2 * j - V_CENTRE_TAP;

    logic [            1:0][THETA_W-1:0] lane_rows;
    logic [            1:0][THETA_W-1:0] base_rows;
    logic [            1:0][THETA_W-1:0] even_rows;
    logic [            1:0][THETA_W-1:0] step_rows;
    logic [            1:0][THETA_W-1:0] odd_rows;
    logic [ROT_PHASE_W-1:0]              phase_even;
    logic [ROT_PHASE_W-1:0]              phase_odd;

    assign lane_rows = times_factor(PREVIOUS ? freq_prev_r : freq_r, FACTOR);
    assign base_rows = compress(PREVIOUS ? theta_prev_r : theta_r, lane_rows[0], lane_rows[1]);

    always_ff @(posedge i_clk) begin
      base_r[j] <= base_rows[0] + base_rows[1];
    end

    // Both window phases are formed and the late p only selects, because p
    // reaches every slice from the tap bank in the same cycle.
    assign even_rows  = compress(base_r[j], i_psi, PHASE_HALF);
    assign step_rows  = compress(base_r[j], PREVIOUS ? step_prev_r : step_r, i_psi);
    assign odd_rows   = compress(step_rows[0], step_rows[1], PHASE_HALF);
    assign phase_even = ROT_PHASE_W'((even_rows[0] + even_rows[1]) >> (THETA_W - ROT_PHASE_W));
    assign phase_odd  = ROT_PHASE_W'((odd_rows[0] + odd_rows[1]) >> (THETA_W - ROT_PHASE_W));

    always_ff @(posedge i_clk) begin
      phase_r[j] <= i_p ? phase_odd : phase_even;
    end
  end

  // KERNEL ENABLE
  logic                     enable_r;
  logic                     block_enable;
  logic [ENABLE_STAGES-1:0] enable_line_r;

  assign block_enable = i_apply ? i_cfg.enable : enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= KENABLE_RESET;
    end else begin
      enable_r <= block_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    enable_line_r <= {enable_line_r[ENABLE_STAGES-2:0], block_enable};
  end

  // The step and freeze belong to the gradient, and the oldest samples of
  // the window lie beyond the kernel's reach.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_inputs = ^{i_cfg.freeze, i_cfg.step, i_kcoef_q[V_TERMS-1:V_MEM],
                           i_kcoef_sum[V_MEM-1:0], i_kcoef_diff[V_MEM-1:0],
                           i_span_i[HIST_SAMPLES-V_LAGS:0],
                           i_span_q[HIST_SAMPLES-V_LAGS:0], i_span_sum[HIST_SAMPLES-V_LAGS:0]};

  // COEFFICIENTS, DELAYED TO THE PRODUCT STAGE
  // The real terms take g and k, the complex terms g and the pre-adds.
  logic [    V_TERMS-1:0][KCOEF_W-1:0] kcoef_i_r   [2];
  logic [      V_MEM-1:0][KCOEF_W-1:0] kcoef_q_r   [2];
  logic [V_TERMS-1:V_MEM][  KCOEF_W:0] kcoef_sum_r [2];
  logic [V_TERMS-1:V_MEM][  KCOEF_W:0] kcoef_diff_r[2];

  always_ff @(posedge i_clk) begin
    kcoef_i_r[0]    <= i_kcoef_i;
    kcoef_q_r[0]    <= i_kcoef_q[V_MEM-1:0];
    kcoef_sum_r[0]  <= i_kcoef_sum[V_TERMS-1:V_MEM];
    kcoef_diff_r[0] <= i_kcoef_diff[V_TERMS-1:V_MEM];
    kcoef_i_r[1]    <= kcoef_i_r[0];
    kcoef_q_r[1]    <= kcoef_q_r[0];
    kcoef_sum_r[1]  <= kcoef_sum_r[0];
    kcoef_diff_r[1] <= kcoef_diff_r[0];
  end

  // SYMBOL SLICES
  for (genvar j = 0; j < SYMBOLS; j++) begin : g_symbol
    logic [      V_MEM-1:0][1:0][TERM_W-1:0] slice_real;
    logic [V_TERMS-1:V_MEM][1:0][TERM_W-1:0] slice_re;
    logic [V_TERMS-1:V_MEM][1:0][TERM_W-1:0] slice_im;
    logic [V_TERMS-1:V_MEM][1:0][  TERM_W:0] slice_sum;

    // Term (a, b) is the lag b - a product of sample c + b, at position
    // 2j + p + V_HALF + b.
    for (genvar n = 0; n < V_TERMS; n++) begin : g_term
      for (genvar p = 0; p < 2; p++) begin : g_window
        localparam int unsigned POSITION = 2 * j + p + V_HALF + term_b(n);
        localparam int unsigned LAG = term_lag(n);
        if (LAG == 0) begin : g_real
          assign slice_real[n][p] = real_r[POSITION];
        end else begin : g_complex
          assign slice_re[n][p]  = term_re_r[POSITION][LAG];
          assign slice_im[n][p]  = term_im_r[POSITION][LAG];
          assign slice_sum[n][p] = term_sum_r[POSITION][LAG];
        end
      end
    end

    bqk_volterra_symbol u_symbol (
        .i_clk       (i_clk),
        .i_p         (i_p),
        .i_phase     (phase_r[j]),
        .i_real      (slice_real),
        .i_term_re   (slice_re),
        .i_term_im   (slice_im),
        .i_term_sum  (slice_sum),
        .i_kcoef_i   (kcoef_i_r[1]),
        .i_kcoef_q   (kcoef_q_r[1]),
        .i_kcoef_sum (kcoef_sum_r[1]),
        .i_kcoef_diff(kcoef_diff_r[1]),
        .i_enable    (enable_line_r[ENABLE_STAGES-1]),
        .o_k_i       (o_k_i[j]),
        .o_k_q       (o_k_q[j])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES % 14 == 0)
    else $error("LANES must be a multiple of 14");
    assert (LANES >= LOOK_BACK && LANES > mean_lane(MEAN_LANES - 1))
    else $error("the product history and the mean lanes need one whole block");
  end

  // Slot valid along the kernel path, for the checks only.
  localparam int unsigned WINDOW_BLOCKS = (HIST_SAMPLES + LANES - 1) / LANES + 1;
  localparam int unsigned OUTPUT_STAGE = 8;
  localparam int unsigned CHECK_STAGES = OUTPUT_STAGE + WINDOW_BLOCKS;

  logic [CHECK_STAGES-1:0] slot_valid_r;

  always_ff @(posedge i_clk) begin
    if (in_reset) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= {slot_valid_r[CHECK_STAGES-2:0], i_valid};
    end
  end

  a_mean_real_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mean_acc_im_r[0] == '0)
  else $error("lag 0 mean has an imaginary part");

  a_means_clear :
  assert property (@(posedge i_clk) in_reset |=> mean_empty_r && mean_acc_re_r == '0 &&
                   mean_acc_im_r == '0)
  else $error("running means not cleared by a reset");

  a_count_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[MEAN_COUNT_CYCLES-1] |-> $past(
      i_valid, MEAN_COUNT_CYCLES
  ))
  else $error("a block counted into the means without its valid");

  a_means_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {mean_empty_r, mean_acc_re_r, mean_acc_im_r, enable_r}
  ))
  else $error("kernel state unknown");

  a_enable_with_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply && $past(
      i_rst_n
  ) |-> block_enable == enable_r)
  else $error("kernel enable changed without the tag");

  // A block whose whole window was valid leaves with a known output.
  a_output_known :
  assert property (@(posedge i_clk) disable iff (in_reset) slot_valid_r[OUTPUT_STAGE+:WINDOW_BLOCKS] == '1
                   |-> !$isunknown(
      {o_k_i, o_k_q}
  ))
  else $error("kernel output unknown for a valid block");
`endif

endmodule
