// Ports of the FFT without its body, so that its outputs are free in the bank select proofs.
module bqk_fft
  import bqk_cdc_pkg::*;
#(
    parameter  int unsigned N       = 256,
    parameter  int unsigned IN_W    = 10,
    parameter  int unsigned GUARD   = 2,
    parameter  int unsigned SHIFT   = 0,
    parameter  bit          INVERSE = 1'b0,
    localparam int unsigned OUT_W   = fft_out_width(N, IN_W, GUARD, SHIFT)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  logic [N-1:0][ IN_W-1:0] i_i,
    input  logic [N-1:0][ IN_W-1:0] i_q,
    output logic                    o_valid,
    output logic [N-1:0][OUT_W-1:0] o_i,
    output logic [N-1:0][OUT_W-1:0] o_q
);
endmodule
