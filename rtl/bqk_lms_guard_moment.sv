// First moments of the tap energies about the centre tap, one sum per tap group.
module bqk_lms_guard_moment
  import bqk_pkg::*;
#(
    parameter int unsigned ENERGY_W = 2 * TAP_W + 1,
    parameter int unsigned MOMENT_W = 32,
    parameter int unsigned GROUPS   = 5
) (
    input  logic [FFE_TAPS-1:0][ENERGY_W-1:0] i_energy,
    output logic [  GROUPS-1:0][MOMENT_W-1:0] o_moment
);

  localparam int unsigned CENTRE = FFE_TAPS / 2;
  localparam int unsigned GROUP_TAPS = FFE_TAPS / GROUPS;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic signed [MOMENT_W-1:0] moment;
      moment = '0;
      for (int n = 0; n < GROUP_TAPS; n++) begin
        int t;
        t = g * GROUP_TAPS + n;
        moment = moment + (t - int'(CENTRE)) * $signed(MOMENT_W'(i_energy[t]));
      end
      o_moment[g] = moment;
    end
  end

endmodule
