// Shared types, widths and settings of the Bananaquit-KK receiver.
package bqk_pkg;

  // BUILD
  localparam int unsigned ID_VALUE = 32'h42514b10;

  // SAMPLE AND FIELD FORMATS
  localparam int unsigned ADC_W = 8;  // ADC code, unsigned
  localparam int unsigned DARK_W = 8;  // dark level, unsigned code
  localparam int unsigned GAIN_W = 12;  // AGC gain, unsigned 4.8
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned INT_W = 12;  // intensity, signed, mean IREF
  localparam int unsigned IREF = 256;
  localparam int unsigned LOG_W = 12;  // 0.5 ln(I/IREF), signed 3.9
  localparam int unsigned LOG_FRAC = 9;
  localparam int unsigned PHASE_W = 12;  // unsigned fraction of a turn
  localparam int unsigned FIELD_W = 10;  // field and baseband I/Q, signed 3.7
  localparam int unsigned FIELD_FRAC = 7;
  localparam int unsigned NCO_W = 32;  // NCO word and phase, fraction of a turn
  localparam int unsigned TAP_W = 12;  // FFE tap I/Q, signed 6.6
  localparam int unsigned TAP_FRAC = 6;
  localparam int unsigned TAP_ACC_W = 28;  // tap accumulator I/Q, signed 6.22
  localparam int unsigned TAP_REG_W = 16;  // tap as seen through APB, signed 6.10
  localparam int unsigned SOFT_W = 12;  // soft symbol I/Q, signed (see design notes)
  localparam int unsigned LLR_W = 5;  // LLR, signed, saturating
  localparam int unsigned LLR_PER_SYMBOL = 6;  // room for 64-QAM
  localparam int unsigned SYMBOL_BITS = LLR_PER_SYMBOL * LLR_W;
  localparam int unsigned COUNT_W = 32;

  // EQUALIZER
  localparam int unsigned FFE_TAPS = 25;
  localparam int unsigned TAP_INDEX_W = 5;  // 0..24 taps, 25 the window phase
  localparam int unsigned TAP_INDEX_P = 25;
  localparam int unsigned STEP_K_MIN = 6;
  localparam int unsigned STEP_K_MAX = 16;
  localparam int unsigned MSE_W = 16;  // running MSE, unsigned 0.16 of Es
  localparam int unsigned SNR_W = 16;  // SNR estimate, signed 8.8 dB
  localparam int unsigned NOISE_SCALE_W = 20;  // demapper noise scale, see design notes
  localparam int unsigned GUARD_THRESH_MIN = 48;  // 0.75 sample in 2.6
  localparam int unsigned HOLDOFF_W = 8;
  localparam int unsigned WINDOW_W = 8;  // power window bound, unsigned 2.6 of Es
  localparam int unsigned ES_QAM16 = 10;  // mean symbol power in constellation units
  localparam int unsigned ES_QAM64 = 42;
  localparam int unsigned BLOCK_POWER_W = 24;  // mean |z|^2 of an FFE block, unsigned, LSB 2^-14
  localparam int unsigned D_LMS = 17;  // LMS loop delay in blocks
  localparam int unsigned K_THRESH_W = 10;  // threshold of K, unsigned 2.8
  localparam int unsigned LMS_Z2_W = 24;  // running mean of |z|^2, see LMS notes
  localparam int unsigned LMS_Z4_W = 32;  // running mean of |z|^4, see LMS notes

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // TUSER bits
  localparam int unsigned TUSER_W = 2;
  localparam int unsigned TUSER_DISC = 0;
  localparam int unsigned TUSER_SLIP = 1;

  // INTERRUPT SOURCES
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_LOST_VALID = 0;
  localparam int unsigned IRQ_DROP = 1;
  localparam int unsigned IRQ_SLIP = 2;
  localparam int unsigned IRQ_SNAP_DONE = 3;
  localparam int unsigned IRQ_TAP_SAT = 4;
  localparam int unsigned IRQ_MODE_CHANGE = 5;
  localparam int unsigned IRQ_APPLY_IGNORED = 6;
  localparam int unsigned IRQ_CDC_SAT = 7;  // CDC builds only

  // DERIVED SIZES
  function automatic int unsigned symbols(input int unsigned lanes);
    return lanes / 2;
  endfunction

  function automatic int unsigned rlanes(input int unsigned lanes, input bit low_cspr);
    return low_cspr ? 2 * lanes : lanes;
  endfunction

  function automatic int unsigned err_symbols(input int unsigned lanes);
    return lanes / 14;
  endfunction

  function automatic int unsigned tdata_w(input int unsigned lanes);
    return ((symbols(lanes) * SYMBOL_BITS + 7) / 8) * 8;
  endfunction

  // HILBERT FIR LATENCY, CYCLES FROM bqk_hilbert INPUT TO OUTPUT
  function automatic int unsigned hilbert_latency(input int unsigned lanes);
    return (31 + lanes - 1) / lanes + 4;
  endfunction

  // LMS MODE FORCING, 3 READS AS AUTOMATIC
  localparam logic [1:0] FORCE_AUTO = 2'd0;
  localparam logic [1:0] FORCE_RD = 2'd1;
  localparam logic [1:0] FORCE_DD = 2'd2;

  // APB BYTE MERGE
  function automatic logic [APB_DATA_W-1:0] merge_bytes(input logic [APB_DATA_W-1:0] old_value,
                                                        input logic [APB_DATA_W-1:0] new_value,
                                                        input logic [3:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = strobe[byte_index] ? new_value[8*byte_index+:8]
                                                   : old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  // SETTINGS, ONE STRUCT PER UNIT
  typedef struct packed {
    logic [DARK_W-1:0] dark_level;
    logic [GAIN_W-1:0] gain_set;
    logic [3:0]        loop_shift;
    logic              use_set;
    logic              freeze;
  } agc_cfg_t;

  typedef struct packed {logic [INT_W-1:0] floor_level;} log_cfg_t;

  typedef struct packed {
    logic signed [FIELD_W-1:0] level_set;
    logic [3:0]                loop_shift;
    logic                      use_set;
    logic                      freeze;
  } carrier_cfg_t;

  typedef struct packed {logic [NCO_W-1:0] freq;} nco_cfg_t;

  typedef struct packed {logic bank_sel;} ffe_cfg_t;

  typedef struct packed {
    logic [4:0]            step_k;
    logic [4:0]            leak_shift;
    logic                  freeze;
    logic [1:0]            force_mode;
    logic                  guard_en;
    logic [MSE_W-1:0]      mse_enter;
    logic [MSE_W-1:0]      mse_exit;
    logic [WINDOW_W-1:0]   power_high;
    logic [WINDOW_W-1:0]   power_low;
    logic [7:0]            guard_thresh;
    logic [HOLDOFF_W-1:0]  guard_holdoff;
    logic [K_THRESH_W-1:0] k16_enter;
    logic [K_THRESH_W-1:0] k16_exit;
    logic [K_THRESH_W-1:0] k64_enter;
    logic [K_THRESH_W-1:0] k64_exit;
    logic [K_THRESH_W-1:0] cm64_stage;
    logic [MSE_W-1:0]      mse64_enter;
    logic [MSE_W-1:0]      mse64_exit;
  } lms_cfg_t;

  typedef struct packed {
    logic [3:0] kp_shift;
    logic [4:0] ki_shift;
  } cpr_cfg_t;

  typedef struct packed {
    logic       qam64;
    logic [1:0] rotation;
  } demap_cfg_t;

  typedef struct packed {logic [3:0] avg_shift;} mse_cfg_t;

  typedef struct packed {logic bank_sel;} cdc_cfg_t;

  typedef struct packed {
    agc_cfg_t     agc;
    log_cfg_t     log;
    carrier_cfg_t carrier;
    nco_cfg_t     nco;
    ffe_cfg_t     ffe;
    lms_cfg_t     lms;
    cpr_cfg_t     cpr;
    demap_cfg_t   demap;
    mse_cfg_t     mse;
    cdc_cfg_t     cdc;
  } cfg_t;

endpackage
