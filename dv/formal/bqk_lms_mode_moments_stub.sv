// Running moments with free outputs, so that the mode hold proof holds for any K.
module bqk_lms_moments
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_soft_rst,
    input  logic                     i_valid,
    input  logic                     i_restart,
    input  logic [BLOCK_POWER_W-1:0] i_power,
    input  logic [ LMS_FOURTH_W-1:0] i_fourth,
    input  logic                     i_qam64,
    input  logic [   K_THRESH_W-1:0] i_k_enter,
    input  logic [   K_THRESH_W-1:0] i_k_exit,
    input  logic [   K_THRESH_W-1:0] i_k_stage,
    output logic                     o_k_below,
    output logic                     o_k_short_above,
    output logic                     o_k_above,
    output logic                     o_k_bin,
    output logic                     o_stage_below,
    output logic                     o_stage_above,
    output logic                     o_means_qam64,
    output logic [     LMS_Z2_W-1:0] o_z2_mean,
    output logic [     LMS_Z4_W-1:0] o_z4_mean
);

`ifdef FORMAL
  // FREE VALUES
  // Registered for the same reason as in the block power stub
  logic                k_below;
  logic                k_short_above;
  logic                k_above;
  logic                k_bin;
  logic                stage_below;
  logic                stage_above;
  logic                means_qam64;
  logic [LMS_Z2_W-1:0] z2_mean;
  logic [LMS_Z4_W-1:0] z4_mean;

  always_ff @(posedge i_clk) begin
    o_k_below       <= k_below;
    o_k_short_above <= k_short_above;
    o_k_above       <= k_above;
    o_k_bin         <= k_bin;
    o_stage_below   <= stage_below;
    o_stage_above   <= stage_above;
    o_means_qam64   <= means_qam64;
    o_z2_mean       <= z2_mean;
    o_z4_mean       <= z4_mean;
  end
`else
  // RANDOM VALUES
  int unsigned below_percent = 50;
  int unsigned above_percent = 30;

  always_ff @(posedge i_clk) begin
    if ($urandom % 250 == 0) begin
      below_percent <= $urandom % 101;
      above_percent <= $urandom % 101;
    end
    o_k_below       <= ($urandom % 100) < below_percent;
    o_k_short_above <= ($urandom % 100) < above_percent;
    o_k_above       <= ($urandom % 100) < above_percent;
    o_k_bin         <= 1'($urandom);
    o_stage_below   <= ($urandom % 100) < below_percent;
    o_stage_above   <= ($urandom % 100) < above_percent;
    o_means_qam64   <= 1'($urandom);
    o_z2_mean       <= LMS_Z2_W'($urandom);
    o_z4_mean       <= $urandom;
  end
`endif

endmodule
