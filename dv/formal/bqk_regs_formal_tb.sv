module bqk_regs_formal_tb;
  import bqk_pkg::*;

  localparam int unsigned LANES = 14;
  localparam int unsigned INC_W = $clog2(LANES + 1);
  localparam int unsigned TRANSFERS = 6000;
  localparam int unsigned MAX_TAG_CYCLES = 40;
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned LOAD_EVERY = 50;  // transfers between counter loads

  // STIMULUS
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic                  apply_done;
  logic                  snap_done;
  logic                  active_bank;
  logic [APB_DATA_W-1:0] events;

  always #1 clk = ~clk;

  bqk_regs_formal #(
      .LANES(LANES)
  ) harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_apply_done   (apply_done),
      .i_active_bank  (active_bank),
      .i_snap_done    (snap_done),
      .i_snap_data    (events),
      .i_clip_count   (INC_W'(events[4:1])),
      .i_floor_count  (INC_W'(events[8:5])),
      .i_lost_valid   (events[9]),
      .i_drop         (events[10]),
      .i_slip         (events[11]),
      .i_mode_change  (events[12]),
      .i_tap_sat      (events[13]),
      .i_agc_gain     (events[GAIN_W-1:0]),
      .i_carrier_level(events[FIELD_W-1:0]),
      .i_mse          (events[MSE_W-1:0]),
      .i_snr_db       (events[31:16]),
      .i_cpr_phase    (events[PHASE_W-1:0]),
      .i_dd_mode      (events[14]),
      .i_mode_hold    (events[15])
  );

  // The kernel build takes the same stimulus
  bqk_regs_formal #(
      .LANES   (LANES),
      .VOLTERRA(1'b1)
  ) kernel_harness (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_apply_done   (apply_done),
      .i_active_bank  (active_bank),
      .i_snap_done    (snap_done),
      .i_snap_data    (events),
      .i_clip_count   (INC_W'(events[4:1])),
      .i_floor_count  (INC_W'(events[8:5])),
      .i_lost_valid   (events[9]),
      .i_drop         (events[10]),
      .i_slip         (events[11]),
      .i_mode_change  (events[12]),
      .i_tap_sat      (events[13]),
      .i_agc_gain     (events[GAIN_W-1:0]),
      .i_carrier_level(events[FIELD_W-1:0]),
      .i_mse          (events[MSE_W-1:0]),
      .i_snr_db       (events[31:16]),
      .i_cpr_phase    (events[PHASE_W-1:0]),
      .i_dd_mode      (events[14]),
      .i_mode_hold    (events[15])
  );

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // PIPELINE TAG DELAY
  int unsigned                    tag_cycles;
  logic        [MAX_TAG_CYCLES:1] tag_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_line <= '0;
    end else begin
      tag_line <= {tag_line[MAX_TAG_CYCLES-1:1], harness.apply};
    end
  end

  assign apply_done = tag_line[tag_cycles];

  // The active bank only changes when a tag leaves the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (apply_done) begin
      active_bank <= 1'($urandom);
    end
  end

  always @(posedge clk) begin
    snap_done <= chance(20);
    events <= $urandom;
  end

  // EVENT COUNTS
  int unsigned accepted = 0;
  int unsigned ignored = 0;
  int unsigned accepted_in_soft_rst = 0;
  int unsigned done_in_soft_rst = 0;
  int unsigned busy_reads = 0;
  int unsigned held_at_maximum = 0;
  int unsigned cleared_at_maximum = 0;
  int unsigned maximum_reads = 0;
  int unsigned window_reads = 0;
  int unsigned kernel_reads = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      accepted <= accepted + int'(harness.apply_accept);
      ignored <= ignored + int'(harness.apply_request && harness.busy);
      accepted_in_soft_rst <= accepted_in_soft_rst + int'(harness.apply_accept && harness.soft_rst);
      done_in_soft_rst <= done_in_soft_rst + int'(apply_done && harness.soft_rst);
      busy_reads <= busy_reads + int'(harness.status_read && harness.busy);
      maximum_reads <= maximum_reads + int'(harness.count_read && harness.prdata == '1);
      window_reads <= window_reads + int'(harness.window_read);
      kernel_reads <= kernel_reads + int'(kernel_harness.kernel_read);
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (harness.count[counter] == '1 && harness.increment[counter] != '0) begin
          if (harness.clear_request) begin
            cleared_at_maximum <= cleared_at_maximum + 1;
          end else begin
            held_at_maximum <= held_at_maximum + 1;
          end
        end
      end
    end
  end

  // COUNTER LOADS
  // Counters reach their maximum only after 2^32 events, so the testbench
  // raises some of them, in the design and in the harness model alike, to a
  // value a few events below it. A forced and released variable keeps the
  // forced value until its next assignment, at the following clock edge.
  // The load never lowers a counter and never follows a clear, so that the
  // counter assertions of the design still hold across it. The harness skips
  // only its counting rule check across that edge.
  logic [COUNTERS-1:0][COUNT_W-1:0] load_value;

  task automatic load_counters();
    logic [COUNT_W-1:0] raised;
    @(negedge clk);
    load_value = harness.dut.u_counters.count_r;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      raised = '1 - COUNT_W'($urandom % 24);
      if (chance(50) && raised > load_value[counter]) begin
        load_value[counter] = raised;
      end
    end
    harness.count_load = 1'b1;
    kernel_harness.count_load = 1'b1;
    force harness.dut.u_counters.count_r = load_value;
    force harness.count_model = load_value;
    force kernel_harness.dut.u_counters.count_r = load_value;
    force kernel_harness.count_model = load_value;
    release harness.dut.u_counters.count_r;
    release harness.count_model;
    release kernel_harness.dut.u_counters.count_r;
    release kernel_harness.count_model;
    @(negedge clk);
    harness.count_load = 1'b0;
    kernel_harness.count_load = 1'b0;
  endtask

  // APB TRANSFERS
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!harness.pready) begin
      @(posedge clk);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    tag_cycles = 1 + $urandom % MAX_TAG_CYCLES;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int count = 0; count < TRANSFERS; count++) begin
      case ($urandom % 8)
        0, 1:
        transfer(1'b1, 12'h00C, ($urandom & ~32'd1) | 32'(chance(80)), chance(90
                 ) ? 4'hF : 4'($urandom));
        2: transfer(1'b1, 12'h008, 32'(chance(50)), 4'hF);
        3, 4: transfer(1'b0, 12'h010, '0, '0);
        5: transfer(1'b1, 12'h118, $urandom, 4'($urandom));
        6: transfer(chance(50), chance(50) ? 12'h118 : chance(50) ? 12'h14C : 12'h170, $urandom,
                    4'($urandom));
        default: begin
          if (chance(50)) begin
            transfer(1'b0, 12'h300 + 12'(4 * ($urandom % COUNTERS)), '0, '0);
          end else begin
            transfer(chance(50), 12'($urandom) & 12'h3FC, $urandom, 4'($urandom));
          end
        end
      endcase
      repeat ($urandom % 3) @(negedge clk);

      if (count % LOAD_EVERY == LOAD_EVERY - 1) begin
        load_counters();
      end

      if (count % 2000 == 1999) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        tag_cycles = 1 + $urandom % MAX_TAG_CYCLES;
      end
    end

    $display(
        "formal regs testbench: %0d applies, %0d ignored, %0d in soft reset, %0d returned in soft reset, %0d busy reads, %0d events held at the maximum, %0d clears at the maximum, %0d reads of a maximum, %0d power window reads, %0d kernel settings reads",
        accepted, ignored, accepted_in_soft_rst, done_in_soft_rst, busy_reads, held_at_maximum,
        cleared_at_maximum, maximum_reads, window_reads, kernel_reads);
    if (accepted == 0 || ignored == 0 || accepted_in_soft_rst == 0 || done_in_soft_rst == 0
        || busy_reads == 0 || held_at_maximum == 0 || cleared_at_maximum == 0
        || maximum_reads == 0 || window_reads == 0 || kernel_reads == 0) begin
      $error("formal regs testbench: stimulus missed an event class");
    end
    $finish;
  end

endmodule
