// Multiplication of one point by a constant twiddle factor, rounded once per part.
module bqk_fft_twiddle
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned LENGTH   = 16,  // block size of the radix-2^2 pair
    parameter int unsigned EXPONENT = 1,   // twiddle W_LENGTH^EXPONENT
    parameter int unsigned IN_W     = 16,
    parameter int unsigned OUT_W    = 16,
    parameter int unsigned SHIFT    = 0
) (
    input  logic             i_clk,
    input  logic             i_valid,  // the middle register stage holds a valid block
    input  logic [ IN_W-1:0] i_i,
    input  logic [ IN_W-1:0] i_q,
    output logic [OUT_W-1:0] o_i,
    output logic [OUT_W-1:0] o_q
);

  // CONSTANTS
  localparam int REAL_PART = fft_twiddle_real(LENGTH, EXPONENT);
  localparam int IMAG_PART = fft_twiddle_imag(LENGTH, EXPONENT);
  localparam bit ROOT_HALF = fft_root_half(LENGTH, EXPONENT);
  localparam bit TRIVIAL = REAL_PART == 0 || IMAG_PART == 0;  // 1 or -j, one row a part
  localparam int unsigned ROUND_SHIFT = FFT_FRAC + SHIFT;
  localparam bit SPLIT = ROUND_SHIFT + OUT_W > FFT_SPLIT_SUM && OUT_W > FFT_SPLIT_W;

  // Pre-add of the shared sqrt(1/2) term: the part is K (sign_a a + sign_b b).
  localparam int unsigned PRE_SUM = 0;  // a + b
  localparam int unsigned PRE_A_MINUS_B = 1;
  localparam int unsigned PRE_B_MINUS_A = 2;

  // Coverage is off for the functions. Each parameter set holds its own copy
  // of pre_add, which only root-half twiddles call, and with a constant mode.
  /* verilator coverage_off */
  function automatic int unsigned pre_mode(input int coef_a, input int coef_b);
    if ((coef_a > 0) == (coef_b > 0)) return PRE_SUM;
    return (coef_a > 0) ? PRE_A_MINUS_B : PRE_B_MINUS_A;
  endfunction

  function automatic int pre_constant(input int coef_a, input int coef_b);
    if ((coef_a > 0) == (coef_b > 0)) return coef_a;
    return (coef_a > 0) ? coef_a : coef_b;
  endfunction

  function automatic logic [IN_W:0] pre_add(input logic [IN_W-1:0] a, input logic [IN_W-1:0] b,
                                            input int unsigned mode);
    logic [IN_W:0] a_wide;
    logic [IN_W:0] b_wide;
    a_wide = {a[IN_W-1], a};
    b_wide = {b[IN_W-1], b};
    case (mode)
      PRE_SUM: return a_wide + b_wide;
      PRE_A_MINUS_B: return a_wide - b_wide;
      default: return b_wide - a_wide;
    endcase
  endfunction
  /* verilator coverage_on */

  // I is REAL_PART a - IMAG_PART b, Q is IMAG_PART a + REAL_PART b.
  if (ROOT_HALF) begin : g_root_half
    localparam int unsigned MODE_I = pre_mode(REAL_PART, -IMAG_PART);
    localparam int unsigned MODE_Q = pre_mode(IMAG_PART, REAL_PART);
    logic [IN_W:0] term_i_r;
    logic [IN_W:0] term_q_r;

    always_ff @(posedge i_clk) begin
      term_i_r <= pre_add(i_i, i_q, MODE_I);
      term_q_r <= pre_add(i_i, i_q, MODE_Q);
    end

    bqk_fft_product #(
        .OP_W       (IN_W + 1),
        .CONST_A    (pre_constant(REAL_PART, -IMAG_PART)),
        .CONST_B    (0),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W)
    ) u_product_i (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (term_i_r),
        .i_b    (term_i_r),
        .o_value(o_i)
    );

    bqk_fft_product #(
        .OP_W       (IN_W + 1),
        .CONST_A    (pre_constant(IMAG_PART, REAL_PART)),
        .CONST_B    (0),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W)
    ) u_product_q (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (term_q_r),
        .i_b    (term_q_r),
        .o_value(o_q)
    );
  end else if (TRIVIAL || !SPLIT) begin : g_single
    // Operand register, so that every point of the stage has the latency of the pre-add.
    logic [IN_W-1:0] operand_i_r;
    logic [IN_W-1:0] operand_q_r;

    always_ff @(posedge i_clk) begin
      operand_i_r <= i_i;
      operand_q_r <= i_q;
    end

    bqk_fft_product #(
        .OP_W       (IN_W),
        .CONST_A    (REAL_PART),
        .CONST_B    (-IMAG_PART),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W)
    ) u_product_i (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (operand_i_r),
        .i_b    (operand_q_r),
        .o_value(o_i)
    );

    bqk_fft_product #(
        .OP_W       (IN_W),
        .CONST_A    (IMAG_PART),
        .CONST_B    (REAL_PART),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W)
    ) u_product_q (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (operand_i_r),
        .i_b    (operand_q_r),
        .o_value(o_q)
    );
  end else begin : g_general
    // The tree takes the butterfly registers, and its rows are registered
    // in place of the operands.
    bqk_fft_product #(
        .OP_W       (IN_W),
        .CONST_A    (REAL_PART),
        .CONST_B    (-IMAG_PART),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W),
        .SPLIT      (1'b1)
    ) u_product_i (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (i_i),
        .i_b    (i_q),
        .o_value(o_i)
    );

    bqk_fft_product #(
        .OP_W       (IN_W),
        .CONST_A    (IMAG_PART),
        .CONST_B    (REAL_PART),
        .ROUND_SHIFT(ROUND_SHIFT),
        .OUT_W      (OUT_W),
        .SPLIT      (1'b1)
    ) u_product_q (
        .i_clk  (i_clk),
        .i_valid(i_valid),
        .i_a    (i_i),
        .i_b    (i_q),
        .o_value(o_q)
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (EXPONENT >= 3 * LENGTH / 4) begin : g_exponent_error
    $error("twiddle exponent %0d out of range for length %0d", EXPONENT, LENGTH);
  end
  if (ROOT_HALF && (REAL_PART * REAL_PART != IMAG_PART * IMAG_PART)) begin : g_root_half_error
    $error("sqrt(1/2) twiddle %0d/%0d has unequal parts", EXPONENT, LENGTH);
  end
`endif

endmodule
