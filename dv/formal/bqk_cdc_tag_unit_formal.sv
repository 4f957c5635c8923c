module bqk_cdc_tag_unit_formal
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned LANES = 2,
    parameter int unsigned OVERLAP = 6,
    parameter bit COEF_CHECKS = 1'b1,  // the coefficient checks hold a copy of both banks
    localparam int unsigned N = cdc_n(LANES, OVERLAP),
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Every input of the compensator is free, the tag and the select included
    input logic                               i_soft_rst,
    input logic                               i_valid,
    input logic                               i_apply,
    input logic [     LANES-1:0][FIELD_W-1:0] i_i,
    input logic [     LANES-1:0][FIELD_W-1:0] i_q,
    input logic                               i_bank_sel,
    input logic                               i_coef_wr,
    input logic                               i_coef_bank,
    input logic [   INDEX_W-1:0]              i_coef_index,
    input logic [CDC_COEF_W-1:0]              i_coef_wdata_i,
    input logic [CDC_COEF_W-1:0]              i_coef_wdata_q,
    input logic                               i_coef_rd_bank,
    input logic [   INDEX_W-1:0]              i_coef_rd_index
);

  // DESIGN UNDER TEST
  logic [CDC_COEF_W-1:0]              coef_rdata_i;
  logic [CDC_COEF_W-1:0]              coef_rdata_q;
  logic                               active_bank;
  logic                               valid;
  logic                               apply;
  logic [     LANES-1:0][FIELD_W-1:0] out_i;
  logic [     LANES-1:0][FIELD_W-1:0] out_q;
  logic                               sat;

  bqk_cdc #(
      .LANES  (LANES),
      .OVERLAP(OVERLAP)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_rst     (i_soft_rst),
      .i_valid        (i_valid),
      .i_apply        (i_apply),
      .i_i            (i_i),
      .i_q            (i_q),
      .i_bank_sel     (i_bank_sel),
      .i_coef_wr      (i_coef_wr),
      .i_coef_bank    (i_coef_bank),
      .i_coef_index   (i_coef_index),
      .i_coef_wdata_i (i_coef_wdata_i),
      .i_coef_wdata_q (i_coef_wdata_q),
      .i_coef_rd_bank (i_coef_rd_bank),
      .i_coef_rd_index(i_coef_rd_index),
      .o_coef_rdata_i (coef_rdata_i),
      .o_coef_rdata_q (coef_rdata_q),
      .o_active_bank  (active_bank),
      .o_valid        (valid),
      .o_apply        (apply),
      .o_i            (out_i),
      .o_q            (out_q),
      .o_sat          (sat)
  );

  // CHECKS OF THE PROPERTY
  bqk_cdc_tag_check #(
      .LANES  (LANES),
      .OVERLAP(OVERLAP)
  ) u_bank_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apply      (i_apply),
      .i_bank_sel   (i_bank_sel),
      .i_block_bank (dut.u_bank.i_bank),
      .i_active_bank(active_bank)
  );

  if (COEF_CHECKS) begin : g_coef
    bqk_cdc_tag_keep_check #(
        .N(N)
    ) u_keep_check (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_wr        (i_coef_wr),
        .i_wr_bank   (i_coef_bank),
        .i_wr_index  (i_coef_index),
        .i_coef_c    (dut.u_bank.coef_c_r),
        .i_coef_minus(dut.u_bank.coef_minus_r),
        .i_coef_plus (dut.u_bank.coef_plus_r)
    );

    for (genvar bin = 0; bin < N; bin++) begin : g_coef_check
      bqk_cdc_tag_coef_check u_coef_check (
          .i_clk       (i_clk),
          .i_check     (dut.u_bank.g_product[bin].u_product.i_check),
          .i_bank      (dut.u_bank.g_product[bin].u_product.i_bank),
          .i_c         (dut.u_bank.g_product[bin].u_product.i_c),
          .i_minus     (dut.u_bank.g_product[bin].u_product.i_minus),
          .i_plus      (dut.u_bank.g_product[bin].u_product.i_plus),
          .i_coef_c    (dut.u_bank.g_product[bin].u_product.coef_c_r),
          .i_coef_minus(dut.u_bank.g_product[bin].u_product.coef_minus_r),
          .i_coef_plus (dut.u_bank.g_product[bin].u_product.coef_plus_r)
      );
    end
  end

  // INDUCTION INVARIANT
  // Every block between the input and the product already follows the rule,
  // which keeps the induction depth small.
  localparam int unsigned FFT_LATENCY = fft_latency(N);

  logic pipeline_ok;

  always_comb begin
    pipeline_ok = dut.active_r == dut.bank_r[0];
    for (int unsigned k = 0; k < FFT_LATENCY; k++) begin
      pipeline_ok &= dut.bank_r[k] == (u_bank_check.tag_r[k] ? u_bank_check.select_r[k] : dut.bank_r[k+1]);
      pipeline_ok &= u_bank_check.status_r[k] == dut.bank_r[k+1];
    end
  end

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      invariant_pipeline : assert (pipeline_ok);
    end
  end

  // REACHABILITY
  // A swap on a block that entered in a soft reset
  localparam int unsigned AT_PRODUCT = FFT_LATENCY + 1;

  logic [AT_PRODUCT-1:0] soft_rst_r;

  always_ff @(posedge i_clk) begin
    soft_rst_r <= {soft_rst_r[AT_PRODUCT-2:0], i_soft_rst};
  end

  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover_swap_in_soft_rst :
      cover (u_bank_check.block_tagged && soft_rst_r[AT_PRODUCT-1]
          && dut.u_bank.i_bank != u_bank_check.previous_r);
    end
  end

endmodule
