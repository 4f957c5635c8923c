// AXI4-Stream LLR output with an 8-block elastic buffer.
module bqk_out
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // LLR blocks
    input logic                                  i_valid,
    input logic [symbols(LANES)*SYMBOL_BITS-1:0] i_llr,
    input logic                                  i_qam64,
    input logic                                  i_disc,
    input logic                                  i_slip,

    // AXI4-Stream
    output logic                        o_tvalid,
    input  logic                        i_tready,
    output logic [  tdata_w(LANES)-1:0] o_tdata,
    output logic [tdata_w(LANES)/8-1:0] o_tkeep,
    output logic                        o_tlast,
    output logic [         TUSER_W-1:0] o_tuser,

    output logic o_drop
);

  // SIZES
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned LLR_BITS = SYMBOLS * SYMBOL_BITS;
  localparam int unsigned LLR_BITS_QAM16 = SYMBOLS * 4 * LLR_W;
  localparam int unsigned TDATA_W = tdata_w(LANES);
  localparam int unsigned TKEEP_W = TDATA_W / 8;
  localparam int unsigned KEEP_QAM16 = (LLR_BITS_QAM16 + 7) / 8;
  localparam int unsigned KEEP_QAM64 = (LLR_BITS + 7) / 8;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned OCCUPANCY_W = $clog2(DEPTH + 1);
  localparam int unsigned ENTRY_W = LLR_BITS + 3;

  // Entry fields
  localparam int unsigned ENTRY_QAM64 = LLR_BITS;
  localparam int unsigned ENTRY_DISC = LLR_BITS + 1;
  localparam int unsigned ENTRY_SLIP = LLR_BITS + 2;

  localparam logic [LLR_BITS-1:0] QAM16_MASK = {
    {(LLR_BITS - LLR_BITS_QAM16) {1'b0}}, {LLR_BITS_QAM16{1'b1}}
  };
  localparam logic [TKEEP_W-1:0] TKEEP_QAM16 = {
    {(TKEEP_W - KEEP_QAM16) {1'b0}}, {KEEP_QAM16{1'b1}}
  };
  localparam logic [TKEEP_W-1:0] TKEEP_QAM64 = {
    {(TKEEP_W - KEEP_QAM64) {1'b0}}, {KEEP_QAM64{1'b1}}
  };

  // STATE
  logic [PTR_W-1:0] head_r;  // oldest entry
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;  // next free entry
  logic [PTR_W-1:0] tail_nxt;
  logic [OCCUPANCY_W-1:0] count_r;  // entries written and not yet accepted
  logic [OCCUPANCY_W-1:0] count_nxt;
  logic tvalid_r;
  logic tvalid_nxt;
  logic disc_pending_r;
  logic disc_pending_nxt;
  logic slip_pending_r;
  logic slip_pending_nxt;
  logic drop_r;

  logic pop;
  logic full;
  logic arrive;
  logic write;
  logic drop;
  logic [OCCUPANCY_W-1:0] count_after_pop;

  logic [ENTRY_W-1:0] wr_entry;
  logic [LLR_BITS-1:0] llr_masked;
  logic rd_en;
  logic [ENTRY_W-1:0] rd_entry;

  // HANDSHAKE AND ARRIVAL
  assign pop = tvalid_r && i_tready;
  assign full = (count_r == OCCUPANCY_W'(DEPTH));
  assign arrive = i_valid && !i_soft_rst;
  assign write = arrive && !full;
  assign drop = arrive && full;
  assign count_after_pop = count_r - OCCUPANCY_W'(pop);

  // QUEUE UPDATE
  always_comb begin
    head_nxt = head_r + PTR_W'(pop);
    tail_nxt = tail_r;
    count_nxt = count_after_pop;
    tvalid_nxt = count_after_pop != '0;
    disc_pending_nxt = disc_pending_r;
    slip_pending_nxt = slip_pending_r;

    if (i_soft_rst) begin
      // Keep only a presented beat that was not accepted
      count_nxt = OCCUPANCY_W'(tvalid_r && !pop);
      tvalid_nxt = tvalid_r && !pop;
      tail_nxt = head_nxt + PTR_W'(tvalid_r && !pop);
      disc_pending_nxt = 1'b1;
      slip_pending_nxt = 1'b0;
    end else if (write) begin
      tail_nxt = tail_r + 1'b1;
      count_nxt = count_after_pop + 1'b1;
      disc_pending_nxt = 1'b0;
      slip_pending_nxt = 1'b0;
    end else begin
      // Dropped block or invalid slot
      disc_pending_nxt = 1'b1;
      slip_pending_nxt = slip_pending_r || i_slip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      tvalid_r <= 1'b0;
      disc_pending_r <= 1'b1;
      slip_pending_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
      tvalid_r <= tvalid_nxt;
      disc_pending_r <= disc_pending_nxt;
      slip_pending_r <= slip_pending_nxt;
      drop_r <= drop;
    end
  end

  // ENTRY WRITE
  assign llr_masked = i_qam64 ? i_llr : (i_llr & QAM16_MASK);

  always_comb begin
    wr_entry = '0;
    wr_entry[LLR_BITS-1:0] = llr_masked;
    wr_entry[ENTRY_QAM64] = i_qam64;
    wr_entry[ENTRY_DISC] = disc_pending_r || i_disc;
    wr_entry[ENTRY_SLIP] = slip_pending_r || i_slip;
  end

  // HEAD READ
  // The head is read again every cycle, so a stalled beat needs no hold
  // register. The read is skipped only when it would hit the entry being
  // written, and then the port is not valid in the next cycle.
  assign rd_en = i_rst_n && !(write && (tail_r == head_nxt));

  bqk_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write && i_rst_n),
      .i_wr_addr(tail_r),
      .i_wr_data(wr_entry),
      .i_rd_en  (rd_en),
      .i_rd_addr(head_nxt),
      .o_rd_data(rd_entry)
  );

  // STREAM PORT
  assign o_tvalid = tvalid_r && i_rst_n;
  assign o_tdata = TDATA_W'(rd_entry[LLR_BITS-1:0]);
  assign o_tlast = 1'b1;

  // Control sidebands are zero without a beat, because the entry at the head
  // is not reset and would leave them unknown after reset
  always_comb begin
    o_tkeep = '0;
    o_tuser = '0;
    if (o_tvalid) begin
      o_tkeep = rd_entry[ENTRY_QAM64] ? TKEEP_QAM64 : TKEEP_QAM16;
      o_tuser[TUSER_DISC] = rd_entry[ENTRY_DISC];
      o_tuser[TUSER_SLIP] = rd_entry[ENTRY_SLIP];
    end
  end
  assign o_drop = drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Stream handshake
  assert property (o_tvalid && !i_tready |=> o_tvalid)
  else $error("bqk_out: TVALID dropped before TREADY");

  assert property (o_tvalid && !i_tready |=> $stable(o_tdata))
  else $error("bqk_out: TDATA changed while stalled");

  assert property (o_tvalid && !i_tready |=> $stable(o_tkeep) && $stable(o_tuser))
  else $error("bqk_out: TKEEP or TUSER changed while stalled");

  assert property (!$isunknown(o_tvalid))
  else $error("bqk_out: TVALID unknown");

  assert property (o_tvalid |-> !$isunknown(o_tuser) && !$isunknown(o_tkeep))
  else $error("bqk_out: beat flags unknown");

  // Occupancy
  assert property (count_r <= OCCUPANCY_W'(DEPTH))
  else $error("bqk_out: occupancy above depth");

  assert property (PTR_W'(tail_r - head_r) == PTR_W'(count_r))
  else $error("bqk_out: pointers disagree with occupancy");

  assert property (tvalid_r |-> count_r != '0)
  else $error("bqk_out: TVALID on an empty queue");

  assert property (!(write && full))
  else $error("bqk_out: write into a full queue");

  assert property (i_soft_rst |-> !write)
  else $error("bqk_out: write during soft reset");

  assert property (i_soft_rst |=> count_r <= 1)
  else $error("bqk_out: soft reset left more than the presented beat");

  assert property (o_drop |-> $past(i_valid && full))
  else $error("bqk_out: drop without a block");

  // A skipped read only happens when the next cycle shows no beat
  assert property (!rd_en |=> !tvalid_r)
  else $error("bqk_out: beat presented after a skipped read");
`endif

endmodule
