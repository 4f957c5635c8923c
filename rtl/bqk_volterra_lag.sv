// Lag products of one equalizer input sample with itself and the four samples before it.
module bqk_volterra_lag
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
(
    input  logic                           i_clk,
    input  logic [V_LAGS-1:0][FIELD_W-1:0] i_a,         // a[n - d] at index d
    input  logic [V_LAGS-1:0][FIELD_W-1:0] i_b,         // b[n - d] at index d
    input  logic [V_LAGS-1:0][  FIELD_W:0] i_sum,       // a + b of the same samples
    input  logic [ FIELD_W:0]              i_diff,      // a[n] - b[n]
    output logic [ LAG_W-1:0]              o_square_a,  // a[n]^2
    output logic [ LAG_W-1:0]              o_square_b,  // b[n]^2
    output logic [V_LAGS-1:1][  LAG_W-1:0] o_first,     // a[n] (a + b)[n - d]
    output logic [V_LAGS-1:1][  LAG_W-1:0] o_second,    // a[n - d] (a + b)[n]
    output logic [V_LAGS-1:1][  LAG_W-1:0] o_third      // b[n - d] (a - b)[n]
);

  // With m = n - d, x[m] conj(x[n]) has re = first - third and im = first - second.

  // SQUARES
  always_ff @(posedge i_clk) begin
    o_square_a <= LAG_W'($signed(i_a[0])) * LAG_W'($signed(i_a[0]));
    o_square_b <= LAG_W'($signed(i_b[0])) * LAG_W'($signed(i_b[0]));
  end

  // THREE PRODUCTS PER LAG
  always_ff @(posedge i_clk) begin
    for (int d = 1; d < V_LAGS; d++) begin
      o_first[d]  <= LAG_W'($signed(i_a[0])) * LAG_W'($signed(i_sum[d]));
      o_second[d] <= LAG_W'($signed(i_a[d])) * LAG_W'($signed(i_sum[0]));
      o_third[d]  <= LAG_W'($signed(i_b[d])) * LAG_W'($signed(i_diff));
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Both parts against the plain products, one cycle later, whenever the
  // pre-adds on the ports belong to the samples. The FFE's window registers
  // start from random values, so the first cycles after power-up do not.
  localparam int unsigned WIDE_W = LAG_W + 2;
  localparam int unsigned SETTLE_CYCLES = 4;

  logic signed [V_LAGS-1:0][WIDE_W-1:0] wide_a;
  logic signed [V_LAGS-1:0][WIDE_W-1:0] wide_b;
  logic signed [V_LAGS-1:1][WIDE_W-1:0] direct_re_r;
  logic signed [V_LAGS-1:1][WIDE_W-1:0] direct_im_r;
  logic signed [WIDE_W-1:0]             direct_power_r;
  logic                                 pre_adds_ok;
  logic                                 pre_adds_ok_r;

  always_comb begin
    pre_adds_ok = !$isunknown({i_a, i_b, i_sum, i_diff});
    for (int d = 0; d < V_LAGS; d++) begin
      wide_a[d]   = WIDE_W'($signed(i_a[d]));
      wide_b[d]   = WIDE_W'($signed(i_b[d]));
      pre_adds_ok = pre_adds_ok && (WIDE_W'($signed(i_sum[d])) == wide_a[d] + wide_b[d]);
    end
    pre_adds_ok = pre_adds_ok && (WIDE_W'($signed(i_diff)) == wide_a[0] - wide_b[0]);
  end

  always_ff @(posedge i_clk) begin
    pre_adds_ok_r  <= pre_adds_ok;
    direct_power_r <= wide_a[0] * wide_a[0] + wide_b[0] * wide_b[0];
    for (int d = 1; d < V_LAGS; d++) begin
      direct_re_r[d] <= wide_a[d] * wide_a[0] + wide_b[d] * wide_b[0];
      direct_im_r[d] <= wide_b[d] * wide_a[0] - wide_a[d] * wide_b[0];
    end
  end

  logic signed [V_LAGS-1:0][WIDE_W-1:0] product_re;
  logic signed [V_LAGS-1:1][WIDE_W-1:0] product_im;

  always_comb begin
    product_re[0] = WIDE_W'($signed(o_square_a)) + WIDE_W'($signed(o_square_b));
    for (int d = 1; d < V_LAGS; d++) begin
      product_re[d] = WIDE_W'($signed(o_first[d])) - WIDE_W'($signed(o_third[d]));
      product_im[d] = WIDE_W'($signed(o_first[d])) - WIDE_W'($signed(o_second[d]));
    end
  end

  a_power :
  assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES pre_adds_ok_r |->
                   product_re[0] == direct_power_r)
  else $error("lag 0 product is not |x|^2");

  for (genvar d = 1; d < V_LAGS; d++) begin : g_check
    a_lag_real :
    assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES pre_adds_ok_r |->
                     product_re[d] == direct_re_r[d])
    else $error("real part of lag %0d is not exact", d);

    a_lag_imag :
    assert property (@(posedge i_clk) 1'b1 ##SETTLE_CYCLES pre_adds_ok_r |->
                     product_im[d] == direct_im_r[d])
    else $error("imaginary part of lag %0d is not exact", d);
  end
`endif

endmodule
