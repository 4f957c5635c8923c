// Port FIFO of the output buffer, with its select registers copied per bit group.
module bqk_out_fifo #(
    parameter int unsigned WIDTH      = 64,
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned GROUP_BITS = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // Fill side, announced one cycle ahead of its data
    input logic             i_push_next,
    input logic [WIDTH-1:0] i_data,

    // Port side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // SIZES
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned GROUPS = (WIDTH + GROUP_BITS - 1) / GROUP_BITS;

  // STATE
  logic [PTR_W-1:0] head_r;  // oldest entry
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;  // next entry to fill
  logic [PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic valid_r;
  logic valid_nxt;
  logic push_r;  // i_data is written at this edge
  logic push_nxt;

  logic pop;
  logic keep;
  logic [DEPTH-1:0] fill_nxt;

  // POINTERS
  assign pop  = valid_r && i_ready;
  assign keep = valid_r && !i_ready;

  // A fill that was announced before a soft reset still writes its entry at
  // the reset edge. The entry is outside the kept head, because every fill
  // holds a credit of the caller, and the pointers below drop it.
  always_comb begin
    head_nxt = head_r + PTR_W'(pop);
    if (i_soft_rst) begin
      count_nxt = COUNT_W'(keep);
      tail_nxt  = head_nxt + PTR_W'(keep);
    end else begin
      count_nxt = count_r + COUNT_W'(push_r) - COUNT_W'(pop);
      tail_nxt  = tail_r + PTR_W'(push_r);
    end
    valid_nxt = count_nxt != '0;
    push_nxt  = i_push_next && !i_soft_rst;
  end

  always_comb begin
    fill_nxt = '0;
    fill_nxt[tail_nxt] = push_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      valid_r <= 1'b0;
      push_r  <= 1'b0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
      valid_r <= valid_nxt;
      push_r  <= push_nxt;
    end
  end

  assign o_valid = valid_r;

  // ENTRY GROUPS
  // Each group keeps its own copy of the fill, select and valid registers,
  // so that no select or enable net drives more than GROUP_BITS bits and
  // i_ready drives one gate per group. The keep attribute stops synthesis
  // from joining the equal copies.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int unsigned FIRST = group * GROUP_BITS;
    localparam int unsigned BITS = (FIRST + GROUP_BITS <= WIDTH) ? GROUP_BITS : WIDTH - FIRST;

    (* keep *) logic [DEPTH-1:0] fill_r;  // entry written at this edge
    (* keep *) logic [DEPTH-1:0] select_r;  // oldest entry, one-hot
    (* keep *) logic valid_copy_r;

    logic [BITS-1:0] entry[DEPTH];
    logic [BITS-1:0] data;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fill_r <= '0;
        select_r <= DEPTH'(1);
        valid_copy_r <= 1'b0;
      end else begin
        fill_r <= fill_nxt;
        valid_copy_r <= valid_nxt;
        if (valid_copy_r && i_ready) begin
          select_r <= {select_r[DEPTH-2:0], select_r[DEPTH-1]};
        end
      end
    end

    // Storage
    for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (fill_r[slot]) begin
          entry[slot] <= i_data[FIRST+:BITS];
        end
      end
    end

    // Head select
    always_comb begin
      data = '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        data = data | (entry[slot] & {BITS{select_r[slot]}});
      end
    end

    assign o_data[FIRST+:BITS] = data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("bqk_out_fifo: DEPTH must be a power of two");
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (count_r <= COUNT_W'(DEPTH))
  else $error("bqk_out_fifo: occupancy above depth");

  assert property (valid_r == (count_r != '0))
  else $error("bqk_out_fifo: valid disagrees with occupancy");

  assert property (PTR_W'(tail_r - head_r) == PTR_W'(count_r))
  else $error("bqk_out_fifo: pointers disagree with occupancy");

  assert property (push_r |-> count_r < COUNT_W'(DEPTH))
  else $error("bqk_out_fifo: fill into a full FIFO");

  assert property (push_r |-> !$isunknown(i_data))
  else $error("bqk_out_fifo: unknown fill data");

  assert property (i_rst_n && valid_r && !i_ready |=> valid_r && $stable(o_data))
  else $error("bqk_out_fifo: head changed while stalled");

  assert property ($onehot(g_group[0].select_r) && g_group[0].select_r[head_r])
  else $error("bqk_out_fifo: head select disagrees with the head pointer");

  assert property (g_group[0].fill_r == (push_r ? DEPTH'(1) << tail_r : '0))
  else $error("bqk_out_fifo: fill select disagrees with the tail pointer");

  for (genvar group = 1; group < GROUPS; group++) begin : g_copy
    assert property (g_group[group].select_r == g_group[0].select_r
                     && g_group[group].fill_r == g_group[0].fill_r
                     && g_group[group].valid_copy_r == valid_r)
    else $error("bqk_out_fifo: group copies disagree");
  end
`endif

endmodule
