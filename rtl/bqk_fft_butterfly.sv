// Radix-2^2 butterfly of four points: two radix-2 layers with the -j between them.
module bqk_fft_butterfly #(
    parameter int unsigned IN_W  = 16,
    parameter int unsigned OUT_W = IN_W + 2
) (
    input  logic                  i_clk,
    input  logic                  i_valid,  // the points on i_i and i_q are valid
    input  logic [3:0][ IN_W-1:0] i_i,      // points at offsets 0, L/4, L/2, 3L/4
    input  logic [3:0][ IN_W-1:0] i_q,
    output logic [3:0][OUT_W-1:0] o_i,
    output logic [3:0][OUT_W-1:0] o_q
);

  localparam int unsigned MID_W = IN_W + 1;
  localparam int unsigned FULL_W = IN_W + 2;

  // FIRST LAYER
  logic [3:0][MID_W-1:0] x_i;
  logic [3:0][MID_W-1:0] x_q;
  logic [3:0][MID_W-1:0] u_i;
  logic [3:0][MID_W-1:0] u_q;

  always_comb begin
    for (int unsigned point = 0; point < 4; point++) begin
      x_i[point] = MID_W'(signed'(i_i[point]));
      x_q[point] = MID_W'(signed'(i_q[point]));
    end
    u_i[0] = x_i[0] + x_i[2];
    u_q[0] = x_q[0] + x_q[2];
    u_i[1] = x_i[1] + x_i[3];
    u_q[1] = x_q[1] + x_q[3];
    u_i[2] = x_i[0] - x_i[2];
    u_q[2] = x_q[0] - x_q[2];
    u_i[3] = x_i[1] - x_i[3];
    u_q[3] = x_q[1] - x_q[3];
  end

  // SECOND LAYER
  // The -j on u[3] swaps its parts and turns the sign of the new Q, which
  // only exchanges adds and subtracts below.
  logic [3:0][FULL_W-1:0] v_i;
  logic [3:0][FULL_W-1:0] v_q;
  logic [3:0][FULL_W-1:0] y_i;
  logic [3:0][FULL_W-1:0] y_q;

  always_comb begin
    for (int unsigned point = 0; point < 4; point++) begin
      v_i[point] = FULL_W'(signed'(u_i[point]));
      v_q[point] = FULL_W'(signed'(u_q[point]));
    end
    y_i[0] = v_i[0] + v_i[1];
    y_q[0] = v_q[0] + v_q[1];
    y_i[1] = v_i[0] - v_i[1];
    y_q[1] = v_q[0] - v_q[1];
    y_i[2] = v_i[2] + v_q[3];
    y_q[2] = v_q[2] - v_i[3];
    y_i[3] = v_i[2] - v_q[3];
    y_q[3] = v_q[2] + v_i[3];
  end

  // OUTPUT REGISTER
  // The width rule can drop top bits that the modulus bound shows are sign copies.
  logic [3:0][OUT_W-1:0] y_i_r;
  logic [3:0][OUT_W-1:0] y_q_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned point = 0; point < 4; point++) begin
      y_i_r[point] <= y_i[point][OUT_W-1:0];
      y_q_r[point] <= y_q[point][OUT_W-1:0];
    end
  end

  assign o_i = y_i_r;
  assign o_q = y_q_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (OUT_W > FULL_W) begin : g_width_error
    $error("butterfly output width %0d exceeds %0d", OUT_W, FULL_W);
  end

  for (genvar point = 0; point < 4; point++) begin : g_check
    assert property (@(posedge i_clk) i_valid |->
        FULL_W'(signed'(y_i[point][OUT_W-1:0])) == y_i[point] &&
        FULL_W'(signed'(y_q[point][OUT_W-1:0])) == y_q[point])
    else $error("butterfly point %0d overflows %0d bits", point, OUT_W);
  end
`endif

endmodule
