// Coefficient that one bin's product multiplies by against the bank of its block.
module bqk_cdc_tag_coef_check
  import bqk_cdc_pkg::*;
(
    input logic i_clk,
    input logic i_check,  // the multiply stage holds a valid block
    input logic i_bank,  // bank of the block at the pre-add stage
    input logic [1:0][CDC_COEF_W-1:0] i_c,  // coefficient of each bank
    input logic [1:0][CDC_COEF_W:0] i_minus,
    input logic [1:0][CDC_COEF_W:0] i_plus,
    input logic [CDC_COEF_W-1:0] i_coef_c,  // coefficient in the multiply stage
    input logic [CDC_COEF_W:0] i_coef_minus,
    input logic [CDC_COEF_W:0] i_coef_plus
);

  // PRE-ADD STAGE
  logic                       bank_r;
  logic [1:0][CDC_COEF_W-1:0] c_r;
  logic [1:0][  CDC_COEF_W:0] minus_r;
  logic [1:0][  CDC_COEF_W:0] plus_r;

  always_ff @(posedge i_clk) begin
    bank_r  <= i_bank;
    c_r     <= i_c;
    minus_r <= i_minus;
    plus_r  <= i_plus;
  end

  logic match;

  assign match = i_coef_c == c_r[bank_r] && i_coef_minus == minus_r[bank_r]
      && i_coef_plus == plus_r[bank_r];

`ifdef FORMAL

  // PROPERTIES
  always @(posedge i_clk) begin
    if (i_check) begin
      cdc_coef_bank : assert (match);
    end
  end

`else

  // PROPERTIES
  cdc_coef_bank :
  assert property (@(posedge i_clk) i_check |-> match)
  else $error("cdc coefficient check: product took a coefficient of the other bank");

`endif

endmodule
