// Hilbert FIR from log amplitude to phase in turns, one direct-form filter per lane.
module bqk_hilbert
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_soft_rst,
    input  logic                          i_valid,
    input  logic                          i_apply,
    input  logic [LANES-1:0][  LOG_W-1:0] i_log,
    output logic                          o_valid,
    output logic                          o_apply,
    output logic [LANES-1:0][PHASE_W-1:0] o_phase
);

  // WINDOW GEOMETRY
  localparam int unsigned REACH = 31;  // largest tap offset
  localparam int unsigned TAP_COUNT = (REACH + 1) / 2;
  localparam int unsigned SPAN = (REACH + LANES - 1) / LANES;  // blocks each side of the centre
  localparam int unsigned WINDOW = REACH + (SPAN + 1) * LANES;
  localparam int unsigned SLOTS = 2 * SPAN + 1;
  localparam int unsigned LATENCY = hilbert_latency(LANES);
  localparam int unsigned LANE_STAGES = 3;  // differences, tree, final add

  // SAMPLE WINDOW
  // Position 0 is the oldest sample. The centre block starts at position REACH.
  logic [WINDOW-1:0][LOG_W-1:0] window_r;

  always_ff @(posedge i_clk) begin
    window_r <= {i_log, window_r[WINDOW-1:LANES]};
  end

  // SLOT VALID BITS
  logic             accept;
  logic [SLOTS-1:0] slot_valid_r;
  logic [SLOTS-1:0] slot_valid_nxt;
  logic             window_valid;

  assign accept = i_valid & ~i_soft_rst;
  assign slot_valid_nxt = {slot_valid_r[SLOTS-2:0], accept};
  assign window_valid = &slot_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_nxt;
    end
  end

  // STAGE VALID BITS
  logic [LANE_STAGES-1:0] stage_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LANE_STAGES-2:0], window_valid};
    end
  end

  assign o_valid = stage_valid_r[LANE_STAGES-1];

  // APPLY TAG
  logic [LATENCY-1:0] apply_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_r <= '0;
    end else begin
      apply_r <= {apply_r[LATENCY-2:0], i_apply};
    end
  end

  assign o_apply = apply_r[LATENCY-1];

  // LANE FILTERS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [TAP_COUNT-1:0][LOG_W-1:0] early;
    logic [TAP_COUNT-1:0][LOG_W-1:0] late;

    for (genvar tap = 0; tap < TAP_COUNT; tap++) begin : g_tap
      assign early[tap] = window_r[REACH+lane-(2*tap+1)];
      assign late[tap]  = window_r[REACH+lane+(2*tap+1)];
    end

    bqk_hilbert_lane #(
        .TAP_COUNT(TAP_COUNT)
    ) u_lane (
        .i_clk  (i_clk),
        .i_early(early),
        .i_late (late),
        .o_phase(o_phase[lane])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (LATENCY != SPAN + 1 + LANE_STAGES) begin : g_latency_error
    $error("hilbert_latency(%0d) = %0d does not match the pipeline", LANES, LATENCY);
  end

  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_apply);

  a_valid_after_soft_reset :
  assert property (@(posedge i_clk) i_soft_rst |=> !o_valid);

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_apply}));

  a_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_phase));

  a_apply_delay :
  assert property (@(posedge i_clk) i_rst_n [* LATENCY + 1] |-> o_apply == $past(i_apply, LATENCY));

  // Every slot of the window was offered as valid.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_window_slot_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
        i_valid, LATENCY - SPAN + slot
    ));
  end
`endif

endmodule
