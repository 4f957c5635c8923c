// Constants and helper functions shared by the LMS engine's units.
package bqk_lms_pkg;
  import bqk_pkg::*;

  // SYMBOL SQUARES
  localparam int unsigned LMS_SQUARE_W = 2 * SOFT_W;  // a^2 + b^2, unsigned, LSB 2^-14
  localparam int unsigned LMS_UNIT_SHIFT = 14;  // constellation unit in squares
  localparam int unsigned LMS_WORD_W = 12;  // |z|^2 rounded, unsigned, LSB 2^-3
  localparam int unsigned LMS_WORD_SHIFT = 11;
  localparam int unsigned LMS_CLIP_W = 10;  // |z|^2 clipped at 3 Es, LSB 2^-3
  localparam int unsigned LMS_FOURTH_W = 20;  // Qn, unsigned, LSB 2^-6
  localparam logic [1:0][LMS_CLIP_W-1:0] LMS_CLIP = {10'd1008, 10'd240};  // by order

  // RING ERRORS
  localparam int unsigned LMS_RING_SHIFT = 7;
  localparam int unsigned LMS_RHO_W = 18;  // ring error, signed, LSB 2^-7
  localparam int unsigned LMS_OFFSET_W = 18;  // phi, signed, LSB 2^-7
  localparam int unsigned LMS_RADIUS_W = 14;  // ring error with offset and common term
  localparam int unsigned LMS_RINGS = 9;
  localparam int unsigned LMS_RING_C_W = 14;  // round(4096 v/Es)
  // Ring and midpoint constants round(4096 v/Es), by order
  localparam logic [1:0][LMS_RINGS-1:0][LMS_RING_C_W-1:0] LMS_RING_C = {
    {14'd9557, 14'd7217, 14'd5656, 14'd4876, 14'd3316, 14'd2536, 14'd1755, 14'd975, 14'd195},
    {14'd7373, 14'd7373, 14'd7373, 14'd7373, 14'd7373, 14'd7373, 14'd7373, 14'd4096, 14'd819}
  };
  localparam logic [1:0][LMS_RINGS-2:0][LMS_RING_C_W-1:0] LMS_MID_C = {
    {14'd8387, 14'd6437, 14'd5266, 14'd4096, 14'd2926, 14'd2146, 14'd1365, 14'd585},
    {14'd0, 14'd0, 14'd0, 14'd0, 14'd0, 14'd0, 14'd5734, 14'd2458}
  };
  localparam int unsigned LMS_MIDS_16 = 2;  // midpoints of 16-QAM, the rest unused
  localparam int unsigned LMS_FLOOR_C = 3277;  // ring floor 0.8 of the block power
  localparam logic [LMS_RING_C_W-1:0] LMS_CM_RING_C = 14'd5656;  // 64-QAM E|s|^4/Es of 58

  // NORMALIZATION
  localparam int unsigned LMS_FACTOR_W = 14;  // F, unsigned

  // LANE-COUNT SPANS
  localparam int unsigned LMS_RING_SPAN = 70;  // symbols of the ring power
  localparam int unsigned LMS_STEP_SPAN = 70;  // lanes of the RD step
  localparam int unsigned LMS_OFFSET_SPAN = 10;  // error symbols of the ring offset sums

  // RECIPROCAL TABLE
  localparam int unsigned LMS_RECIP_BITS = 6;  // mantissa bits after the leading one
  localparam int unsigned LMS_RECIP_W = 12;

  // RUNNING MEANS
  localparam int unsigned LMS_LONG_SPAN = 4000;  // symbols
  localparam int unsigned LMS_SHORT_SPAN = 1000;
  localparam int unsigned LMS_Z4_SHIFT = 6;  // o_z4_mean keeps 6 more bits than Qn
  localparam int unsigned LMS_SPAN_EXTRA_64 = 1;  // E64, added to both shifts in 64-QAM

  // round(log2(span/count)), from 2^(2n-1) count^2 <= span^2 < 2^(2n+1) count^2
  function automatic int unsigned span_shift(input int unsigned span, input int unsigned count);
    longint unsigned square;
    longint unsigned bound;
    int unsigned shift;
    square = longint'(span) * longint'(span);
    bound  = longint'(count) * longint'(count) * 2;
    shift  = 0;
    while (bound <= square) begin
      bound = bound * 4;
      shift++;
    end
    return shift;
  endfunction

  // Shift of a running mean for the QAM order of its means
  function automatic int unsigned mean_shift(input int unsigned span, input int unsigned count,
                                             input logic qam64);
    return span_shift(span, count) + (qam64 ? LMS_SPAN_EXTRA_64 : 0);
  endfunction

  // |z|^2 rounded to 12 bits
  function automatic logic [LMS_WORD_W-1:0] square_word(input logic [LMS_SQUARE_W:0] rounded);
    logic [LMS_SQUARE_W-LMS_WORD_SHIFT:0] word;
    word = (LMS_SQUARE_W - LMS_WORD_SHIFT + 1)'(rounded >> LMS_WORD_SHIFT);
    return (word > (LMS_SQUARE_W - LMS_WORD_SHIFT + 1)'(2 ** LMS_WORD_W - 1)) ?
        LMS_WORD_W'(2 ** LMS_WORD_W - 1) : LMS_WORD_W'(word);
  endfunction

  // Reciprocal of 1 + (i + 1/2)/64 in 1.11, rounded half up
  function automatic logic [(2**LMS_RECIP_BITS)*LMS_RECIP_W-1:0] recip_table();
    logic [(2**LMS_RECIP_BITS)*LMS_RECIP_W-1:0] table_bits;
    for (int i = 0; i < 2 ** LMS_RECIP_BITS; i++) begin
      int unsigned divisor;
      divisor = 129 + 2 * i;
      table_bits[i*LMS_RECIP_W+:LMS_RECIP_W] = LMS_RECIP_W'((2 ** 20 + divisor) / (2 * divisor));
    end
    return table_bits;
  endfunction

  localparam logic [(2**LMS_RECIP_BITS)*LMS_RECIP_W-1:0] LMS_RECIP_TABLE = recip_table();

  function automatic logic [LMS_RECIP_W-1:0] lms_recip(input logic [LMS_RECIP_BITS-1:0] index);
    return LMS_RECIP_TABLE[index*LMS_RECIP_W+:LMS_RECIP_W];
  endfunction

endpackage
