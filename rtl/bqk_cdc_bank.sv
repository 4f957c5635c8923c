// Two coefficient banks of the dispersion compensator in flops, and the product of every bin.
module bqk_cdc_bank
  import bqk_cdc_pkg::*;
#(
    parameter  int unsigned N       = 256,
    parameter  int unsigned IN_W    = 21,        // bin and product I/Q width
    localparam int unsigned INDEX_W = $clog2(N)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_valid,     // the bins are valid
    input  logic                            i_bank,      // bank of the block
    input  logic [         N-1:0][IN_W-1:0] i_x_i,
    input  logic [         N-1:0][IN_W-1:0] i_x_q,
    // coefficient port
    input  logic                            i_wr,
    input  logic                            i_wr_bank,
    input  logic [   INDEX_W-1:0]           i_wr_index,
    input  logic [CDC_COEF_W-1:0]           i_wr_i,
    input  logic [CDC_COEF_W-1:0]           i_wr_q,
    input  logic                            i_rd_bank,
    input  logic [   INDEX_W-1:0]           i_rd_index,
    output logic [CDC_COEF_W-1:0]           o_rd_i,
    output logic [CDC_COEF_W-1:0]           o_rd_q,
    // products, three cycles after the bins
    output logic [         N-1:0][IN_W-1:0] o_y_i,
    output logic [         N-1:0][IN_W-1:0] o_y_q,
    output logic                            o_sat        // a product saturated, a cycle after o_y
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned PRE_W = CDC_COEF_W + 1;
  localparam logic [CDC_COEF_W-1:0] ONE = CDC_COEF_W'(1) << CDC_COEF_FRAC;

  // WRITE PRE-ADDS
  logic [PRE_W-1:0] wr_minus;
  logic [PRE_W-1:0] wr_plus;

  assign wr_minus = PRE_W'(signed'(i_wr_q)) - PRE_W'(signed'(i_wr_i));
  assign wr_plus  = PRE_W'(signed'(i_wr_i)) + PRE_W'(signed'(i_wr_q));

  // BANKS
  // Each coefficient is kept as c, d - c and c + d, the forms the products use.
  logic [BANKS-1:0][N-1:0][CDC_COEF_W-1:0] coef_c_r;
  logic [BANKS-1:0][N-1:0][     PRE_W-1:0] coef_minus_r;
  logic [BANKS-1:0][N-1:0][     PRE_W-1:0] coef_plus_r;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar bin = 0; bin < N; bin++) begin : g_bin
      logic write;

      assign write = i_wr && (i_wr_bank == bank[0]) && (i_wr_index == INDEX_W'(bin));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          coef_c_r[bank][bin]     <= ONE;
          coef_minus_r[bank][bin] <= -PRE_W'(ONE);
          coef_plus_r[bank][bin]  <= PRE_W'(ONE);
        end else if (write) begin
          coef_c_r[bank][bin]     <= i_wr_i;
          coef_minus_r[bank][bin] <= wr_minus;
          coef_plus_r[bank][bin]  <= wr_plus;
        end
      end
    end
  end

  // READ PORT
  // d comes back as (c + d) - c, which is exact modulo 2^12.
  logic [CDC_COEF_W-1:0] rd_c;
  logic [CDC_COEF_W-1:0] rd_plus;
  logic [CDC_COEF_W-1:0] rd_d;
  logic [CDC_COEF_W-1:0] rd_i_r;
  logic [CDC_COEF_W-1:0] rd_q_r;

  assign rd_c    = coef_c_r[i_rd_bank][i_rd_index];
  assign rd_plus = coef_plus_r[i_rd_bank][i_rd_index][CDC_COEF_W-1:0];
  assign rd_d    = rd_plus - rd_c;

  always_ff @(posedge i_clk) begin
    rd_i_r <= rd_c;
    rd_q_r <= rd_d;
  end

  assign o_rd_i = rd_i_r;
  assign o_rd_q = rd_q_r;

  // CHECK VALID
  // Valid bits of the first two product stages, read only by assertions.
  logic [1:0] check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      check_r <= {check_r[0], i_valid};
    end
  end

  // PRODUCTS
  logic [N-1:0] sat;
  logic         sat_any_r;

  for (genvar bin = 0; bin < N; bin++) begin : g_product
    logic [BANKS-1:0][CDC_COEF_W-1:0] c;
    logic [BANKS-1:0][     PRE_W-1:0] minus;
    logic [BANKS-1:0][     PRE_W-1:0] plus;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_source
      assign c[bank]     = coef_c_r[bank][bin];
      assign minus[bank] = coef_minus_r[bank][bin];
      assign plus[bank]  = coef_plus_r[bank][bin];
    end

    bqk_cdc_product #(
        .IN_W(IN_W)
    ) u_product (
        .i_clk  (i_clk),
        .i_check(check_r[0] && i_rst_n),
        .i_bank (i_bank),
        .i_x_i  (i_x_i[bin]),
        .i_x_q  (i_x_q[bin]),
        .i_c    (c),
        .i_minus(minus),
        .i_plus (plus),
        .o_y_i  (o_y_i[bin]),
        .o_y_q  (o_y_q[bin]),
        .o_sat  (sat[bin])
    );
  end

  always_ff @(posedge i_clk) begin
    sat_any_r <= |sat;
  end

  assign o_sat = sat_any_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_wr |=> coef_c_r[$past(
      i_wr_bank
  )][$past(
      i_wr_index
  )] == $past(
      i_wr_i
  ) && coef_plus_r[$past(
      i_wr_bank
  )][$past(
      i_wr_index
  )] - PRE_W'(signed'($past(
      i_wr_i
  ))) == PRE_W'(signed'($past(
      i_wr_q
  ))))
  else $error("coefficient write did not land");

  a_reset_bank :
  assert property (@(posedge i_clk) !i_rst_n |=> coef_c_r[0][0] == ONE && coef_c_r[1][N-1] == ONE)
  else $error("coefficient banks not reset to one");

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> !$isunknown(
      {o_rd_i, o_rd_q}
  ))
  else $error("coefficient read data unknown");

  a_products_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_r[1] |=> !$isunknown(
      {o_y_i, o_y_q, sat}
  ))
  else $error("products of a valid block unknown");
`endif

endmodule
