// Sum of signed values weighted by unsigned words, one carry-save tree.
module bqk_lms_weighted_sum #(
    parameter int unsigned TERMS = 10,
    parameter int unsigned A_W   = 18,  // signed values
    parameter int unsigned B_W   = 12,  // unsigned weights
    parameter int unsigned OUT_W = 35
) (
    input  logic [TERMS-1:0][A_W-1:0] i_a,
    input  logic [TERMS-1:0][B_W-1:0] i_b,
    output logic [OUT_W-1:0]          o_sum
);

  always_comb begin
    logic signed [OUT_W-1:0] sum;
    sum = '0;
    for (int n = 0; n < TERMS; n++) begin
      sum = sum + OUT_W'($signed(i_a[n])) * OUT_W'(i_b[n]);
    end
    o_sum = sum;
  end

endmodule
