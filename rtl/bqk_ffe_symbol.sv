// One output symbol of the FFE: window select, three-multiply taps, sums and rounding.
module bqk_ffe_symbol
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter bit VOLTERRA = 1'b0
) (
    input  logic                             i_clk,
    input  logic [  FFE_TAPS:0][FIELD_W-1:0] i_win_a,     // window, oldest first
    input  logic [  FFE_TAPS:0][FIELD_W-1:0] i_win_b,
    input  logic [  FFE_TAPS:0][  FIELD_W:0] i_win_s,     // a + b
    input  logic [FFE_TAPS-1:0][  TAP_W-1:0] i_tap_i,
    input  logic [FFE_TAPS-1:0][    TAP_W:0] i_tap_sum,   // c + d
    input  logic [FFE_TAPS-1:0][    TAP_W:0] i_tap_diff,  // d - c
    input  logic                             i_tap_p,
    input  logic [     K_W-1:0]              i_k_i,       // rotated kernel, cycle c + 9
    input  logic [     K_W-1:0]              i_k_q,
    output logic [  SOFT_W-1:0]              o_y_i,
    output logic [  SOFT_W-1:0]              o_y_q
);

  // WIDTHS
  localparam int unsigned PRESUM_W = FIELD_W + 1;
  localparam int unsigned PROD_W = TAP_W + PRESUM_W;
  localparam int unsigned GROUP_TERMS = 4;
  localparam int unsigned GROUPS = (FFE_TAPS + GROUP_TERMS - 1) / GROUP_TERMS;
  localparam int unsigned GROUP_W = PROD_W + $clog2(GROUP_TERMS);
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_GROUPS = (GROUPS + HALVES - 1) / HALVES;
  localparam int unsigned HALF_W = GROUP_W + $clog2(HALF_GROUPS);
  localparam int unsigned SUM_W = PROD_W + $clog2(FFE_TAPS);
  localparam int unsigned COMB_W = SUM_W + 1;
  localparam int unsigned SHIFTED_W = COMB_W - TAP_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (TAP_FRAC - 1);
  localparam logic signed [SHIFTED_W-1:0] SOFT_MAX = SHIFTED_W'((1 << (SOFT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] SOFT_MIN = -SHIFTED_W'(1 << (SOFT_W - 1));

  function automatic logic [SOFT_W-1:0] round_sat(input logic signed [COMB_W-1:0] value);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(value >>> TAP_FRAC);
    if (shifted > SOFT_MAX) begin
      return SOFT_W'(SOFT_MAX);
    end
    if (shifted < SOFT_MIN) begin
      return SOFT_W'(SOFT_MIN);
    end
    return SOFT_W'(shifted);
  endfunction

  // WINDOW SELECT
  logic [FFE_TAPS-1:0][ FIELD_W-1:0] sel_a;
  logic [FFE_TAPS-1:0][ FIELD_W-1:0] sel_b;
  logic [FFE_TAPS-1:0][PRESUM_W-1:0] sel_s;

  always_comb begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      sel_a[t] = i_tap_p ? i_win_a[FFE_TAPS-t] : i_win_a[FFE_TAPS-1-t];
      sel_b[t] = i_tap_p ? i_win_b[FFE_TAPS-t] : i_win_b[FFE_TAPS-1-t];
      sel_s[t] = i_tap_p ? i_win_s[FFE_TAPS-t] : i_win_s[FFE_TAPS-1-t];
    end
  end

  // PRODUCTS
  logic signed [PROD_W-1:0] prod_cs_r[FFE_TAPS];  // c (a + b)
  logic signed [PROD_W-1:0] prod_ea_r[FFE_TAPS];  // (d - c) a
  logic signed [PROD_W-1:0] prod_fb_r[FFE_TAPS];  // (c + d) b

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FFE_TAPS; t++) begin
      prod_cs_r[t] <= PROD_W'($signed(i_tap_i[t])) * PROD_W'($signed(sel_s[t]));
      prod_ea_r[t] <= PROD_W'($signed(i_tap_diff[t])) * PROD_W'($signed(sel_a[t]));
      prod_fb_r[t] <= PROD_W'($signed(i_tap_sum[t])) * PROD_W'($signed(sel_b[t]));
    end
  end

  // TREE, GROUPS OF FOUR
  logic signed [GROUP_W-1:0] group_cs_r[GROUPS];
  logic signed [GROUP_W-1:0] group_ea_r[GROUPS];
  logic signed [GROUP_W-1:0] group_fb_r[GROUPS];

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [GROUP_W-1:0] sum_cs;
      logic signed [GROUP_W-1:0] sum_ea;
      logic signed [GROUP_W-1:0] sum_fb;
      sum_cs = '0;
      sum_ea = '0;
      sum_fb = '0;
      for (int k = 0; k < GROUP_TERMS; k++) begin
        if (g * GROUP_TERMS + k < FFE_TAPS) begin
          sum_cs = sum_cs + GROUP_W'(prod_cs_r[g*GROUP_TERMS+k]);
          sum_ea = sum_ea + GROUP_W'(prod_ea_r[g*GROUP_TERMS+k]);
          sum_fb = sum_fb + GROUP_W'(prod_fb_r[g*GROUP_TERMS+k]);
        end
      end
      group_cs_r[g] <= sum_cs;
      group_ea_r[g] <= sum_ea;
      group_fb_r[g] <= sum_fb;
    end
  end

  // TREE, TWO HALVES
  logic signed [HALF_W-1:0] half_cs_r[HALVES];
  logic signed [HALF_W-1:0] half_ea_r[HALVES];
  logic signed [HALF_W-1:0] half_fb_r[HALVES];

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALVES; h++) begin
      logic signed [HALF_W-1:0] sum_cs;
      logic signed [HALF_W-1:0] sum_ea;
      logic signed [HALF_W-1:0] sum_fb;
      sum_cs = '0;
      sum_ea = '0;
      sum_fb = '0;
      for (int k = 0; k < HALF_GROUPS; k++) begin
        if (h * HALF_GROUPS + k < GROUPS) begin
          sum_cs = sum_cs + HALF_W'(group_cs_r[h*HALF_GROUPS+k]);
          sum_ea = sum_ea + HALF_W'(group_ea_r[h*HALF_GROUPS+k]);
          sum_fb = sum_fb + HALF_W'(group_fb_r[h*HALF_GROUPS+k]);
        end
      end
      half_cs_r[h] <= sum_cs;
      half_ea_r[h] <= sum_ea;
      half_fb_r[h] <= sum_fb;
    end
  end

  // PRODUCT SUMS
  // The rounding half is added to the shared sum, so it reaches both RE and IM.
  logic signed [SUM_W-1:0] sum_cs_r;
  logic signed [SUM_W-1:0] sum_ea_r;
  logic signed [SUM_W-1:0] sum_fb_r;

  always_ff @(posedge i_clk) begin
    sum_cs_r <= SUM_W'(half_cs_r[0]) + SUM_W'(half_cs_r[1]) + ROUND_HALF;
    sum_ea_r <= SUM_W'(half_ea_r[0]) + SUM_W'(half_ea_r[1]);
    sum_fb_r <= SUM_W'(half_fb_r[0]) + SUM_W'(half_fb_r[1]);
  end

  // COMBINE, ROUND AND SATURATE
  logic signed [COMB_W-1:0] real_part;
  logic signed [COMB_W-1:0] imag_part;

  assign real_part = COMB_W'(sum_cs_r) - COMB_W'(sum_fb_r);
  assign imag_part = COMB_W'(sum_cs_r) + COMB_W'(sum_ea_r);

  if (VOLTERRA) begin : g_volterra
    // The sums wait for the kernel, which joins them ahead of the rounding.
    logic signed [COMB_W-1:0] real_r[V_EXTRA_STAGES];
    logic signed [COMB_W-1:0] imag_r[V_EXTRA_STAGES];

    always_ff @(posedge i_clk) begin
      real_r[0] <= real_part;
      imag_r[0] <= imag_part;
      for (int stage = 1; stage < V_EXTRA_STAGES; stage++) begin
        real_r[stage] <= real_r[stage-1];
        imag_r[stage] <= imag_r[stage-1];
      end
    end

    always_ff @(posedge i_clk) begin
      o_y_i <= round_sat(real_r[V_EXTRA_STAGES-1] + COMB_W'($signed(i_k_i)));
      o_y_q <= round_sat(imag_r[V_EXTRA_STAGES-1] + COMB_W'($signed(i_k_q)));
    end

    // ASSERTIONS
`ifndef SYNTHESIS
    // The kernel term stays inside the range that the sum was sized for,
    // once the sine and cosine have left their pipeline after power-up.
    localparam logic signed [K_W-1:0] K_LIMIT = K_W'(1) <<< (K_W - 3);
    localparam int unsigned SETTLE_CYCLES = 8;

    logic signed [K_W-1:0] kernel_re;
    logic signed [K_W-1:0] kernel_im;
    logic                  kernel_in_range;

    assign kernel_re = i_k_i;
    assign kernel_im = i_k_q;
    assign kernel_in_range = kernel_re <= K_LIMIT && kernel_re >= -K_LIMIT &&
        kernel_im <= K_LIMIT && kernel_im >= -K_LIMIT;

    a_kernel_range :
    assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES !$isunknown(
        {i_k_i, i_k_q}
    ) |-> kernel_in_range)
    else $error("kernel term beyond its range");
`endif
  end else begin : g_no_volterra
    // verilator lint_off UNUSEDSIGNAL
    // The kernel term exists only in the kernel build
    logic unused_kernel;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_kernel = ^{i_k_i, i_k_q};

    always_ff @(posedge i_clk) begin
      o_y_i <= round_sat(real_part);
      o_y_q <= round_sat(imag_part);
    end
  end

endmodule
