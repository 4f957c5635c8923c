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

  // One FIFO entry per cycle of the loop from a pop to the beat it frees
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FIFO_GROUP_BITS = 64;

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
  logic [PTR_W-1:0] tail_r;  // next RAM word to write
  logic [PTR_W-1:0] tail_nxt;
  logic [PTR_W-1:0] read_r;  // next RAM word to read
  logic [PTR_W-1:0] read_nxt;
  logic [OCCUPANCY_W-1:0] count_r;  // blocks written and not yet accepted
  logic [OCCUPANCY_W-1:0] count_nxt;
  logic [OCCUPANCY_W-1:0] stored_r;  // blocks in the RAM not yet read
  logic [OCCUPANCY_W-1:0] stored_nxt;
  logic [CREDIT_W-1:0] credit_r;  // FIFO entries free of data and reads
  logic [CREDIT_W-1:0] credit_nxt;
  logic flight_r;  // read address held in the RAM wrapper
  logic disc_pending_r;
  logic disc_pending_nxt;
  logic slip_pending_r;
  logic slip_pending_nxt;
  logic drop_r;

  logic tvalid;
  logic pop;
  logic keep;
  logic full;
  logic arrive;
  logic write;
  logic drop;
  logic issue;

  logic [ENTRY_W-1:0] wr_entry;
  logic [ENTRY_W-1:0] wr_entry_r;
  logic [LLR_BITS-1:0] llr_masked;
  logic [ENTRY_W-1:0] rd_entry;
  logic [ENTRY_W-1:0] head_entry;

  // HANDSHAKE AND ARRIVAL
  assign pop = tvalid && i_tready;
  assign keep = tvalid && !i_tready;
  assign full = (count_r == OCCUPANCY_W'(DEPTH));
  assign arrive = i_valid && !i_soft_rst;
  assign write = arrive && !full;
  assign drop = arrive && full;

  // A read needs only registers, so i_tready reaches no RAM address or enable
  assign issue = (stored_r != '0) && (credit_r != '0);

  // QUEUE UPDATE
  always_comb begin
    tail_nxt = tail_r + PTR_W'(write);
    read_nxt = read_r + PTR_W'(issue);
    count_nxt = count_r + OCCUPANCY_W'(write) - OCCUPANCY_W'(pop);
    stored_nxt = stored_r + OCCUPANCY_W'(write) - OCCUPANCY_W'(issue);
    credit_nxt = credit_r + CREDIT_W'(pop) - CREDIT_W'(issue);
    disc_pending_nxt = disc_pending_r;
    slip_pending_nxt = slip_pending_r;

    if (i_soft_rst) begin
      // Keep only a presented beat that was not accepted, cancel the reads
      read_nxt = tail_r;
      count_nxt = OCCUPANCY_W'(keep);
      stored_nxt = '0;
      credit_nxt = CREDIT_W'(FIFO_DEPTH) - CREDIT_W'(keep);
      disc_pending_nxt = 1'b1;
      slip_pending_nxt = 1'b0;
    end else if (write) begin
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
      tail_r <= '0;
      read_r <= '0;
      count_r <= '0;
      stored_r <= '0;
      credit_r <= CREDIT_W'(FIFO_DEPTH);
      flight_r <= 1'b0;
      disc_pending_r <= 1'b1;
      slip_pending_r <= 1'b0;
      drop_r <= 1'b0;
    end else begin
      tail_r <= tail_nxt;
      read_r <= read_nxt;
      count_r <= count_nxt;
      stored_r <= stored_nxt;
      credit_r <= credit_nxt;
      flight_r <= issue && !i_soft_rst;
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

  // The wrapper takes the write data one cycle after the write address
  always_ff @(posedge i_clk) begin
    wr_entry_r <= wr_entry;
  end

  // RAM
  bqk_ram_1r1w #(
      .WIDTH        (ENTRY_W),
      .DEPTH        (DEPTH),
      .ADDRESS_STAGE(1'b1)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (write && i_rst_n),
      .i_wr_addr(tail_r),
      .i_wr_data(wr_entry_r),
      .i_rd_en  (issue && i_rst_n),
      .i_rd_addr(read_r),
      .o_rd_data(rd_entry)
  );

  // PORT FIFO
  bqk_out_fifo #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (FIFO_DEPTH),
      .GROUP_BITS(FIFO_GROUP_BITS)
  ) u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_soft_rst (i_soft_rst),
      .i_push_next(flight_r),
      .i_data     (rd_entry),
      .o_valid    (tvalid),
      .i_ready    (i_tready),
      .o_data     (head_entry)
  );

  // STREAM PORT
  assign o_tvalid = tvalid && i_rst_n;
  assign o_tdata  = TDATA_W'(head_entry[LLR_BITS-1:0]);
  assign o_tlast  = 1'b1;

  // Control sidebands are zero without a beat, because the FIFO entries are
  // not reset and would leave them unknown after reset
  always_comb begin
    o_tkeep = '0;
    o_tuser = '0;
    if (o_tvalid) begin
      o_tkeep = head_entry[ENTRY_QAM64] ? TKEEP_QAM64 : TKEEP_QAM16;
      o_tuser[TUSER_DISC] = head_entry[ENTRY_DISC];
      o_tuser[TUSER_SLIP] = head_entry[ENTRY_SLIP];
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
  logic [CREDIT_W-1:0] fifo_count;
  logic flight_data_r;  // read data on rd_entry

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_data_r <= 1'b0;
    end else begin
      flight_data_r <= flight_r && !i_soft_rst;
    end
  end

  assign fifo_count = CREDIT_W'(u_fifo.count_r);

  assert property (count_r <= OCCUPANCY_W'(DEPTH))
  else $error("bqk_out: occupancy above depth");

  assert property (PTR_W'(tail_r - read_r) == PTR_W'(stored_r))
  else $error("bqk_out: RAM pointers disagree with occupancy");

  assert property (OCCUPANCY_W'(credit_r) + OCCUPANCY_W'(fifo_count) + OCCUPANCY_W'(flight_r)
                   + OCCUPANCY_W'(flight_data_r) == OCCUPANCY_W'(FIFO_DEPTH))
  else $error("bqk_out: credits disagree with the FIFO and the reads in flight");

  assert property (count_r == stored_r + OCCUPANCY_W'(fifo_count) + OCCUPANCY_W'(flight_r)
                   + OCCUPANCY_W'(flight_data_r))
  else $error("bqk_out: occupancy disagrees with the RAM, the reads and the FIFO");

  assert property (issue |-> stored_r != '0 && credit_r != '0)
  else $error("bqk_out: read of an empty RAM or without a credit");

  assert property (!(write && full))
  else $error("bqk_out: write into a full queue");

  assert property (i_soft_rst |-> !write)
  else $error("bqk_out: write during soft reset");

  assert property (i_rst_n && i_soft_rst |=> count_r <= 1)
  else $error("bqk_out: soft reset left more than the presented beat");

  assert property (o_drop |-> $past(i_valid && full))
  else $error("bqk_out: drop without a block");

  // No RAM word is read at the edge it is written
  assert property (issue && write |-> read_r != tail_r)
  else $error("bqk_out: read of the word being written");
`endif

endmodule
