// Saturating event counters of the register unit.
module bqk_regs_counters
  import bqk_pkg::*;
#(
    parameter int unsigned CLIP_INC_W  = 8,
    parameter int unsigned FLOOR_INC_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Increments of this cycle
    input logic [ CLIP_INC_W-1:0] i_clip_count,
    input logic [FLOOR_INC_W-1:0] i_floor_count,
    input logic                   i_lost_valid,
    input logic                   i_drop,
    input logic                   i_slip,
    input logic                   i_mode_change,

    output logic [COUNT_W-1:0] o_clip_count,
    output logic [COUNT_W-1:0] o_floor_count,
    output logic [COUNT_W-1:0] o_lost_valid_count,
    output logic [COUNT_W-1:0] o_drop_count,
    output logic [COUNT_W-1:0] o_slip_count,
    output logic [COUNT_W-1:0] o_mode_change_count
);

  // COUNTER ORDER
  typedef enum int unsigned {
    CLIP,
    FLOOR,
    LOST_VALID,
    DROP,
    SLIP,
    MODE_CHANGE,
    COUNTERS
  } counter_e;

  localparam int unsigned INC_W = (CLIP_INC_W > FLOOR_INC_W) ? CLIP_INC_W : FLOOR_INC_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNTERS-1:0][  INC_W-1:0] increment;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_r;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_nxt;

  assign increment[CLIP] = INC_W'(i_clip_count);
  assign increment[FLOOR] = INC_W'(i_floor_count);
  assign increment[LOST_VALID] = INC_W'(i_lost_valid);
  assign increment[DROP] = INC_W'(i_drop);
  assign increment[SLIP] = INC_W'(i_slip);
  assign increment[MODE_CHANGE] = INC_W'(i_mode_change);

  // SATURATING ADD
  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      logic [COUNT_W:0] sum;
      sum = {1'b0, count_r[counter]} + (COUNT_W + 1)'(increment[counter]);
      if (i_clear) begin
        count_nxt[counter] = COUNT_W'(increment[counter]);
      end else if (sum[COUNT_W]) begin
        count_nxt[counter] = COUNT_MAX;
      end else begin
        count_nxt[counter] = sum[COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  assign o_clip_count = count_r[CLIP];
  assign o_floor_count = count_r[FLOOR];
  assign o_lost_valid_count = count_r[LOST_VALID];
  assign o_drop_count = count_r[DROP];
  assign o_slip_count = count_r[SLIP];
  assign o_mode_change_count = count_r[MODE_CHANGE];

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_check
    assert property (i_rst_n && !i_clear |=> count_r[counter] >= $past(count_r[counter]))
    else $error("bqk_regs_counters: counter %0d went down without a clear", counter);

    assert property (i_rst_n && i_clear |=> count_r[counter] == $past(count_nxt[counter]))
    else $error("bqk_regs_counters: clear did not load the increment of counter %0d", counter);

    assert property (i_clear |-> count_nxt[counter] == COUNT_W'(increment[counter]))
    else $error("bqk_regs_counters: clear does not select the increment of counter %0d", counter);
  end
`endif

endmodule
