module bqk_out_formal_tb;
  import bqk_pkg::*;

  localparam int unsigned LANES = 14;
  localparam int unsigned LLR_BITS = symbols(LANES) * SYMBOL_BITS;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PHASE_CYCLES = 150;

  // STIMULUS
  logic                clk = 1'b0;
  logic                rst_n;
  logic                soft_rst;
  logic                valid;
  logic [LLR_BITS-1:0] llr;
  logic                qam64;
  logic                disc;
  logic                slip;
  logic                tready;
  logic [         7:0] seq_start;

  always #1 clk = ~clk;

  bqk_out_formal #(
      .LANES(LANES)
  ) harness (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_soft_rst (soft_rst),
      .i_valid    (valid),
      .i_llr      (llr),
      .i_qam64    (qam64),
      .i_disc     (disc),
      .i_slip     (slip),
      .i_tready   (tready),
      .i_seq_start(seq_start)
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [LLR_BITS-1:0] random_llr();
    logic [LLR_BITS-1:0] value;
    for (int word = 0; word < LLR_BITS; word += 32) begin
      value[word+:32] = $urandom;
    end
    return value;
  endfunction

  // EVENT COUNTS
  int unsigned beats = 0;
  int unsigned drops = 0;
  int unsigned held_through_soft_rst = 0;
  int unsigned slips_seen = 0;
  int unsigned resets = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      beats <= beats + int'(harness.tvalid && tready);
      drops <= drops + int'(harness.drop);
      held_through_soft_rst <= held_through_soft_rst + int'(soft_rst && harness.tvalid && !tready);
      slips_seen <= slips_seen + int'(harness.tvalid && tready && harness.tuser[TUSER_SLIP]);
    end
  end

  // RANDOM TRAFFIC
  int unsigned ready_percent;
  int unsigned valid_percent;
  int unsigned soft_cycles;

  initial begin
    rst_n = 1'b0;
    soft_rst = 1'b0;
    valid = 1'b0;
    llr = '0;
    qam64 = 1'b0;
    disc = 1'b0;
    slip = 1'b0;
    tready = 1'b0;
    seq_start = 8'($urandom);
    ready_percent = 50;
    valid_percent = 90;
    soft_cycles = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % PHASE_CYCLES == 0) begin
        case ($urandom % 5)
          0: ready_percent = 0;
          1: ready_percent = 10;
          2: ready_percent = 50;
          3: ready_percent = 90;
          default: ready_percent = 100;
        endcase
        valid_percent = chance(50) ? 100 : 60 + $urandom % 40;
      end

      if (soft_cycles != 0) begin
        soft_cycles--;
      end else if (chance(1)) begin
        soft_cycles = 1 + $urandom % 4;
      end
      soft_rst = soft_cycles != 0;

      rst_n = (cycle % 5000) != 4999;
      resets += int'(!rst_n);

      valid = chance(valid_percent);
      llr = random_llr();
      qam64 = chance(50);
      disc = chance(5);
      slip = chance(5);
      tready = chance(ready_percent);
      seq_start = 8'($urandom);
    end

    $display(
        "formal out testbench: %0d beats, %0d drops, %0d beats held in soft reset, %0d slips, %0d resets",
        beats, drops, held_through_soft_rst, slips_seen, resets);
    if (beats == 0 || drops == 0 || held_through_soft_rst == 0 || slips_seen == 0) begin
      $error("formal out testbench: stimulus missed an event class");
    end
    $finish;
  end

endmodule
