// Radius-directed and decision-directed errors of the LMS error symbols.
module bqk_lms_error
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned ERRORS = 10
) (
    input  logic                                 i_clk,
    input  logic [ ERRORS-1:0][      SOFT_W-1:0] i_z_i,      // one cycle ahead of i_zc
    input  logic [ ERRORS-1:0][      SOFT_W-1:0] i_z_q,
    input  logic [ ERRORS-1:0][      SOFT_W-1:0] i_zc_i,
    input  logic [ ERRORS-1:0][      SOFT_W-1:0] i_zc_q,
    input  logic [PHASE_W-1:0]                   i_theta,
    input  logic                                 i_qam64,
    input  logic                                 i_cm,       // 64-QAM block with S = 1
    input  logic [ ERRORS-1:0][LMS_RADIUS_W-1:0] i_radius,   // r, one cycle after i_zc
    input  logic                                 i_dd_mode,
    output logic [ ERRORS-1:0][      SOFT_W-1:0] o_e_i,      // two cycles after i_zc
    output logic [ ERRORS-1:0][      SOFT_W-1:0] o_e_q
);

  localparam int unsigned RADIUS_W = LMS_RADIUS_W;
  localparam int unsigned RD_PROD_W = SOFT_W + RADIUS_W;
  localparam int unsigned TRIG_W = 14;  // cosine and sine, signed 1.12
  localparam int unsigned DEC_W = 4;  // decision level, signed
  localparam int unsigned ROT_W = TRIG_W + 4;  // d_i C - d_q S, exact
  localparam int unsigned ROT_SHIFT = 5;  // 2^-12 down to 2^-7
  localparam int unsigned RD_SHIFT_16 = 9;  // 7 + Q for 16-QAM
  localparam int unsigned RD_SHIFT_64 = 11;  // 7 + Q for 64-QAM
  localparam int unsigned RD_SHIFT_CM = 13;  // 7 + Q for the 64-QAM constant-modulus stage

  function automatic logic signed [SOFT_W-1:0] sat_soft(input logic signed [RD_PROD_W:0] value);
    if (value > (RD_PROD_W + 1)'(2 ** (SOFT_W - 1) - 1)) return SOFT_W'(2 ** (SOFT_W - 1) - 1);
    if (value < -$signed((RD_PROD_W + 1)'(2 ** (SOFT_W - 1)))) return SOFT_W'(2 ** (SOFT_W - 1));
    return value[SOFT_W-1:0];
  endfunction

  // Level from the bits above the 2^1 weight, so boundaries go up
  function automatic logic signed [DEC_W-1:0] decide(input logic signed [DEC_W-1:0] upper,
                                                     input logic qam64);
    logic signed [DEC_W:0] level;
    logic signed [DEC_W:0] limit;
    level = (DEC_W + 1)'(upper) * 2 + 1;
    limit = qam64 ? 5'sd7 : 5'sd3;
    if (level > limit) return DEC_W'(limit);
    if (level < -limit) return DEC_W'(-limit);
    return level[DEC_W-1:0];
  endfunction

  // Odd level times a trig value with shifts and adds
  function automatic logic signed [ROT_W-1:0] scale(input logic signed [DEC_W-1:0] level,
                                                    input logic signed [TRIG_W-1:0] trig);
    logic signed [ROT_W-1:0] value;
    logic signed [ROT_W-1:0] magnitude;
    value = ROT_W'(trig);
    case (level < 0 ? -level : level)
      4'sd1:   magnitude = value;
      4'sd3:   magnitude = (value <<< 1) + value;
      4'sd5:   magnitude = (value <<< 2) + value;
      default: magnitude = (value <<< 3) - value;
    endcase
    return (level < 0) ? -magnitude : magnitude;
  endfunction

  // SYMBOLS TO THE RD PRODUCT
  logic [ERRORS-1:0][SOFT_W-1:0] ring_a_r;
  logic [ERRORS-1:0][SOFT_W-1:0] ring_b_r;
  logic [ERRORS-1:0][SOFT_W-1:0] radial_a_r;
  logic [ERRORS-1:0][SOFT_W-1:0] radial_b_r;

  always_ff @(posedge i_clk) begin
    ring_a_r   <= i_z_i;
    ring_b_r   <= i_z_q;
    radial_a_r <= ring_a_r;
    radial_b_r <= ring_b_r;
  end

  // DECISIONS AND TRIG TABLE
  logic [10:0] sine_index;
  logic [10:0] cosine_index;
  logic [12:0] sine_value;
  logic [12:0] cosine_value;
  logic [ERRORS-1:0][DEC_W-1:0] dec_i_r;
  logic [ERRORS-1:0][DEC_W-1:0] dec_q_r;
  logic signed [TRIG_W-1:0] cosine;
  logic signed [TRIG_W-1:0] sine;

  assign sine_index   = {1'b0, i_theta[9:0]};
  assign cosine_index = 11'd1024 - sine_index;

  bqk_cpr_sin_table u_sine (
      .i_index(sine_index),
      .o_value(sine_value)
  );

  bqk_cpr_sin_table u_cosine (
      .i_index(cosine_index),
      .o_value(cosine_value)
  );

  always_comb begin
    case (i_theta[11:10])
      2'd0: begin
        cosine = TRIG_W'(cosine_value);
        sine   = TRIG_W'(sine_value);
      end
      2'd1: begin
        cosine = -TRIG_W'(sine_value);
        sine   = TRIG_W'(cosine_value);
      end
      2'd2: begin
        cosine = -TRIG_W'(cosine_value);
        sine   = -TRIG_W'(sine_value);
      end
      default: begin
        cosine = TRIG_W'(sine_value);
        sine   = -TRIG_W'(cosine_value);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      dec_i_r[i] <= decide(i_zc_i[i][SOFT_W-1:SOFT_W-DEC_W], i_qam64);
      dec_q_r[i] <= decide(i_zc_q[i][SOFT_W-1:SOFT_W-DEC_W], i_qam64);
    end
  end

  // ERROR OF THE MODE IN USE
  // Each error symbol keeps its own copy of the trig values, the mode and the
  // order, because one register would drive every symbol's adders and selects
  // through a deep buffer tree. The keep attribute stops synthesis from
  // merging them.
  for (genvar i = 0; i < ERRORS; i++) begin : g_symbol
    (* keep *) logic signed [TRIG_W-1:0] cosine_r;
    (* keep *) logic signed [TRIG_W-1:0] sine_r;
    (* keep *) logic dd_mode_r;
    (* keep *) logic qam64_r;
    (* keep *) logic cm_r;

    always_ff @(posedge i_clk) begin
      cosine_r  <= cosine;
      sine_r    <= sine;
      dd_mode_r <= i_dd_mode;
      qam64_r   <= i_qam64;
      cm_r      <= i_cm;
    end

    logic [RD_PROD_W-1:0] radial_product_i;
    logic [RD_PROD_W-1:0] radial_product_q;

    bqk_lms_product #(
        .A_W     (SOFT_W),
        .B_W     (RADIUS_W),
        .OUT_W   (RD_PROD_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_radial_i (
        .i_a      (radial_a_r[i]),
        .i_b      (i_radius[i]),
        .o_product(radial_product_i)
    );

    bqk_lms_product #(
        .A_W     (SOFT_W),
        .B_W     (RADIUS_W),
        .OUT_W   (RD_PROD_W),
        .A_SIGNED(1'b1),
        .B_SIGNED(1'b1)
    ) u_radial_q (
        .i_a      (radial_b_r[i]),
        .i_b      (i_radius[i]),
        .o_product(radial_product_q)
    );

    always_ff @(posedge i_clk) begin
      logic signed [ROT_W+1:0] rotated_i;
      logic signed [ROT_W+1:0] rotated_q;
      logic signed [RD_PROD_W-1:0] product_i;
      logic signed [RD_PROD_W-1:0] product_q;
      logic signed [RD_PROD_W:0] radial_i;
      logic signed [RD_PROD_W:0] radial_q;
      logic [4:0] shift;

      rotated_i = (ROT_W + 2)'(scale(dec_i_r[i], cosine_r)) - (ROT_W + 2)'(scale(dec_q_r[i], sine_r)
          ) + (ROT_W + 2)'(16) - ((ROT_W + 2)'($signed(radial_a_r[i])) <<< ROT_SHIFT);
      rotated_q = (ROT_W + 2)'(scale(dec_i_r[i], sine_r)) + (ROT_W + 2)'(scale(dec_q_r[i], cosine_r)
          ) + (ROT_W + 2)'(16) - ((ROT_W + 2)'($signed(radial_b_r[i])) <<< ROT_SHIFT);

      product_i = $signed(radial_product_i);
      product_q = $signed(radial_product_q);
      shift = cm_r ? 5'(RD_SHIFT_CM) : qam64_r ? 5'(RD_SHIFT_64) : 5'(RD_SHIFT_16);
      radial_i = ((RD_PROD_W + 1)'(product_i) + ((RD_PROD_W + 1)'(1) <<< (shift - 1))) >>> shift;
      radial_q = ((RD_PROD_W + 1)'(product_q) + ((RD_PROD_W + 1)'(1) <<< (shift - 1))) >>> shift;

      if (dd_mode_r) begin
        o_e_i[i] <= sat_soft((RD_PROD_W + 1)'(rotated_i >>> ROT_SHIFT));
        o_e_q[i] <= sat_soft((RD_PROD_W + 1)'(rotated_q >>> ROT_SHIFT));
      end else begin
        o_e_i[i] <= sat_soft(radial_i);
        o_e_q[i] <= sat_soft(radial_q);
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Both checks skip the first cycles, whose registers hold no computed value yet
  a_zero_radius :
  assert property (@(posedge i_clk) 1'b1 ##2 $past(
      !g_symbol[0].dd_mode_r && i_radius == '0
  ) |-> o_e_i == '0 && o_e_q == '0);

  a_odd_decisions :
  assert property (@(posedge i_clk) 1'b1 ##2 !$isunknown(
      {dec_i_r[0], dec_q_r[0]}
  ) |-> dec_i_r[0][0] && dec_q_r[0][0]);
`endif

endmodule
