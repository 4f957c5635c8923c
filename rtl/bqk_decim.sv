// Half-band 2x decimator of the baseband field ahead of the equalizer.
module bqk_decim
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          VOLTERRA = 1'b0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_soft_rst,
    input  logic                            i_valid,
    input  logic                            i_apply,
    input  logic [2*LANES-1:0][FIELD_W-1:0] i_i,
    input  logic [2*LANES-1:0][FIELD_W-1:0] i_q,
    input  logic [THETA_W-1:0]              i_theta,
    input  logic [ FREQ_W-1:0]              i_freq,
    output logic                            o_valid,
    output logic                            o_apply,
    output logic [  LANES-1:0][FIELD_W-1:0] o_i,
    output logic [  LANES-1:0][FIELD_W-1:0] o_q,
    output logic [THETA_W-1:0]              o_theta,
    output logic [ FREQ_W-1:0]              o_freq
);

  // WINDOW GEOMETRY
  localparam int unsigned IN_LANES = 2 * LANES;
  localparam int unsigned PAIRS = 2;
  localparam int unsigned REACH = 2 * PAIRS - 1;  // odd offsets 1 and 3
  localparam int unsigned SPAN = (REACH + IN_LANES - 1) / IN_LANES;  // blocks each side
  localparam int unsigned WINDOW = REACH + (SPAN + 1) * IN_LANES;
  localparam int unsigned SLOTS = 2 * SPAN + 1;
  localparam int unsigned LANE_STAGES = 3;  // pair sums, tree, final add
  localparam int unsigned LATENCY = SPAN + 1 + LANE_STAGES;

  // SAMPLE WINDOWS
  // Position 0 is the oldest sample. The centre block starts at position REACH.
  logic [WINDOW-1:0][FIELD_W-1:0] window_i_r;
  logic [WINDOW-1:0][FIELD_W-1:0] window_q_r;

  always_ff @(posedge i_clk) begin
    window_i_r <= {i_i, window_i_r[WINDOW-1:IN_LANES]};
    window_q_r <= {i_q, window_q_r[WINDOW-1:IN_LANES]};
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

  // NCO PHASE AND WORD
  if (VOLTERRA) begin : g_volterra
    logic [LATENCY-1:0][THETA_W-1:0] theta_r;
    logic [LATENCY-1:0][ FREQ_W-1:0] freq_r;

    always_ff @(posedge i_clk) begin
      theta_r <= {theta_r[LATENCY-2:0], i_theta};
      freq_r  <= {freq_r[LATENCY-2:0], i_freq};
    end

    assign o_theta = theta_r[LATENCY-1];
    assign o_freq  = freq_r[LATENCY-1];

`ifndef SYNTHESIS
    // The line has no reset, so the check waits one cycle more than it is
    // long, past the first edge of the simulation.
    a_phase_delay :
    assert property (@(posedge i_clk) 1'b1 [* LATENCY + 2] |-> {o_theta, o_freq} === $past(
        {i_theta, i_freq}, LATENCY
    ))
    else $error("NCO phase and word not delayed with their block");
`endif
  end else begin : g_no_volterra
    // verilator lint_off UNUSEDSIGNAL
    // The phase and word travel only for the kernel
    logic unused_phase;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_phase = ^{i_theta, i_freq};
    assign o_theta = '0;
    assign o_freq = '0;
  end

  // LANE FILTERS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned CENTRE = REACH + 2 * lane;
    logic [PAIRS-1:0][FIELD_W-1:0] early_i;
    logic [PAIRS-1:0][FIELD_W-1:0] late_i;
    logic [PAIRS-1:0][FIELD_W-1:0] early_q;
    logic [PAIRS-1:0][FIELD_W-1:0] late_q;
    // The decimator takes no delayed centre sample out of its lanes.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FIELD_W-1:0] centre_i;
    logic [FIELD_W-1:0] centre_q;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
      assign early_i[pair] = window_i_r[CENTRE-(2*pair+1)];
      assign late_i[pair]  = window_i_r[CENTRE+(2*pair+1)];
      assign early_q[pair] = window_q_r[CENTRE-(2*pair+1)];
      assign late_q[pair]  = window_q_r[CENTRE+(2*pair+1)];
    end

    bqk_halfband_lane #(
        .DECIMATOR(1'b1),
        .PAIRS    (PAIRS),
        .SAMPLE_W (FIELD_W)
    ) u_lane_i (
        .i_clk   (i_clk),
        .i_early (early_i),
        .i_late  (late_i),
        .i_centre(window_i_r[CENTRE]),
        .o_centre(centre_i),
        .o_sample(o_i[lane])
    );

    bqk_halfband_lane #(
        .DECIMATOR(1'b1),
        .PAIRS    (PAIRS),
        .SAMPLE_W (FIELD_W)
    ) u_lane_q (
        .i_clk   (i_clk),
        .i_early (early_q),
        .i_late  (late_q),
        .i_centre(window_q_r[CENTRE]),
        .o_centre(centre_q),
        .o_sample(o_q[lane])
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

  a_field_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_i, o_q}));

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
