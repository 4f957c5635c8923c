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

  // A block waits at most this many cycles with TREADY high before it leaves
  localparam logic [AGE_W-1:0] PROGRESS_BOUND = AGE_W'(DEPTH - 1);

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
  entry_t                   queue                                           [DEPTH];
  logic   [      AGE_W-1:0] age                                             [DEPTH];
  logic   [      PTR_W-1:0] head;
  logic   [OCCUPANCY_W-1:0] count;
  logic                     fresh;  // newest entry written at the last edge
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
  assign eligible = count > OCCUPANCY_W'(fresh);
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

  // Ages run in every slot, and a write starts its own slot from zero
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (write && PTR_W'(slot) == PTR_W'(head + count)) begin
        age[slot] <= '0;
      end else if (i_tready && age[slot] != '1) begin
        age[slot] <= age[slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head <= '0;
      count <= '0;
      fresh <= 1'b0;
      disc_pending <= 1'b1;
      slip_pending <= 1'b0;
    end else if (i_soft_rst) begin
      head <= head_after_pop;
      count <= OCCUPANCY_W'(keep_head);
      fresh <= 1'b0;
      disc_pending <= 1'b1;
      slip_pending <= 1'b0;
    end else if (write) begin
      queue[PTR_W'(head+count)] <= new_entry;
      head <= head_after_pop;
      count <= count_after_pop + 1'b1;
      fresh <= 1'b1;
      disc_pending <= 1'b0;
      slip_pending <= 1'b0;
    end else begin
      head <= head_after_pop;
      count <= count_after_pop;
      fresh <= 1'b0;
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
    end
  end

  // INDUCTION LEMMAS ON THE IMPLEMENTATION
  // These name internal state of the unit and only help the proof close.
  always @(posedge i_clk) begin
    if (started && past_rst_n) begin
      lemma_model : assert (count <= OCCUPANCY_W'(DEPTH) && (!fresh || count != '0));
      lemma_count : assert (dut.count_r == count);
      lemma_tail : assert (dut.tail_r == dut.head_r + PTR_W'(count));
      lemma_valid : assert (dut.tvalid_r == eligible);
      lemma_pending :
      assert (dut.disc_pending_r == disc_pending && dut.slip_pending_r == slip_pending);
      lemma_port :
      assert (!dut.tvalid_r || dut.u_ram.g_flops.rd_data_r == dut.u_ram.g_flops.mem[dut.head_r]);
    end
  end

  for (genvar position = 0; position < DEPTH; position++) begin : g_lemma
    entry_t                model_entry;
    logic   [   AGE_W-1:0] model_age;
    logic   [LLR_BITS+2:0] stored;

    assign model_entry = queue[PTR_W'(head+position)];
    assign model_age = age[PTR_W'(head+position)];
    assign stored = dut.u_ram.g_flops.mem[PTR_W'(dut.head_r+position)];

    // A block further back has waited less, by at least its distance
    always @(posedge i_clk) begin
      if (started && past_rst_n && OCCUPANCY_W'(position) < count) begin
        out_progress : assert (model_age <= PROGRESS_BOUND);
        lemma_age : assert ({1'b0, model_age} + (AGE_W + 1)'(position) <= {1'b0, PROGRESS_BOUND});
        if (fresh && OCCUPANCY_W'(position) == count - 1'b1) begin
          lemma_fresh_age : assert (model_age == '0);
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
