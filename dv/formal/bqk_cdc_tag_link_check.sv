// Apply tag and carried bank select from the registers to the compensator input.
module bqk_cdc_tag_link_check #(
    parameter int unsigned LANES    = 14,
    parameter bit          LOW_CSPR = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_tag,          // register unit's o_apply
    input logic i_shadow_sel,   // CDC_CTRL.BANK_SEL shadow
    input logic i_pending_sel,  // pending select, the compensator's i_bank_sel
    input logic i_cdc_apply,    // compensator's i_apply
    input logic i_cdc_bank_sel  // compensator's i_bank_sel
);

  // TAG ARRIVAL
  // Cycles from the register unit's o_apply to the compensator input, the
  // same sum as in the apply tag proof up to the FFE input of a build
  // without the compensator.
  localparam int unsigned RLANES = LOW_CSPR ? 2 * LANES : LANES;
  localparam int unsigned HILBERT_LATENCY = (31 + RLANES - 1) / RLANES + 4;
  localparam int unsigned INTERP_LATENCY = LOW_CSPR ? (3 + LANES - 1) / LANES + 4 : 0;
  localparam int unsigned DECIM_LATENCY = LOW_CSPR ? (3 + 2 * LANES - 1) / (2 * LANES) + 4 : 0;
  localparam int unsigned AT_CDC = 4 + INTERP_LATENCY + 5 + HILBERT_LATENCY + 5 + 1 + 8 + DECIM_LATENCY;

  // CARRIED SELECT
  // An APPLY accepted in cycle A copies the shadow of cycle A and raises
  // o_apply in cycle A + 1, so the select a tag carries is the shadow of
  // the cycle before the tag. Bit k of the history is k + 1 cycles ago.
  logic              shadow_previous_r;
  logic              pending_previous_r;
  logic [AT_CDC-1:0] tag_r;
  logic [AT_CDC-1:0] carried_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_previous_r  <= 1'b0;
      pending_previous_r <= 1'b0;
      tag_r              <= '0;
      carried_r          <= '0;
    end else begin
      shadow_previous_r  <= i_shadow_sel;
      pending_previous_r <= i_pending_sel;
      tag_r              <= {tag_r[AT_CDC-2:0], i_tag};
      carried_r          <= {carried_r[AT_CDC-2:0], shadow_previous_r};
    end
  end

  logic arrival;
  logic arrival_select;

  assign arrival = tag_r[AT_CDC-1];
  assign arrival_select = carried_r[AT_CDC-1];

`ifdef FORMAL

  // PROPERTIES
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cdc_link_tag : assert (i_cdc_apply == arrival);
      if (arrival) begin
        cdc_link_select : assert (i_cdc_bank_sel == arrival_select);
      end
      if (!i_tag) begin
        cdc_pending_held : assert (i_pending_sel == pending_previous_r);
      end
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
  cdc_link_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen) i_cdc_apply == arrival)
  else $error("cdc link check: compensator tag is off its cycle %0d after the APPLY", AT_CDC);

  cdc_link_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      arrival |-> i_cdc_bank_sel == arrival_select)
  else
    $error("cdc link check: the tag reached the compensator with a select the APPLY did not carry");

  // A soft reset or a CDC_CTRL write leaves the pending select alone.
  cdc_pending_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !reset_seen)
      !i_tag |-> i_pending_sel == pending_previous_r)
  else $error("cdc link check: pending bank select changed without an APPLY");

`endif

endmodule
