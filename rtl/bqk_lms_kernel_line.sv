// Fixed delay of one word per block slot through the RAM wrapper.
module bqk_lms_kernel_line #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DELAY = 9    // cycles from i_data to o_data
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,   // written in every cycle
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned ADDR_W = (DELAY > 1) ? $clog2(DELAY) : 1;

  // ADDRESSES
  // The wrapper stages the addresses, and reading the entry after the write
  // address gives a delay of exactly DELAY entries.
  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
    end else begin
      wr_addr_r <= (wr_addr_r == ADDR_W'(DELAY - 1)) ? '0 : wr_addr_r + 1'b1;
    end
  end

  assign rd_addr = (wr_addr_r == ADDR_W'(DELAY - 1)) ? '0 : wr_addr_r + 1'b1;

  // ARRAY
  bqk_ram_1r1w #(
      .WIDTH        (WIDTH),
      .DEPTH        (DELAY),
      .ADDRESS_STAGE(1'b1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_data),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(rd_addr),
      .o_rd_data(o_data)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DELAY >= 2)
    else $error("a kernel delay line needs at least two entries");
  end

  a_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wr_addr_r) < DELAY);
`endif

endmodule
