// Gradient of one kernel term, the sum over the error symbols of e conj(r).
module bqk_lms_kernel_correlate
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned ERRORS = 10,
    parameter int unsigned GRAD_W = GPRODUCT_W + $clog2(ERRORS)
) (
    input  logic                          i_clk,
    input  logic [ERRORS-1:0][SOFT_W-1:0] i_e_i,  // errors, LSB 2^-7
    input  logic [ERRORS-1:0][SOFT_W-1:0] i_e_q,
    input  logic [ERRORS-1:0][GROT_W-1:0] i_r_i,  // rotated terms, LSB 2^-9
    input  logic [ERRORS-1:0][GROT_W-1:0] i_r_q,
    output logic [GRAD_W-1:0]             o_g_i,  // two cycles later, LSB 2^-16
    output logic [GRAD_W-1:0]             o_g_q
);

  // Sign extension that is also valid for one error symbol
  function automatic logic signed [GRAD_W-1:0] widen(input logic [GPRODUCT_W-1:0] value);
    logic signed [GRAD_W-1:0] wide;
    for (int b = 0; b < GRAD_W; b++) begin
      wide[b] = value[(b<GPRODUCT_W)?b : GPRODUCT_W-1];
    end
    return wide;
  endfunction

  // PRODUCTS
  logic [ERRORS-1:0][GPRODUCT_W-1:0] prod_i_r;
  logic [ERRORS-1:0][GPRODUCT_W-1:0] prod_q_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      logic signed [GPRODUCT_W-1:0] e_i;
      logic signed [GPRODUCT_W-1:0] e_q;
      logic signed [GPRODUCT_W-1:0] r_i;
      logic signed [GPRODUCT_W-1:0] r_q;
      e_i = GPRODUCT_W'($signed(i_e_i[i]));
      e_q = GPRODUCT_W'($signed(i_e_q[i]));
      r_i = GPRODUCT_W'($signed(i_r_i[i]));
      r_q = GPRODUCT_W'($signed(i_r_q[i]));
      prod_i_r[i] <= e_i * r_i + e_q * r_q;
      prod_q_r[i] <= e_q * r_i - e_i * r_q;
    end
  end

  // SUM OVER ERROR SYMBOLS
  always_ff @(posedge i_clk) begin
    logic signed [GRAD_W-1:0] sum_i;
    logic signed [GRAD_W-1:0] sum_q;
    sum_i = '0;
    sum_q = '0;
    for (int i = 0; i < ERRORS; i++) begin
      sum_i = sum_i + widen(prod_i_r[i]);
      sum_q = sum_q + widen(prod_q_r[i]);
    end
    o_g_i <= sum_i;
    o_g_q <= sum_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (GPRODUCT_W >= SOFT_W + GROT_W + 1)
    else $error("error products need %0d bits", SOFT_W + GROT_W + 1);
  end

  a_gradient_known :
  assert property (@(posedge i_clk) 1'b1 ##2 !$isunknown(
      $past({i_e_i, i_e_q, i_r_i, i_r_q}, 2)
  ) |-> !$isunknown(
      {o_g_i, o_g_q}
  ));
`endif

endmodule
