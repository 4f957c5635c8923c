// Half-band 2x interpolator of the intensity ahead of the log unit.
module bqk_interp
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_soft_rst,
    input  logic                          i_valid,
    input  logic                          i_apply,
    input  logic [  LANES-1:0][INT_W-1:0] i_int,
    output logic                          o_valid,
    output logic                          o_apply,
    output logic [2*LANES-1:0][INT_W-1:0] o_int
);

  // WINDOW GEOMETRY
  localparam int unsigned PAIRS = 3;
  localparam int unsigned REACH_BACK = PAIRS - 1;  // x[n-m] down to x[n-2]
  localparam int unsigned REACH_AHEAD = PAIRS;  // x[n+1+m] up to x[n+3]
  localparam int unsigned BACK = (REACH_BACK + LANES - 1) / LANES;
  localparam int unsigned AHEAD = (REACH_AHEAD + LANES - 1) / LANES;
  localparam int unsigned WINDOW = REACH_BACK + (AHEAD + 1) * LANES;
  localparam int unsigned SLOTS = BACK + 1 + AHEAD;
  localparam int unsigned LANE_STAGES = 3;  // pair sums, tree, final add
  localparam int unsigned LATENCY = AHEAD + 1 + LANE_STAGES;

  // SAMPLE WINDOW
  // Position 0 is the oldest sample. The centre block starts at position REACH_BACK.
  logic [WINDOW-1:0][INT_W-1:0] window_r;

  always_ff @(posedge i_clk) begin
    window_r <= {i_int, window_r[WINDOW-1:LANES]};
  end

  // SLOT VALID BITS
  logic [SLOTS-1:0] slot_valid_r;
  logic [SLOTS-1:0] slot_valid_nxt;
  logic             window_valid;

  assign slot_valid_nxt = {slot_valid_r[SLOTS-2:0], i_valid};
  assign window_valid   = &slot_valid_r;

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
    logic [PAIRS-1:0][INT_W-1:0] early;
    logic [PAIRS-1:0][INT_W-1:0] late;

    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      assign early[pair] = window_r[REACH_BACK+lane-pair];
      assign late[pair]  = window_r[REACH_BACK+lane+1+pair];
    end

    bqk_halfband_lane #(
        .DECIMATOR(1'b0),
        .PAIRS    (PAIRS),
        .SAMPLE_W (INT_W)
    ) u_lane (
        .i_clk   (i_clk),
        .i_early (early),
        .i_late  (late),
        .i_centre(window_r[REACH_BACK+lane]),
        .o_centre(o_int[2*lane]),
        .o_sample(o_int[2*lane+1])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_apply);

  a_valid_after_soft_reset :
  assert property (@(posedge i_clk) i_soft_rst |=> !o_valid);

  a_flags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_valid, o_apply}));

  a_int_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_int));

  a_apply_delay :
  assert property (@(posedge i_clk) i_rst_n [* LATENCY + 1] |-> o_apply == $past(i_apply, LATENCY));

  // Every slot of the window was offered as valid.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    a_window_slot_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
        i_valid, LATENCY - AHEAD + slot
    ));
  end
`endif

endmodule
