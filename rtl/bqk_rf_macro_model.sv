// Simulation model of the 1R1W register-file macro of the PDK.
module bqk_rf_macro_model #(
    parameter int unsigned WORDS  = 32,
    parameter int unsigned BITS   = 46,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  // STORAGE
  logic [BITS-1:0] mem[WORDS];

  // WRITE PORT
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // The macro gives no read data without ren_in and none for an address
  // written at the same edge, so the model drives X to expose a design
  // that depends on either.
  always_ff @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= 'x;
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge wclk) (wen_in === 1'b1) |-> !$isunknown(waddr_in))
  else $error("bqk_rf_macro_model: unknown write address");

  assert property (@(posedge rclk) (ren_in === 1'b1) |-> !$isunknown(raddr_in))
  else $error("bqk_rf_macro_model: unknown read address");

  // The first edge is skipped, because a wrapper that registers the enable
  // without a reset holds an unknown value until then.
  bit wclk_started;

  initial begin
    wclk_started = 1'b0;
    @(posedge wclk);
    wclk_started = 1'b1;
  end

  assert property (@(posedge wclk) wclk_started |-> !$isunknown(wen_in))
  else $error("bqk_rf_macro_model: unknown write enable");
`endif

endmodule
