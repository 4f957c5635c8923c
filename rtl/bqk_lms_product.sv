// Product of two operands, taken in the width of the result.
module bqk_lms_product #(
    parameter int unsigned A_W      = 16,
    parameter int unsigned B_W      = 16,
    parameter int unsigned OUT_W    = 32,
    parameter bit          A_SIGNED = 1'b0,
    parameter bit          B_SIGNED = 1'b0
) (
    input  logic [  A_W-1:0] i_a,
    input  logic [  B_W-1:0] i_b,
    output logic [OUT_W-1:0] o_product
);

  // Both signed: a signed product. Otherwise each operand is extended to
  // OUT_W by its own sign rule and the product wraps in OUT_W bits.
  if (A_SIGNED && B_SIGNED) begin : g_signed
    assign o_product = $signed(i_a) * $signed(i_b);
  end else begin : g_extended
    logic [OUT_W-1:0] wide_a;
    logic [OUT_W-1:0] wide_b;

    if (A_SIGNED) begin : g_a_signed
      assign wide_a = OUT_W'($signed(i_a));
    end else begin : g_a_unsigned
      assign wide_a = OUT_W'(i_a);
    end

    if (B_SIGNED) begin : g_b_signed
      assign wide_b = OUT_W'($signed(i_b));
    end else begin : g_b_unsigned
      assign wide_b = OUT_W'(i_b);
    end

    assign o_product = wide_a * wide_b;
  end

endmodule
