// Block power unit with free outputs, so that the mode hold proof holds for any power.
module bqk_lms_block_power
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_soft_rst,
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_i,
    input  logic [symbols(LANES)-1:0][SOFT_W-1:0] i_z_q,
    input  logic                                  i_early_valid,
    input  logic                                  i_valid,
    input  logic                                  i_qam64,
    input  logic [      WINDOW_W-1:0]             i_low,
    input  logic [      WINDOW_W-1:0]             i_high,
    output logic [ BLOCK_POWER_W-1:0]             o_power_early,
    output logic [ BLOCK_POWER_W-1:0]             o_power,
    output logic [  LMS_FOURTH_W-1:0]             o_fourth,
    output logic                                  o_below,
    output logic                                  o_at_entry
);

`ifdef FORMAL
  // FREE VALUES
  // The outputs come from registers, because the proof harness reads them by
  // name and a name that reaches an undriven net through a port is given a
  // free value of its own. The undriven nets below are free in every cycle.
  logic [BLOCK_POWER_W-1:0] power_early;
  logic [BLOCK_POWER_W-1:0] power;
  logic [ LMS_FOURTH_W-1:0] fourth;
  logic                     below;
  logic                     at_entry;

  always_ff @(posedge i_clk) begin
    o_power_early <= power_early;
    o_power       <= power;
    o_fourth      <= fourth;
    o_below       <= below;
    o_at_entry    <= at_entry;
  end
`else
  // RANDOM VALUES
  // The power flags are drawn with a bias that changes every few hundred
  // cycles, so that long runs at the entry level and below the window occur.
  int unsigned below_percent = 5;
  int unsigned entry_percent = 70;

  always_ff @(posedge i_clk) begin
    if ($urandom % 300 == 0) begin
      below_percent <= ($urandom % 2 == 0) ? 0 : $urandom % 20;
      entry_percent <= 40 + $urandom % 61;
    end
    o_power_early <= BLOCK_POWER_W'($urandom);
    o_power       <= BLOCK_POWER_W'($urandom);
    o_fourth      <= LMS_FOURTH_W'($urandom);
    o_below       <= ($urandom % 100) < below_percent;
    o_at_entry    <= ($urandom % 100) < entry_percent;
  end
`endif

endmodule
