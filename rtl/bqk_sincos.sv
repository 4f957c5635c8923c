// Sine and cosine per lane from a quarter-wave table with interpolation.
module bqk_sincos #(
    parameter int unsigned LANES   = 1,
    parameter int unsigned PHASE_W = 12,
    parameter int unsigned OUT_W   = 14
) (
    input  logic                          i_clk,
    input  logic [LANES-1:0][PHASE_W-1:0] i_phase,
    output logic [LANES-1:0][  OUT_W-1:0] o_sin,
    output logic [LANES-1:0][  OUT_W-1:0] o_cos
);

  localparam int unsigned INDEX_W = 7;
  localparam int unsigned FRAC_W = PHASE_W - 8;
  localparam int unsigned ARG_W = PHASE_W - 1;
  localparam int unsigned BASE_W = 17;
  localparam int unsigned SLOPE_W = 11;
  localparam int unsigned SIGNED_BASE_W = BASE_W + 1;
  localparam int unsigned SIGNED_SLOPE_W = SLOPE_W + 1;
  localparam int unsigned VALUE_W = SIGNED_BASE_W + FRAC_W + 1;
  localparam int unsigned OUT_SHIFT = 18 + FRAC_W - OUT_W;
  localparam logic [ARG_W-1:0] QUARTER = ARG_W'(1) << (PHASE_W - 2);
  localparam logic signed [VALUE_W-1:0] OUT_ROUND = VALUE_W'(1) <<< (OUT_SHIFT - 1);

  // QUADRANT FOLD
  logic [LANES-1:0][ARG_W-1:0] sin_arg_r;
  logic [LANES-1:0][ARG_W-1:0] cos_arg_r;
  logic [LANES-1:0]            sin_neg_r;
  logic [LANES-1:0]            cos_neg_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [      1:0] quadrant;
      logic [ARG_W-1:0] offset;
      logic [ARG_W-1:0] mirror;
      quadrant = i_phase[lane][PHASE_W-1-:2];
      offset   = {1'b0, i_phase[lane][PHASE_W-3:0]};
      mirror   = QUARTER - offset;
      sin_arg_r[lane] <= quadrant[0] ? mirror : offset;
      cos_arg_r[lane] <= quadrant[0] ? offset : mirror;
      sin_neg_r[lane] <= quadrant[1];
      cos_neg_r[lane] <= quadrant[1] ^ quadrant[0];
    end
  end

  // TABLE READ WITH SIGN
  logic [LANES-1:0][ BASE_W-1:0] sin_base;
  logic [LANES-1:0][SLOPE_W-1:0] sin_slope;
  logic [LANES-1:0][ BASE_W-1:0] cos_base;
  logic [LANES-1:0][SLOPE_W-1:0] cos_slope;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_table
    bqk_sincos_table u_sin_table (
        .i_index(sin_arg_r[lane][ARG_W-1-:INDEX_W]),
        .o_base (sin_base[lane]),
        .o_slope(sin_slope[lane])
    );

    bqk_sincos_table u_cos_table (
        .i_index(cos_arg_r[lane][ARG_W-1-:INDEX_W]),
        .o_base (cos_base[lane]),
        .o_slope(cos_slope[lane])
    );
  end

  logic [LANES-1:0][ SIGNED_BASE_W-1:0] sin_base_r;
  logic [LANES-1:0][SIGNED_SLOPE_W-1:0] sin_slope_r;
  logic [LANES-1:0][ SIGNED_BASE_W-1:0] cos_base_r;
  logic [LANES-1:0][SIGNED_SLOPE_W-1:0] cos_slope_r;
  logic [LANES-1:0][        FRAC_W-1:0] sin_frac_r;
  logic [LANES-1:0][        FRAC_W-1:0] cos_frac_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sin_base_r[lane]  <= sin_neg_r[lane] ? -{1'b0, sin_base[lane]} : {1'b0, sin_base[lane]};
      sin_slope_r[lane] <= sin_neg_r[lane] ? -{1'b0, sin_slope[lane]} : {1'b0, sin_slope[lane]};
      cos_base_r[lane]  <= cos_neg_r[lane] ? -{1'b0, cos_base[lane]} : {1'b0, cos_base[lane]};
      cos_slope_r[lane] <= cos_neg_r[lane] ? -{1'b0, cos_slope[lane]} : {1'b0, cos_slope[lane]};
      sin_frac_r[lane]  <= sin_arg_r[lane][FRAC_W-1:0];
      cos_frac_r[lane]  <= cos_arg_r[lane][FRAC_W-1:0];
    end
  end

  // INTERPOLATION AND ROUNDING
  logic [LANES-1:0][OUT_W-1:0] sin_r;
  logic [LANES-1:0][OUT_W-1:0] cos_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [VALUE_W-1:0] sin_value;
      logic signed [VALUE_W-1:0] cos_value;
      sin_value = (VALUE_W'($signed(sin_base_r[lane])) <<< FRAC_W) +
          VALUE_W'($signed(sin_slope_r[lane]) * $signed({1'b0, sin_frac_r[lane]})) + OUT_ROUND;
      cos_value = (VALUE_W'($signed(cos_base_r[lane])) <<< FRAC_W) +
          VALUE_W'($signed(cos_slope_r[lane]) * $signed({1'b0, cos_frac_r[lane]})) + OUT_ROUND;
      sin_r[lane] <= OUT_W'(sin_value >>> OUT_SHIFT);
      cos_r[lane] <= OUT_W'(cos_value >>> OUT_SHIFT);
    end
  end

  assign o_sin = sin_r;
  assign o_cos = cos_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (PHASE_W < 9 || OUT_W > PHASE_W + 9) begin : g_width_check
    $error("bqk_sincos needs PHASE_W >= 9 and OUT_W <= PHASE_W + 9");
  end

  // The pipeline has no reset, so the check starts once it is full and skips
  // the unknown values of a start from X
  for (genvar lane = 0; lane < LANES; lane++) begin : g_range
    assert property (@(posedge i_clk) 1'b1 ##3 !$isunknown(
        sin_r[lane]
    ) |-> $signed(
        sin_r[lane]
    ) <= $signed(
        OUT_W'(1) <<< (OUT_W - 2)
    ) && $signed(
        sin_r[lane]
    ) >= -$signed(
        OUT_W'(1) <<< (OUT_W - 2)
    ))
    else $error("sine out of range");
  end
`endif

endmodule
