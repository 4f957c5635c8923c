// Kernel normalization factor Fv = (T_r^2 Mv + 2^15) >> 16 from the taps' reciprocal.
module bqk_lms_kernel_norm
  import bqk_lms_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES  = 140,
    parameter int unsigned COPIES = 15
) (
    input  logic                                i_clk,
    input  logic [LMS_RECIP_W-1:0]              i_recip,  // T_r
    output logic [     COPIES-1:0][KNORM_W-1:0] o_factor  // Fv, unsigned, equal copies
);

  localparam int unsigned GAIN = knorm_gain(LANES);  // Mv = 1024 Bv ERR_SYMBOLS
  localparam int unsigned GAIN_W = $clog2(GAIN + 1);
  localparam int unsigned PRODUCT_W = 2 * LMS_RECIP_W + GAIN_W;
  localparam logic [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) << (KNORM_SHIFT - 1);

  // SQUARE, GAIN AND ROUNDING
  // Mv is a constant, so its rows join the square's tree and one
  // carry-propagate add gives the rounded factor.
  logic [PRODUCT_W-1:0] wide_recip;
  logic [PRODUCT_W-1:0] scaled;

  assign wide_recip = PRODUCT_W'(i_recip);
  assign scaled = wide_recip * wide_recip * PRODUCT_W'(GAIN) + HALF;

  // Each user takes its own copy, because one register would drive every
  // multiplier's Booth rows through a deep buffer tree. The keep attribute
  // stops synthesis from merging them.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *) logic [KNORM_W-1:0] factor_r;

    always_ff @(posedge i_clk) begin
      factor_r <= KNORM_W'(scaled >> KNORM_SHIFT);
    end

    assign o_factor[copy] = factor_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (PRODUCT_W - KNORM_SHIFT <= KNORM_W + 1)
    else $error("Fv needs more than %0d bits", KNORM_W);
  end

  a_factor_range :
  assert property (@(posedge i_clk) !$isunknown(
      i_recip
  ) |-> (scaled >> KNORM_SHIFT) < (PRODUCT_W'(1) << KNORM_W))
  else $error("Fv outside %0d bits", KNORM_W);

  a_copies_equal :
  assert property (@(posedge i_clk) 1'b1 ##1 1'b1 |-> o_factor == {COPIES{o_factor[0]}})
  else $error("copies of Fv differ");
`endif

endmodule
