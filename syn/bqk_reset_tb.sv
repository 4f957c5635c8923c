// Netlist testbench that starts from unknown state and checks the control outputs after reset.
module bqk_reset_tb;
  import bqk_pkg::*;

  localparam int unsigned LANES = 14;
  localparam int unsigned TDATA_W = tdata_w(LANES);
  localparam int unsigned PERIOD_PS = 2500;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 200;

  // DUT PORTS
  logic                   clk;
  logic                   rst_n;
  logic                   adc_valid;
  logic [LANES*ADC_W-1:0] adc_data;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ APB_ADDR_W-1:0] paddr;
  logic [ APB_DATA_W-1:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   tvalid;
  logic                   tready;
  logic [    TDATA_W-1:0] tdata;
  logic [  TDATA_W/8-1:0] tkeep;
  logic                   tlast;
  logic [    TUSER_W-1:0] tuser;
  logic                   irq;

  bqk_top u_top (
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
      .i_pprot    (pprot),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_tvalid   (tvalid),
      .i_tready   (tready),
      .o_tdata    (tdata),
      .o_tkeep    (tkeep),
      .o_tlast    (tlast),
      .o_tuser    (tuser),
      .o_irq      (irq)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #(PERIOD_PS / 2) clk = ~clk;
  end

  // STIMULUS AND CHECK
  // Inputs change on the falling edge and outputs are sampled just before
  // the next one, so the check sees settled values of each cycle.
  int unsigned unknown_cycles;

  initial begin
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tready = 1'b1;
    unknown_cycles = 0;

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(posedge clk);
      #(PERIOD_PS / 2 - 1);
      if ($isunknown({tvalid, pready, pslverr, irq, tlast, tuser, tkeep})) begin
        if (unknown_cycles < 8) begin
          $display(
              "cycle %0d after reset: tvalid %b pready %b pslverr %b irq %b tlast %b tuser %b tkeep %b",
              cycle, tvalid, pready, pslverr, irq, tlast, tuser, tkeep);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("reset check: control outputs unknown in %0d of %0d cycles after reset",
             unknown_cycles, CHECK_CYCLES);
    end else begin
      $display("reset check passed: control outputs known in all %0d cycles after %0d reset cycles",
               CHECK_CYCLES, RESET_CYCLES);
    end
    $finish;
  end

endmodule
