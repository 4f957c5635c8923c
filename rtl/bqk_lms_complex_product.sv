// Complex product a conj(b) of signed pairs, wrapping in the width of the result.
module bqk_lms_complex_product #(
    parameter int unsigned A_W   = 12,
    parameter int unsigned B_W   = 10,
    parameter int unsigned OUT_W = 23
) (
    input  logic [  A_W-1:0] i_a_i,
    input  logic [  A_W-1:0] i_a_q,
    input  logic [  B_W-1:0] i_b_i,
    input  logic [  B_W-1:0] i_b_q,
    output logic [OUT_W-1:0] o_real,
    output logic [OUT_W-1:0] o_imag
);

  logic signed [OUT_W-1:0] a_i;
  logic signed [OUT_W-1:0] a_q;
  logic signed [OUT_W-1:0] b_i;
  logic signed [OUT_W-1:0] b_q;

  assign a_i = OUT_W'($signed(i_a_i));
  assign a_q = OUT_W'($signed(i_a_q));
  assign b_i = OUT_W'($signed(i_b_i));
  assign b_q = OUT_W'($signed(i_b_q));

  assign o_real = a_i * b_i + a_q * b_q;
  assign o_imag = a_q * b_i - a_i * b_q;

endmodule
