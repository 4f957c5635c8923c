// One symbol of the Volterra kernel: term select, coefficient products, sum and rotation.
module bqk_volterra_symbol
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_p,           // cycle c + 2
    input  logic [ROT_PHASE_W-1:0]                          i_phase,       // k_c, cycle c + 3
    // Centred terms for p = 0 and 1, cycle c + 4
    input  logic [      V_MEM-1:0][        1:0][TERM_W-1:0] i_real,        // d = 0
    input  logic [V_TERMS-1:V_MEM][        1:0][TERM_W-1:0] i_term_re,
    input  logic [V_TERMS-1:V_MEM][        1:0][TERM_W-1:0] i_term_im,
    input  logic [V_TERMS-1:V_MEM][        1:0][  TERM_W:0] i_term_sum,    // re + im
    input  logic [    V_TERMS-1:0][KCOEF_W-1:0]             i_kcoef_i,     // g, cycle c + 4
    input  logic [      V_MEM-1:0][KCOEF_W-1:0]             i_kcoef_q,     // k of the real terms
    input  logic [V_TERMS-1:V_MEM][  KCOEF_W:0]             i_kcoef_sum,   // g + k
    input  logic [V_TERMS-1:V_MEM][  KCOEF_W:0]             i_kcoef_diff,  // k - g
    input  logic                                            i_enable,      // cycle c + 8
    output logic [        K_W-1:0]                          o_k_i,         // cycle c + 9
    output logic [        K_W-1:0]                          o_k_q
);

  // WIDTHS
  localparam int unsigned PARTS = 3;  // partial sums of the kernel tree
  localparam int unsigned TREE_ROWS = 2 * V_TERMS - V_MEM;  // one row per real term, two per complex
  localparam int unsigned SHIFTED_W = KSUM_W - KSUM_SHIFT;
  localparam logic signed [KSUM_W-1:0] KSUM_HALF = KSUM_W'(1) <<< (KSUM_SHIFT - 1);
  localparam logic signed [SHIFTED_W-1:0] KOUT_MAX = SHIFTED_W'((1 << (KOUT_W - 1)) - 1);
  localparam logic signed [SHIFTED_W-1:0] KOUT_MIN = -SHIFTED_W'(1 << (KOUT_W - 1));
  localparam int unsigned KOUT_SUM_W = KOUT_W + 1;
  localparam int unsigned ROT_SUM_W = ROT_W + 1;

  function automatic logic [KOUT_W-1:0] round_sat(input logic signed [KSUM_W-1:0] value);
    logic signed [SHIFTED_W-1:0] shifted;
    shifted = SHIFTED_W'(value >>> KSUM_SHIFT);
    if (shifted > KOUT_MAX) begin
      return KOUT_W'(KOUT_MAX);
    end
    if (shifted < KOUT_MIN) begin
      return KOUT_W'(KOUT_MIN);
    end
    return KOUT_W'(shifted);
  endfunction

  // WINDOW PHASE
  // Each slice keeps its own copy, so the select below has a small fanout.
  logic p_r;
  logic p_select_r;

  always_ff @(posedge i_clk) begin
    p_r        <= i_p;
    p_select_r <= p_r;
  end

  // TERM SELECT
  logic [      V_MEM-1:0][TERM_W-1:0] sel_real;
  logic [V_TERMS-1:V_MEM][TERM_W-1:0] sel_re;
  logic [V_TERMS-1:V_MEM][TERM_W-1:0] sel_im;
  logic [V_TERMS-1:V_MEM][  TERM_W:0] sel_sum;

  always_comb begin
    for (int n = 0; n < V_MEM; n++) begin
      sel_real[n] = i_real[n][p_select_r];
    end
    for (int n = V_MEM; n < V_TERMS; n++) begin
      sel_re[n]  = i_term_re[n][p_select_r];
      sel_im[n]  = i_term_im[n][p_select_r];
      sel_sum[n] = i_term_sum[n][p_select_r];
    end
  end

  // COEFFICIENT PRODUCTS
  // Real terms take g a and k a. Complex terms take g (a + b), (k - g) a and
  // (g + k) b, so re = first - third and im = first + second.
  logic signed [KPRODUCT_W-1:0] first_r[V_TERMS];
  logic signed [KPRODUCT_W-1:0] second_r[V_TERMS];
  logic signed [KPRODUCT_W-1:0] third_r[V_MEM:V_TERMS-1];

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < V_MEM; n++) begin
      first_r[n]  <= KPRODUCT_W'($signed(i_kcoef_i[n])) * KPRODUCT_W'($signed(sel_real[n]));
      second_r[n] <= KPRODUCT_W'($signed(i_kcoef_q[n])) * KPRODUCT_W'($signed(sel_real[n]));
    end
    for (int n = V_MEM; n < V_TERMS; n++) begin
      first_r[n]  <= KPRODUCT_W'($signed(i_kcoef_i[n])) * KPRODUCT_W'($signed(sel_sum[n]));
      second_r[n] <= KPRODUCT_W'($signed(i_kcoef_diff[n])) * KPRODUCT_W'($signed(sel_re[n]));
      third_r[n]  <= KPRODUCT_W'($signed(i_kcoef_sum[n])) * KPRODUCT_W'($signed(sel_im[n]));
    end
  end

  // KERNEL SUM, THREE PARTS
  // The terms are split into parts of about equal row counts, and the
  // rounding half rides in the first part of each component.
  function automatic int unsigned part_of(input int unsigned n);
    int unsigned rows_before;
    rows_before = (n < V_MEM) ? n : 2 * n - V_MEM;
    return rows_before * PARTS / TREE_ROWS;
  endfunction

  logic signed [KSUM_W-1:0] part_re_r[PARTS];
  logic signed [KSUM_W-1:0] part_im_r[PARTS];

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      logic signed [KSUM_W-1:0] sum_re;
      logic signed [KSUM_W-1:0] sum_im;
      sum_re = (part == 0) ? KSUM_HALF : '0;
      sum_im = (part == 0) ? KSUM_HALF : '0;
      for (int n = 0; n < V_TERMS; n++) begin
        if (part_of(n) == part) begin
          if (n < V_MEM) begin
            sum_re = sum_re + KSUM_W'(first_r[n]);
            sum_im = sum_im + KSUM_W'(second_r[n]);
          end else begin
            sum_re = sum_re + KSUM_W'(first_r[n]) - KSUM_W'(third_r[n]);
            sum_im = sum_im + KSUM_W'(first_r[n]) + KSUM_W'(second_r[n]);
          end
        end
      end
      part_re_r[part] <= sum_re;
      part_im_r[part] <= sum_im;
    end
  end

  // ROUNDED OUTPUT AND ITS PRE-ADD
  logic [    KOUT_W-1:0] v_re;
  logic [    KOUT_W-1:0] v_im;
  logic [    KOUT_W-1:0] v_re_r;
  logic [    KOUT_W-1:0] v_im_r;
  logic [KOUT_SUM_W-1:0] v_sum_r;

  assign v_re = round_sat(part_re_r[0] + part_re_r[1] + part_re_r[2]);
  assign v_im = round_sat(part_im_r[0] + part_im_r[1] + part_im_r[2]);

  always_ff @(posedge i_clk) begin
    v_re_r  <= v_re;
    v_im_r  <= v_im;
    v_sum_r <= KOUT_SUM_W'($signed(v_re)) + KOUT_SUM_W'($signed(v_im));
  end

  // SINE AND COSINE
  logic [ROT_W-1:0] sin;
  logic [ROT_W-1:0] cos;

  bqk_sincos #(
      .LANES  (1),
      .PHASE_W(ROT_PHASE_W),
      .OUT_W  (ROT_W)
  ) u_sincos (
      .i_clk  (i_clk),
      .i_phase(i_phase),
      .o_sin  (sin),
      .o_cos  (cos)
  );

  // ROTATION PRE-ADDS
  // R = C - jS, so the product takes C (a + b), (-S - C) a and (C - S) b.
  logic [    ROT_W-1:0] cos_r;
  logic [ROT_SUM_W-1:0] neg_sum_r;
  logic [ROT_SUM_W-1:0] diff_r;

  always_ff @(posedge i_clk) begin
    cos_r     <= cos;
    neg_sum_r <= -ROT_SUM_W'($signed(sin)) - ROT_SUM_W'($signed(cos));
    diff_r    <= ROT_SUM_W'($signed(cos)) - ROT_SUM_W'($signed(sin));
  end

  // ROTATION PRODUCTS
  logic signed [K_W-1:0] rot_first_r;
  logic signed [K_W-1:0] rot_second_r;
  logic signed [K_W-1:0] rot_third_r;

  always_ff @(posedge i_clk) begin
    rot_first_r  <= K_W'($signed(cos_r)) * K_W'($signed(v_sum_r));
    rot_second_r <= K_W'($signed(neg_sum_r)) * K_W'($signed(v_re_r));
    rot_third_r  <= K_W'($signed(diff_r)) * K_W'($signed(v_im_r));
  end

  // ROTATED OUTPUT
  always_ff @(posedge i_clk) begin
    o_k_i <= i_enable ? rot_first_r - rot_third_r : '0;
    o_k_q <= i_enable ? rot_first_r + rot_second_r : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The slice has no reset, so each check starts once every register on its
  // path has been loaded after power-up.
  localparam int unsigned WIDE_W = K_W + 2;
  localparam int unsigned SETTLE_CYCLES = 4;

  // Operands at full width, so the checks below are plain arithmetic.
  logic signed [WIDE_W-1:0] wide_v_re;
  logic signed [WIDE_W-1:0] wide_v_im;
  logic signed [WIDE_W-1:0] wide_v_sum;
  logic signed [WIDE_W-1:0] wide_cos;
  logic signed [WIDE_W-1:0] wide_sin;
  logic signed [WIDE_W-1:0] wide_neg_sum;
  logic signed [WIDE_W-1:0] wide_k_re;
  logic signed [WIDE_W-1:0] wide_k_im;

  assign wide_v_re    = WIDE_W'($signed(v_re_r));
  assign wide_v_im    = WIDE_W'($signed(v_im_r));
  assign wide_v_sum   = WIDE_W'($signed(v_sum_r));
  assign wide_cos     = WIDE_W'($signed(cos_r));
  assign wide_sin     = wide_cos - WIDE_W'($signed(diff_r));
  assign wide_neg_sum = WIDE_W'($signed(neg_sum_r));
  assign wide_k_re    = WIDE_W'($signed(o_k_i));
  assign wide_k_im    = WIDE_W'($signed(o_k_q));

  // The rotation against the plain complex product, two stages later.
  logic signed [WIDE_W-1:0] direct_re_r;
  logic signed [WIDE_W-1:0] direct_im_r;
  logic signed [WIDE_W-1:0] direct_re_rr;
  logic signed [WIDE_W-1:0] direct_im_rr;
  logic                     enable_r;

  always_ff @(posedge i_clk) begin
    direct_re_r  <= wide_v_re * wide_cos + wide_v_im * wide_sin;
    direct_im_r  <= wide_v_im * wide_cos - wide_v_re * wide_sin;
    direct_re_rr <= direct_re_r;
    direct_im_rr <= direct_im_r;
    enable_r     <= i_enable;
  end

  a_rotation_pre_adds :
  assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES !$isunknown(
      {cos_r, neg_sum_r, diff_r}
  ) |-> wide_neg_sum == -wide_sin - wide_cos)
  else $error("rotation pre-adds disagree");

  a_output_sum :
  assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES !$isunknown(
      {v_re_r, v_im_r, v_sum_r}
  ) |-> wide_v_sum == wide_v_re + wide_v_im)
  else $error("kernel output pre-add disagrees");

  a_rotation_exact :
  assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES enable_r && !$isunknown(
      {direct_re_rr, direct_im_rr}
  ) |-> wide_k_re == direct_re_rr && wide_k_im == direct_im_rr)
  else $error("rotated kernel output is not exact in %0d bits", K_W);

  a_disabled_zero :
  assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES !enable_r |-> o_k_i == '0 && o_k_q == '0)
  else $error("kernel output not zero with the kernel off");
`endif

endmodule
