module bqk_tag_formal_tb;
  import bqk_pkg::*;

  localparam int unsigned LANES = 14;
  localparam int unsigned STEPS = 1500;
  localparam int unsigned RESET_PERIOD = 600;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_NCO_FREQ = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_KERNEL_CTRL = 12'h170;
  localparam int unsigned BUILDS = 4;

  // STIMULUS
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   adc_valid;
  logic [LANES*ADC_W-1:0] adc_data;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic                   tready;

  always #1 clk = ~clk;

  // Every build takes the same stimulus: 2-sps, low-CSPR, and both with the
  // kernel
  for (genvar build = 0; build < BUILDS; build++) begin : g_build
    bqk_tag_formal #(
        .LANES   (LANES),
        .LOW_CSPR(build % 2 == 1),
        .VOLTERRA(build >= 2)
    ) harness (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_adc_valid(adc_valid),
        .i_adc_data (adc_data),
        .i_psel     (psel),
        .i_penable  (penable),
        .i_pwrite   (pwrite),
        .i_paddr    (paddr),
        .i_pwdata   (pwdata),
        .i_pstrb    (pstrb),
        .i_tready   (tready)
    );
  end

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // EVENT COUNTS
  int unsigned issued              [BUILDS] = '{default: 0};
  int unsigned returned            [BUILDS] = '{default: 0};
  int unsigned returned_in_soft_rst[BUILDS] = '{default: 0};
  int unsigned resets = 0;
  logic        ready;

  assign ready = g_build[0].harness.pready && g_build[1].harness.pready
      && g_build[2].harness.pready && g_build[3].harness.pready;

  for (genvar build = 0; build < BUILDS; build++) begin : g_count
    always @(posedge clk) begin
      if (rst_n) begin
        issued[build] <= issued[build] + int'(g_build[build].harness.dut.u_regs.o_apply);
        returned[build] <= returned[build] + int'(g_build[build].harness.dut.u_regs.i_apply_done);
        returned_in_soft_rst[build] <= returned_in_soft_rst[build]
            + int'(g_build[build].harness.dut.u_regs.i_apply_done
                   && g_build[build].harness.dut.u_regs.o_soft_rst);
      end
    end
  end

  // DATAPATH TRAFFIC
  always @(negedge clk) begin
    adc_valid <= chance(90);
    for (int lane = 0; lane < LANES; lane++) begin
      adc_data[lane*ADC_W+:ADC_W] <= ADC_W'($urandom);
    end
    tready <= chance(80);
  end

  // APB WRITES
  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    do @(negedge clk); while (!ready && rst_n);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < STEPS; step++) begin
      if (step % RESET_PERIOD == RESET_PERIOD - 1) begin
        @(negedge clk);
        rst_n = 1'b0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      case ($urandom % 8)
        0, 1, 2: write(ADDR_CMD, 32'h1);
        3: write(ADDR_CTRL, 32'(chance(50)));
        4: write(chance(50) ? ADDR_NCO_FREQ : ADDR_KERNEL_CTRL, $urandom);
        default: repeat (1 + $urandom % 20) @(negedge clk);
      endcase
    end

    $display(
        "formal tag testbench: %0d, %0d, %0d and %0d tags issued, %0d, %0d, %0d and %0d returned, %0d, %0d, %0d and %0d returned in soft reset (2-sps, low-CSPR and both with the kernel), %0d resets",
        issued[0], issued[1], issued[2], issued[3], returned[0], returned[1], returned[2],
        returned[3], returned_in_soft_rst[0], returned_in_soft_rst[1], returned_in_soft_rst[2],
        returned_in_soft_rst[3], resets);
    for (int build = 0; build < BUILDS; build++) begin
      if (returned[build] == 0 || returned_in_soft_rst[build] == 0) begin
        $error("formal tag testbench: stimulus missed an event class in build %0d", build);
      end
    end
    if (resets == 0) begin
      $error("formal tag testbench: stimulus missed an event class");
    end
    $finish;
  end

endmodule
