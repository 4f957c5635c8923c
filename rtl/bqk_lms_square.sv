// Sum of |z|^2 over one or more signed pairs.
module bqk_lms_square #(
    parameter int unsigned IN_W  = 12,
    parameter int unsigned OUT_W = 25,  // width of every term and of the sum
    parameter int unsigned TERMS = 1
) (
    input  logic [TERMS-1:0][IN_W-1:0] i_a,
    input  logic [TERMS-1:0][IN_W-1:0] i_b,
    output logic [OUT_W-1:0]           o_sum
);

  always_comb begin
    logic [OUT_W-1:0] sum;
    sum = '0;
    for (int n = 0; n < TERMS; n++) begin
      logic signed [OUT_W-1:0] wide_a;
      logic signed [OUT_W-1:0] wide_b;
      wide_a = OUT_W'($signed(i_a[n]));
      wide_b = OUT_W'($signed(i_b[n]));
      sum = sum + wide_a * wide_a + wide_b * wide_b;
    end
    o_sum = sum;
  end

endmodule
