// Table phase of one error symbol's centre sample, ((Theta + c F + psi + 2^19) >> 20) mod 2^12.
module bqk_lms_kernel_phase
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned INDEX_W = 8  // lane of the centre sample
) (
    input  logic                   i_clk,
    input  logic [    THETA_W-1:0] i_theta,
    input  logic [     FREQ_W-1:0] i_freq,
    input  logic [    INDEX_W-1:0] i_lane,
    input  logic [      PSI_W-1:0] i_psi,
    output logic [ROT_PHASE_W-1:0] o_phase
);

  localparam logic [THETA_W-1:0] HALF = THETA_W'(1) << ROT_ROUND_BIT;

  // The lane product, the three words and the half form one carry-save tree
  // with one carry-propagate add, modulo 2^32 like the NCO.
  function automatic logic [ROT_PHASE_W-1:0] table_phase(
      input logic [THETA_W-1:0] theta, input logic [FREQ_W-1:0] freq,
      input logic [INDEX_W-1:0] lane, input logic [PSI_W-1:0] psi);
    return ROT_PHASE_W'((theta + freq * THETA_W'(lane) + psi + HALF) >> (THETA_W - ROT_PHASE_W));
  endfunction

  // LANE PRODUCT AND SUM
  always_ff @(posedge i_clk) begin
    o_phase <= table_phase(i_theta, i_freq, i_lane, i_psi);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (THETA_W == FREQ_W && THETA_W == PSI_W && ROT_ROUND_BIT + ROT_PHASE_W + 1 == THETA_W)
    else $error("phase words and the table phase do not line up");
  end

  a_phase_known :
  assert property (@(posedge i_clk) !$isunknown(
      {i_theta, i_freq, i_lane, i_psi}
  ) |=> !$isunknown(
      o_phase
  ));
`endif

endmodule
