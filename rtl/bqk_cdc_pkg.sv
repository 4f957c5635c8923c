// Constants and elaboration functions of the dispersion compensator.
package bqk_cdc_pkg;

  // Every file list carries this package, and a build without the
  // compensator reads none of its constants.
  /* verilator lint_off UNUSEDPARAM */

  // COMPENSATOR CONSTANTS
  localparam int unsigned CDC_OVERLAP = 48;  // least history of a window, samples
  localparam int unsigned CDC_COEF_W = 12;  // coefficient I/Q, signed 2.10
  localparam int unsigned CDC_COEF_FRAC = 10;
  localparam int unsigned CDC_FIELD_W = 10;  // baseband field I/Q, signed 3.7
  localparam int unsigned CDC_GUARD = 2;  // guard bits of the forward FFT
  localparam int unsigned CDC_INVERSE_SHIFT = 2;  // twiddle shift of the inverse FFT
  localparam int unsigned CDC_PRODUCT_STAGES = 3;  // pre-add, multiplies, sum

  // FFT CONSTANTS
  localparam int unsigned FFT_FRAC = 12;  // twiddle fraction bits
  localparam int unsigned FFT_DIGITS = 8;  // radix-4 digit positions of a twiddle constant
  localparam int unsigned FFT_SPLIT_SUM = 32;  // widest final add of a twiddle in one cycle
  localparam int unsigned FFT_SPLIT_W = 10;  // top product bits added after the tree register
  localparam real FFT_PI = 3.14159265358979323846;
  localparam real FFT_ROOT2 = 1.41421356237309504880;

  /* verilator lint_on UNUSEDPARAM */

  // STAGE COUNTS
  function automatic int unsigned fft_bits(input int unsigned n);
    return $clog2(n);
  endfunction

  function automatic int unsigned fft_pairs(input int unsigned n);
    return fft_bits(n) / 2;
  endfunction

  function automatic int unsigned fft_stages(input int unsigned n);
    return fft_pairs(n) + fft_bits(n) % 2;
  endfunction

  function automatic int unsigned fft_twiddle_stages(input int unsigned n);
    return (fft_bits(n) + 1) / 2 - 1;
  endfunction

  function automatic int unsigned fft_latency(input int unsigned n);
    return 3 * fft_twiddle_stages(n) + 1;
  endfunction

  // Block size of radix-2^2 pair `stage`.
  function automatic int unsigned fft_length(input int unsigned n, input int unsigned stage);
    return n >> (2 * stage);
  endfunction

  function automatic int unsigned fft_bit_reverse(input int unsigned value,
                                                  input int unsigned bits);
    int unsigned result;
    result = 0;
    for (int unsigned k = 0; k < bits; k++) begin
      result = (result << 1) | ((value >> k) & 1);
    end
    return result;
  endfunction

  // WIDTHS
  // A component bound and a modulus bound, walked step by step. Point 0 is
  // the input of a stage, 1 the butterfly output and 2 the stage output.
  function automatic int unsigned fft_floor_log2(input real value);
    int unsigned result;
    real power;
    result = 0;
    power  = 2.0;
    while (power <= value) begin
      power  = 2.0 * power;
      result = result + 1;
    end
    return result;
  endfunction

  function automatic int unsigned fft_min(input int unsigned a, input int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic int unsigned fft_width(input int unsigned n, input int unsigned in_w,
                                            input int unsigned guard, input int unsigned shift,
                                            input int unsigned stage, input int unsigned point);
    int unsigned width;
    int unsigned length;
    real modulus;
    real scale;
    width   = in_w + guard;
    modulus = FFT_ROOT2;
    for (int unsigned k = 1; k < width; k++) modulus = 2.0 * modulus;
    scale = 1.0;
    for (int unsigned k = 0; k < shift; k++) scale = 2.0 * scale;
    length = n;
    for (int unsigned index = 0; index < fft_stages(n); index++) begin
      if (index == stage && point == 0) return width;
      if (length >= 4) begin
        for (int unsigned layer = 0; layer < 2; layer++) begin
          modulus = 2.0 * modulus;
          width   = fft_min(width + 1, fft_floor_log2(modulus) + 2);
        end
        if (index == stage && point == 1) return width;
        if (length > 4) begin
          modulus = modulus * (1.0 + 1.0 / real'(1 << FFT_FRAC)) / scale + 1.0;
          width   = fft_min(width + 1 - shift, fft_floor_log2(modulus) + 2);
        end
        length = length / 4;
      end else begin
        modulus = 2.0 * modulus;
        width   = fft_min(width + 1, fft_floor_log2(modulus) + 2);
        if (index == stage && point == 1) return width;
      end
      if (index == stage) return width;
    end
    return width;
  endfunction

  function automatic int unsigned fft_out_width(input int unsigned n, input int unsigned in_w,
                                                input int unsigned guard, input int unsigned shift);
    return fft_width(n, in_w, guard, shift, fft_stages(n), 0);
  endfunction

  // TWIDDLE CONSTANTS
  // Rounded half away from zero. No constant lies near a tie.
  function automatic int fft_round(input real value);
    return (value < 0.0) ? -$rtoi(0.5 - value) : $rtoi(value + 0.5);
  endfunction

  // Exponent factor of quarter c of a radix-2^2 block.
  function automatic int unsigned fft_quarter_factor(input int unsigned quarter);
    case (quarter)
      1: return 2;
      2: return 1;
      3: return 3;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned fft_exponent(input int unsigned length,
                                               input int unsigned offset);
    return (offset % (length / 4)) * fft_quarter_factor(offset / (length / 4));
  endfunction

  function automatic int fft_twiddle_real(input int unsigned length, input int unsigned exponent);
    return fft_round($cos(2.0 * FFT_PI * real'(exponent) / real'(length)) * real'(1 << FFT_FRAC));
  endfunction

  function automatic int fft_twiddle_imag(input int unsigned length, input int unsigned exponent);
    return fft_round(-$sin(2.0 * FFT_PI * real'(exponent) / real'(length)) * real'(1 << FFT_FRAC));
  endfunction

  // Exponents at odd multiples of length/8 take the shared sqrt(1/2) term.
  function automatic bit fft_root_half(input int unsigned length, input int unsigned exponent);
    return ((8 * exponent) % length == 0) && (((8 * exponent) / length) % 2 == 1);
  endfunction

  // OFFSET RADIX-4 DIGITS
  // Digit k of `value`, least significant first, as a signed 3-bit field.
  typedef logic [FFT_DIGITS-1:0][2:0] fft_digits_t;

  function automatic fft_digits_t fft_digits(input int value);
    fft_digits_t result;
    int rest;
    int residue;
    int digit;
    rest = value;
    for (int unsigned k = 0; k < FFT_DIGITS; k++) begin
      residue   = rest & 3;
      digit     = (residue < 2) ? residue : residue - 4;
      rest      = (rest - digit) >>> 2;
      result[k] = 3'(digit);
    end
    return result;
  endfunction

  function automatic int fft_digit_value(input logic [2:0] field);
    return int'(signed'(field));
  endfunction

  function automatic int unsigned fft_digit_count(input int value);
    fft_digits_t digits;
    int unsigned count;
    digits = fft_digits(value);
    count  = 0;
    for (int unsigned k = 0; k < FFT_DIGITS; k++) begin
      if (digits[k] != '0) count++;
    end
    return count;
  endfunction

  function automatic int fft_recoded(input int value);
    fft_digits_t digits;
    int result;
    digits = fft_digits(value);
    result = 0;
    for (int unsigned k = 0; k < FFT_DIGITS; k++) begin
      result = result + (fft_digit_value(digits[k]) <<< (2 * k));
    end
    return result;
  endfunction

  // COMPENSATOR GEOMETRY
  function automatic int unsigned cdc_n(input int unsigned lanes, input int unsigned overlap);
    return 1 << $clog2(lanes + overlap);
  endfunction

  // Even, and close to the middle of the history.
  function automatic int unsigned cdc_delay(input int unsigned lanes, input int unsigned overlap);
    return 2 * ((cdc_n(lanes, overlap) - lanes) / 4);
  endfunction

  // Earlier blocks that a window reaches into.
  function automatic int unsigned cdc_history_blocks(input int unsigned lanes,
                                                     input int unsigned overlap);
    return (cdc_n(lanes, overlap) - lanes + lanes - 1) / lanes;
  endfunction

  function automatic int unsigned cdc_forward_w(input int unsigned n);
    return fft_out_width(n, CDC_FIELD_W, CDC_GUARD, 0);
  endfunction

  function automatic int unsigned cdc_inverse_w(input int unsigned n);
    return fft_out_width(n, cdc_forward_w(n), 0, CDC_INVERSE_SHIFT);
  endfunction

  // Right shift of the inverse FFT output back to the 3.7 field.
  function automatic int unsigned cdc_output_shift(input int unsigned n);
    return fft_bits(n) + CDC_GUARD - CDC_INVERSE_SHIFT * fft_twiddle_stages(n);
  endfunction

  // Window register, forward FFT, H product, inverse FFT, output register.
  function automatic int unsigned cdc_latency(input int unsigned lanes, input int unsigned overlap);
    return 2 * fft_latency(cdc_n(lanes, overlap)) + CDC_PRODUCT_STAGES + 2;
  endfunction

endpackage
