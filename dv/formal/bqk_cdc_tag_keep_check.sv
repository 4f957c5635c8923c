// Coefficient banks change only by a coefficient write or i_rst_n, so a soft reset keeps them.
module bqk_cdc_tag_keep_check
  import bqk_cdc_pkg::*;
#(
    parameter  int unsigned N       = 64,
    localparam int unsigned INDEX_W = $clog2(N),
    localparam int unsigned PRE_W   = CDC_COEF_W + 1
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_wr,
    input logic                                      i_wr_bank,
    input logic [INDEX_W-1:0]                        i_wr_index,
    input logic [        1:0][N-1:0][CDC_COEF_W-1:0] i_coef_c,
    input logic [        1:0][N-1:0][     PRE_W-1:0] i_coef_minus,
    input logic [        1:0][N-1:0][     PRE_W-1:0] i_coef_plus
);

  // PREVIOUS CYCLE
  logic                                      wr_r;
  logic                                      wr_bank_r;
  logic [INDEX_W-1:0]                        wr_index_r;
  logic [        1:0][N-1:0][CDC_COEF_W-1:0] coef_c_r;
  logic [        1:0][N-1:0][     PRE_W-1:0] coef_minus_r;
  logic [        1:0][N-1:0][     PRE_W-1:0] coef_plus_r;

  always_ff @(posedge i_clk) begin
    wr_r         <= i_wr;
    wr_bank_r    <= i_wr_bank;
    wr_index_r   <= i_wr_index;
    coef_c_r     <= i_coef_c;
    coef_minus_r <= i_coef_minus;
    coef_plus_r  <= i_coef_plus;
  end

  // Entries that no write of the previous cycle addressed
  logic [1:0][N-1:0] kept;

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned bin = 0; bin < N; bin++) begin
        kept[bank][bin] = (wr_r && wr_bank_r == bank[0] && wr_index_r == INDEX_W'(bin))
            || (i_coef_c[bank][bin] == coef_c_r[bank][bin]
                && i_coef_minus[bank][bin] == coef_minus_r[bank][bin]
                && i_coef_plus[bank][bin] == coef_plus_r[bank][bin]);
      end
    end
  end

  // The check starts one cycle after i_rst_n has been released.
  logic running_r;

  always_ff @(posedge i_clk) begin
    running_r <= i_rst_n;
  end

`ifdef FORMAL

  // PROPERTIES
  always @(posedge i_clk) begin
    if (i_rst_n && running_r) begin
      cdc_banks_kept : assert (&kept);
    end
  end

`else

  // The copy is random until the first reset.
  logic reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // PROPERTIES
  cdc_banks_kept :
  assert property (@(posedge i_clk) disable iff (!reset_seen) i_rst_n && running_r |-> &kept)
  else $error("cdc keep check: a coefficient changed without a write");

`endif

endmodule
