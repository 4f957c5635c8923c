// Constants, widths, term order and settings of the second-order Volterra kernel.
package bqk_volterra_pkg;

  // Every file list carries this package, and a build without the kernel
  // reads none of its constants.
  /* verilator lint_off UNUSEDPARAM */

  // KERNEL SHAPE
  localparam int unsigned V_MEM = 5;  // samples around the centre tap
  localparam int unsigned V_HALF = (V_MEM - 1) / 2;  // offsets -2..2
  localparam int unsigned V_LAGS = V_MEM;  // lags d = 0..4
  localparam int unsigned V_TERMS = V_MEM * (V_MEM + 1) / 2;  // 15
  localparam int unsigned V_CENTRE_TAP = 12;  // FFE tap under the centre sample

  // LOOP DELAY AND LATENCY
  localparam int unsigned V_EXTRA_STAGES = 3;  // kernel path beyond the FFE sum
  localparam int unsigned FFE_LATENCY_BASE = 7;
  localparam int unsigned D_LMS_BASE = 17;
  localparam int unsigned MEAN_LAG = 3;  // block u uses the means after block u - 3
  localparam int unsigned MEAN_OUT_DELAY = 3;  // means of a block leave bqk_ffe in cycle c + 3

  // RUNNING MEANS
  localparam int unsigned MEAN_LANES = 4;
  localparam int unsigned MEAN_SHIFT = 6;  // time constant 64 blocks
  localparam int unsigned MEAN_COUNT_CYCLES = 4;  // a reset up to cycle u + 4 drops block u

  // WIDTHS
  localparam int unsigned LAG_W = 21;  // lag product I/Q, LSB 2^-14
  localparam int unsigned MEAN_SUM_W = 23;  // four-lane sum, LSB 2^-14
  localparam int unsigned MEAN_ACC_W = 29;  // running mean accumulator, LSB 2^-20
  localparam int unsigned MEAN_W = 21;  // mean in use, LSB 2^-14
  localparam int unsigned TERM_W = 12;  // centred term I/Q, signed 3.9
  localparam int unsigned TERM_SHIFT = 5;  // LSB 2^-14 to 2^-9
  localparam int unsigned KCOEF_W = 12;  // coefficient used by the kernel, signed 6.6
  localparam int unsigned KCOEF_ACC_W = 28;  // coefficient accumulator, signed 6.22
  localparam int unsigned KCOEF_REG_W = 16;  // coefficient through APB, signed 6.10
  localparam int unsigned KCOEF_SHIFT = KCOEF_ACC_W - KCOEF_W;
  localparam int unsigned KPRODUCT_W = 25;  // complex product component, LSB 2^-15
  localparam int unsigned KSUM_W = 29;  // kernel sum, LSB 2^-15
  localparam int unsigned KSUM_SHIFT = 10;  // LSB 2^-15 to 2^-5
  localparam int unsigned KOUT_W = 10;  // rounded kernel output, signed 5.5
  localparam int unsigned ROT_PHASE_W = 12;  // sin/cos table phase
  localparam int unsigned ROT_W = 10;  // sin/cos, 1.0 = 256
  localparam int unsigned ROT_ROUND_BIT = 19;  // 32-bit phase rounded to 12 bits
  localparam int unsigned K_W = 21;  // rotated output, LSB 2^-13 like the FFE sum
  localparam int unsigned PSI_W = 32;  // kernel phase, 2^-32 turn
  localparam int unsigned THETA_W = 32;  // NCO block phase with the block, 2^-32 turn
  localparam int unsigned FREQ_W = 32;  // NCO word with the block

  // GRADIENT
  localparam int unsigned GROT_W = 13;  // rotated term of the gradient, LSB 2^-9
  localparam int unsigned GROT_SHIFT = 8;
  localparam int unsigned GPRODUCT_W = 26;  // e times conj(r), LSB 2^-16
  localparam int unsigned KNORM_W = 21;  // Fv
  localparam int unsigned KNORM_SHIFT = 16;
  localparam int unsigned KNORM_GAIN = 512;  // 1024 Bv with Bv = 1/2, times ERR_SYMBOLS
  localparam int unsigned KSTEP_OFFSET = 30;  // Rv = 2L + kv - 30

  // BANK ACCESS
  localparam int unsigned KERNEL_INDEX_W = 4;  // 0..14 coefficients, 15 the phase
  localparam int unsigned KERNEL_INDEX_PSI = 15;
  localparam int unsigned KSNAP_BASE = 32;  // snapshot index of coefficient 0
  localparam int unsigned KSNAP_INDEX_W = 6;

  // SETTINGS RESET VALUES
  localparam logic [4:0] KSTEP_RESET = 5'd8;
  localparam logic KFREEZE_RESET = 1'b0;
  localparam logic KENABLE_RESET = 1'b1;

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic       enable;
    logic       freeze;
    logic [4:0] step;
  } volterra_cfg_t;

  // DERIVED VALUES
  function automatic int unsigned ffe_latency(input bit volterra);
    return FFE_LATENCY_BASE + (volterra ? V_EXTRA_STAGES : 0);
  endfunction

  function automatic int unsigned d_lms(input bit volterra);
    return D_LMS_BASE + (volterra ? V_EXTRA_STAGES : 0);
  endfunction

  function automatic int unsigned mean_lane(input int unsigned k);
    return 4 + 3 * k;  // lanes 4, 7, 10, 13
  endfunction

  function automatic int unsigned knorm_gain(input int unsigned lanes);
    return KNORM_GAIN * (lanes / 14);
  endfunction

  // TERM ORDER
  // Terms run by lag d = b - a from 0 up, then by a from the earliest.
  function automatic int unsigned lag_base(input int unsigned d);
    return V_MEM * d - d * (d - 1) / 2;
  endfunction

  function automatic int unsigned term_lag(input int unsigned n);
    int unsigned d;
    d = 0;
    while (d + 1 < V_LAGS && lag_base(
        d + 1
    ) <= n) begin
      d = d + 1;
    end
    return d;
  endfunction

  function automatic int term_a(input int unsigned n);
    return int'(n - lag_base(term_lag(n))) - int'(V_HALF);
  endfunction

  function automatic int term_b(input int unsigned n);
    return term_a(n) + int'(term_lag(n));
  endfunction

  function automatic int unsigned term_index(input int a, input int b);
    return lag_base(unsigned'(b - a)) + unsigned'(a + int'(V_HALF));
  endfunction

  // Source term of term n after a guard shift, or V_TERMS where it is vacated.
  function automatic int unsigned shift_source(input int unsigned n, input bit dir);
    int a;
    int b;
    a = term_a(n) - (dir ? -1 : 1);
    b = term_b(n) - (dir ? -1 : 1);
    if (a < -int'(V_HALF) || b > int'(V_HALF)) return V_TERMS;
    return term_index(a, b);
  endfunction

endpackage
