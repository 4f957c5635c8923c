module bqk_cdc_tag_formal_tb;
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;

  localparam int unsigned LANES = 14;
  localparam int unsigned STEPS = 1200;
  localparam int unsigned RESET_PERIOD = 500;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDC_CTRL = 12'h160;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDC_INDEX = 12'h230;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDC_DATA = 12'h234;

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

  // Both builds take the same stimulus
  for (genvar build = 0; build < 2; build++) begin : g_build
    bqk_cdc_tag_formal #(
        .LANES   (LANES),
        .LOW_CSPR(build == 1)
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
  // A swap is a block at the product whose bank differs from the block
  // before it. Swaps of blocks that entered in a soft reset are counted apart.
  int unsigned tags         [2] = '{0, 0};
  int unsigned swaps        [2] = '{0, 0};
  int unsigned swaps_in_soft[2] = '{0, 0};
  int unsigned writes       [2] = '{0, 0};
  int unsigned resets = 0;
  logic        ready;

  assign ready = g_build[0].harness.pready && g_build[1].harness.pready;

  localparam int unsigned AT_PRODUCT = fft_latency(cdc_n(LANES, CDC_OVERLAP)) + 1;

  for (genvar build = 0; build < 2; build++) begin : g_count
    logic [AT_PRODUCT-1:0] soft_rst_r;
    logic                  swap;

    assign swap = g_build[build].harness.u_bank_check.block_tagged
        && g_build[build].harness.u_bank_check.i_block_bank
        != g_build[build].harness.u_bank_check.previous_r;

    always @(posedge clk) begin
      soft_rst_r <= {
        soft_rst_r[AT_PRODUCT-2:0], g_build[build].harness.dut.gen_cdc.u_cdc.i_soft_rst
      };
      if (rst_n) begin
        tags[build] <= tags[build] + int'(g_build[build].harness.dut.gen_cdc.u_cdc.i_apply);
        swaps[build] <= swaps[build] + int'(swap);
        swaps_in_soft[build] <= swaps_in_soft[build] + int'(swap && soft_rst_r[AT_PRODUCT-1]);
        writes[build] <= writes[build] + int'(g_build[build].harness.dut.gen_cdc.u_cdc.i_coef_wr);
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
      case ($urandom % 10)
        0, 1, 2: write(ADDR_CMD, 32'h1);
        3, 4: write(ADDR_CDC_CTRL, 32'(chance(50)));
        5: write(ADDR_CTRL, 32'(chance(40)));
        6: write(ADDR_CDC_INDEX, {23'd0, chance(50), 8'($urandom)});
        7: write(ADDR_CDC_DATA, $urandom);
        default: repeat (1 + $urandom % 20) @(negedge clk);
      endcase
    end

    $display(
        "formal cdc_tag testbench: %0d and %0d tags at the compensator, %0d and %0d bank swaps, %0d and %0d swaps in soft reset, %0d and %0d coefficient writes (2-sps and low-CSPR builds), %0d resets",
        tags[0], tags[1], swaps[0], swaps[1], swaps_in_soft[0], swaps_in_soft[1], writes[0],
        writes[1], resets);
    if (swaps[0] == 0 || swaps[1] == 0 || swaps_in_soft[0] == 0 || swaps_in_soft[1] == 0
        || writes[0] == 0 || writes[1] == 0 || resets == 0) begin
      $error("formal cdc_tag testbench: stimulus missed an event class");
    end
    $finish;
  end

endmodule
