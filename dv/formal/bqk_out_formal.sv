module bqk_out_formal
  import bqk_pkg::*;
#(
    parameter int unsigned LANES = 14,
    parameter int unsigned SEQ_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,

    // Upstream, the payload below SEQ_W is the slot number
    input logic                                  i_valid,
    input logic [symbols(LANES)*SYMBOL_BITS-1:0] i_llr,
    input logic                                  i_qam64,
    input logic                                  i_disc,
    input logic                                  i_slip,

    // Sink
    input logic i_tready,

    // Slot number loaded at reset
    input logic [SEQ_W-1:0] i_seq_start
);

  // SIZES
  localparam int unsigned SYMBOLS = symbols(LANES);
  localparam int unsigned LLR_BITS = SYMBOLS * SYMBOL_BITS;
  localparam int unsigned TDATA_W = tdata_w(LANES);
  localparam int unsigned TKEEP_W = TDATA_W / 8;
  localparam int unsigned KEEP_QAM16 = (SYMBOLS * 4 * LLR_W + 7) / 8;
  localparam int unsigned KEEP_QAM64 = (LLR_BITS + 7) / 8;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = 3;
  localparam int unsigned OCCUPANCY_W = 4;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned SINCE_W = 2;

  // A block can be presented from this many cycles after the cycle it arrives in
  localparam int unsigned LATENCY = 4;
  localparam logic [SINCE_W-1:0] SINCE_READY = SINCE_W'(LATENCY - 1);

  // A block waits at most this many cycles with TREADY high before it leaves
  localparam logic [AGE_W-1:0] PROGRESS_BOUND = AGE_W'(DEPTH - 1);

  // Implementation sizes for the lemmas
  localparam int unsigned ENTRY_W = LLR_BITS + 3;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned GROUP_BITS = 64;
  localparam int unsigned FLAG_GROUP = LLR_BITS / GROUP_BITS;
  localparam int unsigned FLAG_OFFSET = LLR_BITS % GROUP_BITS;

  localparam logic [TKEEP_W-1:0] TKEEP_QAM16 = TKEEP_W'((1 << KEEP_QAM16) - 1);
  localparam logic [TKEEP_W-1:0] TKEEP_QAM64 = TKEEP_W'((1 << KEEP_QAM64) - 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic             qam64;
    logic             slip;
    logic             disc;
  } entry_t;

  // DESIGN UNDER TEST
  logic                tvalid;
  logic [ TDATA_W-1:0] tdata;
  logic [ TKEEP_W-1:0] tkeep;
  logic                tlast;
  logic [ TUSER_W-1:0] tuser;
  logic                drop;
  logic [LLR_BITS-1:0] llr;
  logic [   SEQ_W-1:0] slot_seq;

  assign llr = {i_llr[LLR_BITS-1:SEQ_W], slot_seq};

  bqk_out #(
      .LANES(LANES)
  ) dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_soft_rst(i_soft_rst),
      .i_valid   (i_valid),
      .i_llr     (llr),
      .i_qam64   (i_qam64),
      .i_disc    (i_disc),
      .i_slip    (i_slip),
      .o_tvalid  (tvalid),
      .i_tready  (i_tready),
      .o_tdata   (tdata),
      .o_tkeep   (tkeep),
      .o_tlast   (tlast),
      .o_tuser   (tuser),
      .o_drop    (drop)
  );

  // QUEUE MODEL
  // Every slot gets its own number, valid or not, so a block that should
  // have been dropped or flushed cannot pass for a later one.
  entry_t                   queue           [DEPTH];
  logic   [      AGE_W-1:0] age             [DEPTH];
  logic   [    SINCE_W-1:0] since           [DEPTH];
  logic   [      PTR_W-1:0] head;
  logic   [OCCUPANCY_W-1:0] count;
  logic                     disc_pending;
  logic                     slip_pending;

  logic                     pop;
  logic                     arrive;
  logic                     full;
  logic                     write;
  logic                     keep_head;
  logic   [OCCUPANCY_W-1:0] count_after_pop;
  logic   [      PTR_W-1:0] head_after_pop;
  logic                     eligible;
  entry_t                   head_entry;
  entry_t                   new_entry;

  assign pop = tvalid && i_tready;
  assign arrive = i_valid && !i_soft_rst;
  assign full = count == OCCUPANCY_W'(DEPTH);
  assign write = arrive && !full;
  assign keep_head = tvalid && !i_tready;
  assign count_after_pop = count - OCCUPANCY_W'(pop);
  assign head_after_pop = head + PTR_W'(pop);
  assign eligible = count != '0 && since[head] == SINCE_READY;
  assign head_entry = queue[head];

  always_comb begin
    new_entry.seq   = slot_seq;
    new_entry.qam64 = i_qam64;
    new_entry.slip  = slip_pending || i_slip;
    new_entry.disc  = disc_pending || i_disc;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_seq <= i_seq_start;
    end else begin
      slot_seq <= slot_seq + 1'b1;
    end
  end

  // Ages run in every slot, and a write starts its own slot from zero. The
  // age counts cycles with TREADY high, and since counts every cycle up to
  // the latency.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (write && PTR_W'(slot) == PTR_W'(head + count)) begin
        age[slot]   <= '0;
        since[slot] <= '0;
      end else begin
        if (i_tready && age[slot] != '1) begin
          age[slot] <= age[slot] + 1'b1;
        end
        if (since[slot] != SINCE_READY) begin
          since[slot] <= since[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head <= '0;
      count <= '0;
      disc_pending <= 1'b1;
      slip_pending <= 1'b0;
    end else if (i_soft_rst) begin
      head <= head_after_pop;
      count <= OCCUPANCY_W'(keep_head);
      disc_pending <= 1'b1;
      slip_pending <= 1'b0;
    end else if (write) begin
      queue[PTR_W'(head+count)] <= new_entry;
      head <= head_after_pop;
      count <= count_after_pop + 1'b1;
      disc_pending <= 1'b0;
      slip_pending <= 1'b0;
    end else begin
      head <= head_after_pop;
      count <= count_after_pop;
      disc_pending <= 1'b1;
      slip_pending <= slip_pending || i_slip;
    end
  end

`ifdef FORMAL

  // HISTORY FOR ONE-CYCLE CHECKS
  logic               past_rst_n;
  logic               past_stall;
  logic               past_drop;
  logic [TDATA_W-1:0] past_tdata;
  logic [TKEEP_W-1:0] past_tkeep;
  logic [TUSER_W-1:0] past_tuser;

  always_ff @(posedge i_clk) begin
    past_rst_n <= i_rst_n;
    past_stall <= i_rst_n && keep_head;
    past_drop  <= i_rst_n && arrive && full;
    past_tdata <= tdata;
    past_tkeep <= tkeep;
    past_tuser <= tuser;
  end

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    if (started) begin
      out_present : assert (tvalid == (i_rst_n && eligible));
      if (tvalid) begin
        out_order : assert (tdata[SEQ_W-1:0] == head_entry.seq);
        out_flags : assert (tuser == {head_entry.slip, head_entry.disc});
        out_keep : assert (tkeep == (head_entry.qam64 ? TKEEP_QAM64 : TKEEP_QAM16));
        out_last : assert (tlast);
      end
      if (tvalid && tuser[TUSER_SLIP]) begin
        out_slip_not_early : assert (head_entry.slip);
      end
      if (past_rst_n && i_rst_n && past_stall) begin
        out_hold :
        assert (tvalid && tdata == past_tdata && tkeep == past_tkeep && tuser == past_tuser);
      end
      if (past_rst_n) begin
        out_drop : assert (drop == past_drop);
      end
    end
  end

  // REACHABILITY
  logic past_soft_rst;

  always_ff @(posedge i_clk) begin
    past_soft_rst <= i_soft_rst;
  end

  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover_drop_while_popping : cover (arrive && full && pop);
      cover_slip_carried : cover (write && slip_pending && !i_slip);
      cover_soft_rst_holds_beat : cover (past_rst_n && past_soft_rst && past_stall && tvalid);
      cover_full_stall : cover (full && keep_head && i_soft_rst);
      cover_soft_rst_in_flight : cover (i_soft_rst && dut.flight_r && dut.u_fifo.push_r);
      cover_pop_after_stall : cover (past_stall && pop && count == OCCUPANCY_W'(DEPTH));
    end
  end

  // INDUCTION LEMMAS ON THE IMPLEMENTATION
  // These name internal state of the unit and only help the proof close.
  // Position p of the queue sits in the port FIFO for p below its count,
  // then in the RAM read data, then in the read held by the RAM wrapper, and
  // then in the RAM words from the read pointer on.
  logic [OCCUPANCY_W-1:0] fifo_count;
  logic [OCCUPANCY_W-1:0] fifo_reads;  // FIFO entries and reads in flight
  logic [      PTR_W-1:0] newest_word;

  assign fifo_count  = OCCUPANCY_W'(dut.u_fifo.count_r);
  assign fifo_reads  = fifo_count + OCCUPANCY_W'(dut.u_fifo.push_r) + OCCUPANCY_W'(dut.flight_r);
  assign newest_word = dut.tail_r - 1'b1;

  // Arrival of the oldest block in each stage of the read
  logic [SINCE_W-1:0] data_since;
  logic [SINCE_W-1:0] address_since;
  logic [SINCE_W-1:0] stored_since;

  assign data_since = since[PTR_W'(head+fifo_count)];
  assign address_since = since[PTR_W'(head+fifo_count+OCCUPANCY_W'(dut.u_fifo.push_r))];
  assign stored_since = since[PTR_W'(head+fifo_reads)];

  always @(posedge i_clk) begin
    if (started && past_rst_n) begin
      lemma_model : assert (count <= OCCUPANCY_W'(DEPTH));
      lemma_count : assert (dut.count_r == count);
      lemma_split :
      assert (dut.stored_r <= count && fifo_reads <= count && count == fifo_reads + dut.stored_r);
      lemma_credit : assert (OCCUPANCY_W'(dut.credit_r) + fifo_reads == OCCUPANCY_W'(FIFO_DEPTH));
      lemma_tail : assert (dut.tail_r == dut.read_r + PTR_W'(dut.stored_r));
      lemma_valid : assert (dut.u_fifo.valid_r == (dut.u_fifo.count_r != '0));
      lemma_fifo :
      assert (dut.u_fifo.tail_r == dut.u_fifo.head_r + FIFO_PTR_W'(dut.u_fifo.count_r));
      lemma_pending :
      assert (dut.disc_pending_r == disc_pending && dut.slip_pending_r == slip_pending);
      lemma_read_stage :
      assert (!dut.flight_r
              || (dut.u_ram.g_flops.g_stage.rd_en_r
                  && dut.u_ram.g_flops.g_stage.rd_addr_r == dut.read_r - 1'b1));
      lemma_write_stage :
      assert (!dut.u_ram.g_flops.g_stage.wr_en_r
              || (dut.stored_r != '0 && dut.u_ram.g_flops.g_stage.wr_addr_r == newest_word));

      // A block that was readable in an earlier cycle and not read then
      // waited for an older read or for a credit, and the older blocks are
      // then in the FIFO or in flight ahead of it.
      if (dut.u_fifo.push_r && data_since == SINCE_READY) begin
        lemma_late_data : assert (fifo_count >= 1);
      end
      if (dut.flight_r && address_since >= SINCE_W'(2)) begin
        lemma_late_address : assert (dut.u_fifo.push_r || fifo_count >= 2);
      end
      if (dut.stored_r != '0 && stored_since >= SINCE_W'(1)) begin
        lemma_late_read :
        assert (dut.flight_r || fifo_count + OCCUPANCY_W'(dut.u_fifo.push_r) >= 3);
      end
    end
  end

  for (
      genvar group = 0; group < (ENTRY_W + GROUP_BITS - 1) / GROUP_BITS; group++
  ) begin : g_lemma_group
    always @(posedge i_clk) begin
      if (started && past_rst_n) begin
        lemma_select :
        assert (dut.u_fifo.g_group[group].select_r == FIFO_DEPTH'(1) << dut.u_fifo.head_r);
        lemma_fill :
        assert (dut.u_fifo.g_group[group].fill_r
                == (dut.u_fifo.push_r ? FIFO_DEPTH'(1) << dut.u_fifo.tail_r : '0));
        lemma_valid_copy : assert (dut.u_fifo.g_group[group].valid_copy_r == dut.u_fifo.valid_r);
      end
    end
  end

  for (genvar position = 0; position < DEPTH; position++) begin : g_lemma
    entry_t                  model_entry;
    logic   [     AGE_W-1:0] model_age;
    logic   [   SINCE_W-1:0] model_since;
    logic   [     AGE_W-1:0] ahead_age;
    logic   [   SINCE_W-1:0] ahead_since;
    logic   [   ENTRY_W-1:0] stored;
    logic   [FIFO_PTR_W-1:0] fifo_slot;
    logic   [   SINCE_W-1:0] stage;
    logic   [     PTR_W-1:0] word;

    assign model_entry = queue[PTR_W'(head+position)];
    assign model_age = age[PTR_W'(head+position)];
    assign model_since = since[PTR_W'(head+position)];
    assign ahead_age = age[PTR_W'(head+position-1)];
    assign ahead_since = since[PTR_W'(head+position-1)];
    assign fifo_slot = dut.u_fifo.head_r + FIFO_PTR_W'(position);
    assign word = dut.read_r + PTR_W'(OCCUPANCY_W'(position) - fifo_reads);

    // Cycles since the read of a block in flight was issued
    always_comb begin
      stage = '0;
      if (OCCUPANCY_W'(position) == fifo_count && dut.u_fifo.push_r) begin
        stage = SINCE_W'(2);
      end else if (OCCUPANCY_W'(position) < fifo_reads && OCCUPANCY_W'(position) >= fifo_count) begin
        stage = SINCE_W'(1);
      end
    end

    always_comb begin
      stored = '0;
      if (OCCUPANCY_W'(position) < fifo_count) begin
        stored[SEQ_W-1:0]   = dut.u_fifo.g_group[0].entry[fifo_slot][SEQ_W-1:0];
        stored[LLR_BITS+:3] = dut.u_fifo.g_group[FLAG_GROUP].entry[fifo_slot][FLAG_OFFSET+:3];
      end else if (OCCUPANCY_W'(position) == fifo_count && dut.u_fifo.push_r) begin
        stored = dut.rd_entry;
      end else if (OCCUPANCY_W'(position) < fifo_reads) begin
        stored = dut.u_ram.g_flops.mem[dut.u_ram.g_flops.g_stage.rd_addr_r];
      end else if (dut.u_ram.g_flops.g_stage.wr_en_r
                   && dut.u_ram.g_flops.g_stage.wr_addr_r == word) begin
        stored = dut.wr_entry_r;
      end else begin
        stored = dut.u_ram.g_flops.mem[word];
      end
    end

    // A block further back has waited less, by at least its distance, and
    // arrived no earlier
    always @(posedge i_clk) begin
      if (started && past_rst_n && OCCUPANCY_W'(position) < count) begin
        out_progress : assert (model_age <= PROGRESS_BOUND);
        lemma_age : assert ({1'b0, model_age} + (AGE_W + 1)'(position) <= {1'b0, PROGRESS_BOUND});
        if (position > 0) begin
          lemma_order : assert (model_age <= ahead_age && model_since <= ahead_since);
        end
        if (position > 0) begin
          lemma_arrival : assert (model_since < ahead_since || ahead_since == SINCE_READY);
        end
        if (model_since != SINCE_READY) begin
          lemma_since_young :
          assert (OCCUPANCY_W'(position) >= fifo_count && model_age <= AGE_W'(model_since));
        end
        if (OCCUPANCY_W'(position) >= fifo_count) begin
          lemma_since_issue : assert (model_since >= stage);
        end
      end
    end

    always @(posedge i_clk) begin
      if (started && past_rst_n && OCCUPANCY_W'(position) < count) begin
        lemma_entry :
        assert (stored[SEQ_W-1:0] == model_entry.seq
                              && stored[LLR_BITS] == model_entry.qam64
                              && stored[LLR_BITS+1] == model_entry.disc
                              && stored[LLR_BITS+2] == model_entry.slip);
      end
    end
  end

`else

  // PROPERTIES
  default clocking cb @(posedge i_clk);
  endclocking

  out_present :
  assert property (tvalid == (i_rst_n && eligible))
  else $error("formal out: TVALID disagrees with the queue model");

  out_order :
  assert property (tvalid |-> tdata[SEQ_W-1:0] == head_entry.seq)
  else $error("formal out: beat is not the oldest written block");

  out_flags :
  assert property (tvalid |-> tuser == {head_entry.slip, head_entry.disc})
  else $error("formal out: TUSER disagrees with the queue model");

  out_keep :
  assert property (tvalid |-> tkeep == (head_entry.qam64 ? TKEEP_QAM64 : TKEEP_QAM16))
  else $error("formal out: TKEEP disagrees with the block format");

  out_last :
  assert property (tvalid |-> tlast)
  else $error("formal out: TLAST low on a beat");

  out_slip_not_early :
  assert property (tvalid && tuser[TUSER_SLIP] |-> head_entry.slip)
  else $error("formal out: slip reported on a block older than the slip");

  out_hold :
  assert property (disable iff (!i_rst_n) tvalid && !i_tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tuser
  ))
  else $error("formal out: beat changed or retracted before TREADY");

  out_drop :
  assert property (disable iff (!i_rst_n) ##1 drop == $past(i_rst_n && arrive && full))
  else $error("formal out: drop pulse disagrees with the queue model");

  for (genvar position = 0; position < DEPTH; position++) begin : g_progress
    out_progress :
    assert property (disable iff (!i_rst_n)
        OCCUPANCY_W'(position) < count |-> age[PTR_W'(head+position)] <= PROGRESS_BOUND)
    else $error("formal out: a block waited past the bound with TREADY high");
  end

`endif

endmodule
