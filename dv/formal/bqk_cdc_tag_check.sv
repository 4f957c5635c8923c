// Compensator bank of each block against the apply tag that it carried at the input.
module bqk_cdc_tag_check
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned LANES   = 14,
    parameter int unsigned OVERLAP = CDC_OVERLAP
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_apply,       // tag of the block on the compensator input
    input logic i_bank_sel,    // select on the compensator input
    input logic i_block_bank,  // bank that the product takes for the block at the pre-add stage
    input logic i_active_bank  // bank in use (STATUS.CDC_BANK)
);

  // A block takes its bank at the product FFT_LATENCY + 1 cycles after it
  // entered, and the bank in use shows it from the cycle after it entered.
  localparam int unsigned FFT_LATENCY = fft_latency(cdc_n(LANES, OVERLAP));
  localparam int unsigned AT_PRODUCT = FFT_LATENCY + 1;

  // INPUT HISTORY
  // Bit k is the value k + 1 cycles ago. The reset clears the tags, and the
  // bank after a reset is 0.
  logic [ AT_PRODUCT-1:0] tag_r;
  logic [ AT_PRODUCT-1:0] select_r;
  logic [FFT_LATENCY-1:0] status_r;
  logic                   previous_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r      <= '0;
      select_r   <= '0;
      status_r   <= '0;
      previous_r <= 1'b0;
    end else begin
      tag_r      <= {tag_r[AT_PRODUCT-2:0], i_apply};
      select_r   <= {select_r[AT_PRODUCT-2:0], i_bank_sel};
      status_r   <= {status_r[FFT_LATENCY-2:0], i_active_bank};
      previous_r <= i_block_bank;
    end
  end

  logic block_tagged;
  logic block_select;
  logic block_status;

  assign block_tagged = tag_r[AT_PRODUCT-1];
  assign block_select = select_r[AT_PRODUCT-1];
  assign block_status = status_r[FFT_LATENCY-1];

`ifdef FORMAL

  // PROPERTIES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (block_tagged) begin
        cdc_bank_tagged : assert (i_block_bank == block_select);
      end else begin
        cdc_bank_held : assert (i_block_bank == previous_r);
      end
      cdc_bank_status : assert (i_block_bank == block_status);
    end
  end

`else

  // The history is random until the first reset.
  logic reset_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // PROPERTIES
  cdc_bank_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      block_tagged |-> i_block_bank == block_select)
  else $error("cdc tag check: tagged block computed with a bank other than its tag carried");

  cdc_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !block_tagged |-> i_block_bank == previous_r)
  else $error("cdc tag check: bank changed on a block without the tag");

  cdc_bank_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      i_block_bank == block_status)
  else $error("cdc tag check: product bank differs from the bank in use when the block entered");

`endif

endmodule
