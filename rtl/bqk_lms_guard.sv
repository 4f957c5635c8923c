// Centre-of-mass test of the active taps for the tap guard.
module bqk_lms_guard
  import bqk_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_soft_rst,
    input  logic [FFE_TAPS-1:0][TAP_W-1:0] i_tap_i,
    input  logic [FFE_TAPS-1:0][TAP_W-1:0] i_tap_q,
    input  logic [         7:0]            i_thresh,    // samples, unsigned 2.6
    output logic                           o_ready,
    output logic                           o_late,      // centre past +THRESH, s = +1
    output logic                           o_early      // centre past -THRESH, s = -1
);

  localparam int unsigned GROUPS = 5;
  localparam int unsigned GROUP_TAPS = FFE_TAPS / GROUPS;
  localparam int unsigned ENERGY_W = 2 * TAP_W + 1;
  localparam int unsigned TOTAL_W = ENERGY_W + $clog2(FFE_TAPS);
  localparam int unsigned MOMENT_W = 32;
  localparam int unsigned SCALE_W = MOMENT_W + 7;  // 64 N, and THRESH W
  localparam int unsigned STAGES = 5;
  localparam int unsigned THRESH_HALF = 4;

  // TAP ENERGY
  logic [FFE_TAPS-1:0][ENERGY_W-1:0] energy;
  logic [FFE_TAPS-1:0][ENERGY_W-1:0] energy_r;

  for (genvar t = 0; t < FFE_TAPS; t++) begin : g_energy
    bqk_lms_square #(
        .IN_W (TAP_W),
        .OUT_W(ENERGY_W),
        .TERMS(1)
    ) u_energy (
        .i_a  (i_tap_i[t]),
        .i_b  (i_tap_q[t]),
        .o_sum(energy[t])
    );
  end

  always_ff @(posedge i_clk) begin
    energy_r <= energy;
  end

  // GROUP SUMS
  logic [GROUPS-1:0][MOMENT_W-1:0] group_moment;
  logic [GROUPS-1:0][ TOTAL_W-1:0] group_total_r;
  logic [GROUPS-1:0][MOMENT_W-1:0] group_moment_r;

  bqk_lms_guard_moment #(
      .ENERGY_W(ENERGY_W),
      .MOMENT_W(MOMENT_W),
      .GROUPS  (GROUPS)
  ) u_moment (
      .i_energy(energy_r),
      .o_moment(group_moment)
  );

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [TOTAL_W-1:0] total;
      total = '0;
      for (int n = 0; n < GROUP_TAPS; n++) begin
        total = total + TOTAL_W'(energy_r[g*GROUP_TAPS+n]);
      end
      group_total_r[g] <= total;
    end
    group_moment_r <= group_moment;
  end

  // TOTALS
  logic [ TOTAL_W-1:0] total_r;
  logic [MOMENT_W-1:0] moment_r;

  always_ff @(posedge i_clk) begin
    logic [TOTAL_W-1:0] total;
    logic signed [MOMENT_W-1:0] moment;
    total  = '0;
    moment = '0;
    for (int g = 0; g < GROUPS; g++) begin
      total  = total + group_total_r[g];
      moment = moment + $signed(group_moment_r[g]);
    end
    total_r  <= total;
    moment_r <= moment;
  end

  // CROSS-MULTIPLY
  // The bound W THRESH is kept as two partial products, one per half of
  // THRESH, and the compare adds them, because the whole product missed the
  // clock at 140 lanes.
  logic [SCALE_W-2:0] bound_low;
  logic [SCALE_W-2:0] bound_high;
  logic [SCALE_W-2:0] bound_low_r;  // W THRESH[3:0]
  logic [SCALE_W-2:0] bound_high_r;  // W THRESH[7:4]
  logic [SCALE_W-1:0] scaled_moment_r;

  bqk_lms_product #(
      .A_W  (TOTAL_W),
      .B_W  (THRESH_HALF),
      .OUT_W(SCALE_W - 1)
  ) u_bound_low (
      .i_a      (total_r),
      .i_b      (i_thresh[THRESH_HALF-1:0]),
      .o_product(bound_low)
  );

  bqk_lms_product #(
      .A_W  (TOTAL_W),
      .B_W  (8 - THRESH_HALF),
      .OUT_W(SCALE_W - 1)
  ) u_bound_high (
      .i_a      (total_r),
      .i_b      (i_thresh[7:THRESH_HALF]),
      .o_product(bound_high)
  );

  always_ff @(posedge i_clk) begin
    bound_low_r     <= bound_low;
    bound_high_r    <= bound_high;
    scaled_moment_r <= SCALE_W'($signed(moment_r)) <<< 6;
  end

  // COMPARE
  logic [STAGES-1:0] ready_r;
  logic signed [SCALE_W:0] bound;
  logic signed [SCALE_W:0] moment_wide;

  assign bound = (SCALE_W + 1)'(bound_low_r) + ((SCALE_W + 1)'(bound_high_r) << THRESH_HALF);
  assign moment_wide = (SCALE_W + 1)'($signed(scaled_moment_r));

  always_ff @(posedge i_clk) begin
    o_late  <= moment_wide > bound;
    o_early <= moment_wide < -bound;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      ready_r <= '0;
    end else begin
      ready_r <= {ready_r[STAGES-2:0], 1'b1};
    end
  end

  assign o_ready = ready_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_side :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> !(o_late && o_early));
`endif

endmodule
