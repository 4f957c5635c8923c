// APB4 register file with shadowed settings, apply tag, snapshot and interrupts.
module bqk_regs
  import bqk_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          LOW_CSPR = 1'b0,

    localparam int unsigned CLIP_INC_W  = $clog2(LANES + 1),
    localparam int unsigned FLOOR_INC_W = $clog2(rlanes(LANES, LOW_CSPR) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Soft reset and settings
    output logic o_soft_rst,
    output logic o_apply,
    output cfg_t o_cfg,
    input  logic i_apply_done,

    // Tap write port
    output logic                   o_tap_wr,
    output logic                   o_tap_bank,
    output logic [TAP_INDEX_W-1:0] o_tap_index,
    output logic [ APB_DATA_W-1:0] o_tap_wdata,
    input  logic                   i_active_bank,

    // Snapshot
    output logic                   o_snap_req,
    input  logic                   i_snap_done,
    output logic [TAP_INDEX_W-1:0] o_snap_index,
    input  logic [ APB_DATA_W-1:0] i_snap_data,

    // Counter and interrupt events
    input logic [ CLIP_INC_W-1:0] i_clip_count,
    input logic [FLOOR_INC_W-1:0] i_floor_count,
    input logic                   i_lost_valid,
    input logic                   i_drop,
    input logic                   i_slip,
    input logic                   i_mode_change,
    input logic                   i_tap_sat,

    // Monitors
    input logic [ GAIN_W-1:0] i_agc_gain,
    input logic [FIELD_W-1:0] i_carrier_level,
    input logic [  MSE_W-1:0] i_mse,
    input logic [       15:0] i_snr_db,
    input logic [PHASE_W-1:0] i_cpr_phase,
    input logic               i_dd_mode,

    output logic o_irq
);

  // REGISTER MAP
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  typedef logic [WORD_W-1:0] word_addr_t;

  localparam word_addr_t ADDR_ID = word_addr_t'(12'h000 >> 2);
  localparam word_addr_t ADDR_BUILD = word_addr_t'(12'h004 >> 2);
  localparam word_addr_t ADDR_CTRL = word_addr_t'(12'h008 >> 2);
  localparam word_addr_t ADDR_CMD = word_addr_t'(12'h00C >> 2);
  localparam word_addr_t ADDR_STATUS = word_addr_t'(12'h010 >> 2);
  localparam word_addr_t ADDR_IRQ_STATUS = word_addr_t'(12'h014 >> 2);
  localparam word_addr_t ADDR_IRQ_ENABLE = word_addr_t'(12'h018 >> 2);
  localparam word_addr_t ADDR_AGC_CTRL = word_addr_t'(12'h100 >> 2);
  localparam word_addr_t ADDR_AGC_GAIN_SET = word_addr_t'(12'h104 >> 2);
  localparam word_addr_t ADDR_DARK_LEVEL = word_addr_t'(12'h108 >> 2);
  localparam word_addr_t ADDR_LOG_FLOOR = word_addr_t'(12'h10C >> 2);
  localparam word_addr_t ADDR_CARRIER_CTRL = word_addr_t'(12'h110 >> 2);
  localparam word_addr_t ADDR_CARRIER_SET = word_addr_t'(12'h114 >> 2);
  localparam word_addr_t ADDR_NCO_FREQ = word_addr_t'(12'h118 >> 2);
  localparam word_addr_t ADDR_FFE_CTRL = word_addr_t'(12'h120 >> 2);
  localparam word_addr_t ADDR_LMS_CTRL = word_addr_t'(12'h130 >> 2);
  localparam word_addr_t ADDR_LMS_MSE_ENTER = word_addr_t'(12'h134 >> 2);
  localparam word_addr_t ADDR_LMS_MSE_EXIT = word_addr_t'(12'h138 >> 2);
  localparam word_addr_t ADDR_GUARD_CTRL = word_addr_t'(12'h13C >> 2);
  localparam word_addr_t ADDR_CPR_CTRL = word_addr_t'(12'h140 >> 2);
  localparam word_addr_t ADDR_DEMAP_CTRL = word_addr_t'(12'h144 >> 2);
  localparam word_addr_t ADDR_MSE_CTRL = word_addr_t'(12'h148 >> 2);
  localparam word_addr_t ADDR_TAP_INDEX = word_addr_t'(12'h200 >> 2);
  localparam word_addr_t ADDR_TAP_WDATA = word_addr_t'(12'h204 >> 2);
  localparam word_addr_t ADDR_SNAP_INDEX = word_addr_t'(12'h210 >> 2);
  localparam word_addr_t ADDR_SNAP_DATA = word_addr_t'(12'h214 >> 2);
  localparam word_addr_t ADDR_CLIP_COUNT = word_addr_t'(12'h300 >> 2);
  localparam word_addr_t ADDR_FLOOR_COUNT = word_addr_t'(12'h304 >> 2);
  localparam word_addr_t ADDR_LOST_VALID_COUNT = word_addr_t'(12'h308 >> 2);
  localparam word_addr_t ADDR_DROP_COUNT = word_addr_t'(12'h30C >> 2);
  localparam word_addr_t ADDR_SLIP_COUNT = word_addr_t'(12'h310 >> 2);
  localparam word_addr_t ADDR_MODE_CHANGE_COUNT = word_addr_t'(12'h314 >> 2);
  localparam word_addr_t ADDR_AGC_GAIN = word_addr_t'(12'h380 >> 2);
  localparam word_addr_t ADDR_CARRIER_EST = word_addr_t'(12'h384 >> 2);
  localparam word_addr_t ADDR_MSE = word_addr_t'(12'h388 >> 2);
  localparam word_addr_t ADDR_SNR_DB = word_addr_t'(12'h38C >> 2);
  localparam word_addr_t ADDR_CPR_PHASE = word_addr_t'(12'h390 >> 2);

  // Field positions
  localparam int unsigned CMD_APPLY = 0;
  localparam int unsigned CMD_SNAPSHOT = 1;
  localparam int unsigned CMD_CLEAR_COUNTERS = 2;
  localparam int unsigned TAP_BANK_BIT = 8;
  localparam int unsigned SNAP_ENTRIES = FFE_TAPS + 1;

  // Write clamps
  localparam logic [INT_W-1:0] FLOOR_MIN = INT_W'(1);
  localparam logic [INT_W-1:0] FLOOR_MAX = INT_W'((1 << (INT_W - 1)) - 1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_MIN = HOLDOFF_W'(D_LMS);
  localparam logic [3:0] AGC_SHIFT_MIN = 4'd3;  // smallest stable gain loop shift
  localparam logic [3:0] CARRIER_SHIFT_MIN = 4'd2;  // smallest stable carrier loop shift
  localparam logic [3:0] KP_SHIFT_MIN = 4'd3;  // smallest stable phase loop shifts
  localparam logic [4:0] KI_SHIFT_MIN = 5'd8;
  localparam logic [4:0] KI_SHIFT_ABOVE_KP = 5'd4;

  // RESET VALUES
  localparam cfg_t CFG_RESET = '{
      agc: '{
          dark_level: '0,
          gain_set: GAIN_W'(12'h100),
          loop_shift: 4'd9,
          use_set: 1'b0,
          freeze: 1'b0
      },
      log: '{floor_level: INT_W'(1)},
      carrier: '{level_set: '0, loop_shift: 4'd7, use_set: 1'b0, freeze: 1'b0},
      nco: '{freq: '0},
      ffe: '{bank_sel: 1'b0},
      lms: '{
          step_k: 5'd10,
          leak_shift: 5'd0,
          freeze: 1'b0,
          force_mode: FORCE_AUTO,
          guard_en: 1'b0,
          mse_enter: MSE_W'(16'h066e),
          mse_exit: MSE_W'(16'h1027),
          guard_thresh: 8'h40,
          guard_holdoff: HOLDOFF_W'(8'h20)
      },
      cpr: '{kp_shift: 4'd4, ki_shift: 5'd10},
      demap: '{qam64: 1'b0, rotation: 2'd0},
      mse: '{avg_shift: 4'd6}
  };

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

  // STATE
  logic pready_r;
  logic soft_rst_r;
  cfg_t shadow_r;
  cfg_t shadow_nxt;
  cfg_t pending_r;
  logic apply_r;
  logic apply_busy_r;
  logic snap_busy_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic irq_r;
  logic [TAP_INDEX_W-1:0] tap_index_r;
  logic tap_bank_r;
  logic [APB_DATA_W-1:0] tap_wdata_r;
  logic tap_wr_r;
  logic [TAP_INDEX_W-1:0] snap_index_r;

  // APB DECODE
  word_addr_t word_addr;
  logic access;
  logic write_access;
  logic read_access;
  logic mapped;
  logic read_only;
  logic tap_refused;
  logic error;
  logic write_ok;
  logic [APB_DATA_W-1:0] read_value;

  logic [APB_DATA_W-1:0] image_agc_ctrl;
  logic [APB_DATA_W-1:0] image_agc_gain_set;
  logic [APB_DATA_W-1:0] image_dark_level;
  logic [APB_DATA_W-1:0] image_log_floor;
  logic [APB_DATA_W-1:0] image_carrier_ctrl;
  logic [APB_DATA_W-1:0] image_carrier_set;
  logic [APB_DATA_W-1:0] image_nco_freq;
  logic [APB_DATA_W-1:0] image_ffe_ctrl;
  logic [APB_DATA_W-1:0] image_lms_ctrl;
  logic [APB_DATA_W-1:0] image_lms_mse_enter;
  logic [APB_DATA_W-1:0] image_lms_mse_exit;
  logic [APB_DATA_W-1:0] image_guard_ctrl;
  logic [APB_DATA_W-1:0] image_cpr_ctrl;
  logic [APB_DATA_W-1:0] image_demap_ctrl;
  logic [APB_DATA_W-1:0] image_mse_ctrl;
  logic [APB_DATA_W-1:0] image_tap_index;
  logic [APB_DATA_W-1:0] image_status;
  logic [APB_DATA_W-1:0] write_data;
  logic [           3:0] kp_shift_clamped;
  logic [           4:0] ki_shift_floor;

  logic cmd_write;
  logic apply_request;
  logic apply_accept;
  logic apply_ignored;
  logic snap_accept;
  logic snap_done;
  logic clear_counters;
  logic tap_write;
  logic [IRQ_W-1:0] irq_source;
  logic [IRQ_W-1:0] irq_clear;

  logic [COUNT_W-1:0] clip_count;
  logic [COUNT_W-1:0] floor_count;
  logic [COUNT_W-1:0] lost_valid_count;
  logic [COUNT_W-1:0] drop_count;
  logic [COUNT_W-1:0] slip_count;
  logic [COUNT_W-1:0] mode_change_count;

  assign o_pready = pready_r && i_rst_n;
  assign access = i_psel && i_penable && o_pready;
  assign write_access = access && i_pwrite;
  assign read_access = access && !i_pwrite;
  assign word_addr = i_paddr[APB_ADDR_W-1:2];

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    unique case (word_addr)
      ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_SNAP_DATA: read_only = 1'b1;
      ADDR_CLIP_COUNT, ADDR_FLOOR_COUNT, ADDR_LOST_VALID_COUNT: read_only = 1'b1;
      ADDR_DROP_COUNT, ADDR_SLIP_COUNT, ADDR_MODE_CHANGE_COUNT: read_only = 1'b1;
      ADDR_AGC_GAIN, ADDR_CARRIER_EST, ADDR_MSE, ADDR_SNR_DB, ADDR_CPR_PHASE: read_only = 1'b1;
      ADDR_CTRL, ADDR_CMD, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: read_only = 1'b0;
      ADDR_AGC_CTRL, ADDR_AGC_GAIN_SET, ADDR_DARK_LEVEL, ADDR_LOG_FLOOR: read_only = 1'b0;
      ADDR_CARRIER_CTRL, ADDR_CARRIER_SET, ADDR_NCO_FREQ, ADDR_FFE_CTRL: read_only = 1'b0;
      ADDR_LMS_CTRL, ADDR_LMS_MSE_ENTER, ADDR_LMS_MSE_EXIT, ADDR_GUARD_CTRL: read_only = 1'b0;
      ADDR_CPR_CTRL, ADDR_DEMAP_CTRL, ADDR_MSE_CTRL: read_only = 1'b0;
      ADDR_TAP_INDEX, ADDR_TAP_WDATA, ADDR_SNAP_INDEX: read_only = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  // Tap writes only go to the idle bank and never during an apply
  assign tap_refused = (tap_bank_r == i_active_bank) || apply_busy_r
                       || (tap_index_r > TAP_INDEX_W'(TAP_INDEX_P));

  assign error = access && (!mapped || (i_pwrite && read_only)
                            || (i_pwrite && (word_addr == ADDR_TAP_WDATA) && tap_refused));
  assign write_ok = write_access && !error;

  assign o_pslverr = error;
  assign o_prdata = (read_access && !error) ? read_value : '0;

  // SHADOW IMAGES
  always_comb begin
    image_agc_ctrl = '0;
    image_agc_ctrl[0] = shadow_r.agc.freeze;
    image_agc_ctrl[1] = shadow_r.agc.use_set;
    image_agc_ctrl[7:4] = shadow_r.agc.loop_shift;

    image_agc_gain_set = APB_DATA_W'(shadow_r.agc.gain_set);
    image_dark_level = APB_DATA_W'(shadow_r.agc.dark_level);
    image_log_floor = APB_DATA_W'(shadow_r.log.floor_level);

    image_carrier_ctrl = '0;
    image_carrier_ctrl[0] = shadow_r.carrier.freeze;
    image_carrier_ctrl[1] = shadow_r.carrier.use_set;
    image_carrier_ctrl[7:4] = shadow_r.carrier.loop_shift;

    image_carrier_set = APB_DATA_W'(unsigned'(shadow_r.carrier.level_set));
    image_nco_freq = APB_DATA_W'(shadow_r.nco.freq);
    image_ffe_ctrl = APB_DATA_W'(shadow_r.ffe.bank_sel);

    image_lms_ctrl = '0;
    image_lms_ctrl[4:0] = shadow_r.lms.step_k;
    image_lms_ctrl[8] = shadow_r.lms.freeze;
    image_lms_ctrl[10:9] = shadow_r.lms.force_mode;
    image_lms_ctrl[12] = shadow_r.lms.guard_en;
    image_lms_ctrl[20:16] = shadow_r.lms.leak_shift;

    image_lms_mse_enter = APB_DATA_W'(shadow_r.lms.mse_enter);
    image_lms_mse_exit = APB_DATA_W'(shadow_r.lms.mse_exit);

    image_guard_ctrl = '0;
    image_guard_ctrl[7:0] = shadow_r.lms.guard_thresh;
    image_guard_ctrl[23:16] = shadow_r.lms.guard_holdoff;

    image_cpr_ctrl = '0;
    image_cpr_ctrl[3:0] = shadow_r.cpr.kp_shift;
    image_cpr_ctrl[12:8] = shadow_r.cpr.ki_shift;

    image_demap_ctrl = '0;
    image_demap_ctrl[0] = shadow_r.demap.qam64;
    image_demap_ctrl[9:8] = shadow_r.demap.rotation;

    image_mse_ctrl = APB_DATA_W'(shadow_r.mse.avg_shift);

    image_tap_index = '0;
    image_tap_index[TAP_INDEX_W-1:0] = tap_index_r;
    image_tap_index[TAP_BANK_BIT] = tap_bank_r;

    image_status = '0;
    image_status[0] = apply_busy_r;
    image_status[1] = snap_busy_r;
    image_status[2] = i_dd_mode;
    image_status[3] = soft_rst_r;
    image_status[4] = i_active_bank;
  end

  // READ MUX
  always_comb begin
    read_value = '0;
    unique case (word_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = {15'b0, LOW_CSPR, 16'(LANES)};
      ADDR_CTRL: read_value = APB_DATA_W'(soft_rst_r);
      ADDR_STATUS: read_value = image_status;
      ADDR_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_r);
      ADDR_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_r);
      ADDR_AGC_CTRL: read_value = image_agc_ctrl;
      ADDR_AGC_GAIN_SET: read_value = image_agc_gain_set;
      ADDR_DARK_LEVEL: read_value = image_dark_level;
      ADDR_LOG_FLOOR: read_value = image_log_floor;
      ADDR_CARRIER_CTRL: read_value = image_carrier_ctrl;
      ADDR_CARRIER_SET: read_value = image_carrier_set;
      ADDR_NCO_FREQ: read_value = image_nco_freq;
      ADDR_FFE_CTRL: read_value = image_ffe_ctrl;
      ADDR_LMS_CTRL: read_value = image_lms_ctrl;
      ADDR_LMS_MSE_ENTER: read_value = image_lms_mse_enter;
      ADDR_LMS_MSE_EXIT: read_value = image_lms_mse_exit;
      ADDR_GUARD_CTRL: read_value = image_guard_ctrl;
      ADDR_CPR_CTRL: read_value = image_cpr_ctrl;
      ADDR_DEMAP_CTRL: read_value = image_demap_ctrl;
      ADDR_MSE_CTRL: read_value = image_mse_ctrl;
      ADDR_TAP_INDEX: read_value = image_tap_index;
      ADDR_SNAP_INDEX: read_value = APB_DATA_W'(snap_index_r);
      ADDR_SNAP_DATA: begin
        if (snap_index_r < TAP_INDEX_W'(SNAP_ENTRIES)) begin
          read_value = i_snap_data;
        end
      end
      ADDR_CLIP_COUNT: read_value = clip_count;
      ADDR_FLOOR_COUNT: read_value = floor_count;
      ADDR_LOST_VALID_COUNT: read_value = lost_valid_count;
      ADDR_DROP_COUNT: read_value = drop_count;
      ADDR_SLIP_COUNT: read_value = slip_count;
      ADDR_MODE_CHANGE_COUNT: read_value = mode_change_count;
      ADDR_AGC_GAIN: read_value = APB_DATA_W'(i_agc_gain);
      ADDR_CARRIER_EST: read_value = APB_DATA_W'(i_carrier_level);
      ADDR_MSE: read_value = APB_DATA_W'(i_mse);
      ADDR_SNR_DB: read_value = APB_DATA_W'(i_snr_db);
      ADDR_CPR_PHASE: read_value = APB_DATA_W'(i_cpr_phase);
      default: read_value = '0;
    endcase
  end

  // SHADOW WRITES
  always_comb begin
    shadow_nxt = shadow_r;
    write_data = '0;
    kp_shift_clamped = '0;
    ki_shift_floor = '0;

    if (write_ok) begin
      unique case (word_addr)
        ADDR_AGC_CTRL: begin
          write_data = merge_bytes(image_agc_ctrl, i_pwdata, i_pstrb);
          shadow_nxt.agc.freeze = write_data[0];
          shadow_nxt.agc.use_set = write_data[1];
          if (write_data[7:4] < AGC_SHIFT_MIN) begin
            shadow_nxt.agc.loop_shift = AGC_SHIFT_MIN;
          end else begin
            shadow_nxt.agc.loop_shift = write_data[7:4];
          end
        end
        ADDR_AGC_GAIN_SET: begin
          write_data = merge_bytes(image_agc_gain_set, i_pwdata, i_pstrb);
          shadow_nxt.agc.gain_set = write_data[GAIN_W-1:0];
        end
        ADDR_DARK_LEVEL: begin
          write_data = merge_bytes(image_dark_level, i_pwdata, i_pstrb);
          shadow_nxt.agc.dark_level = write_data[DARK_W-1:0];
        end
        ADDR_LOG_FLOOR: begin
          write_data = merge_bytes(image_log_floor, i_pwdata, i_pstrb);
          if (write_data[INT_W-1:0] < FLOOR_MIN) begin
            shadow_nxt.log.floor_level = FLOOR_MIN;
          end else if (write_data[INT_W-1:0] > FLOOR_MAX) begin
            shadow_nxt.log.floor_level = FLOOR_MAX;
          end else begin
            shadow_nxt.log.floor_level = write_data[INT_W-1:0];
          end
        end
        ADDR_CARRIER_CTRL: begin
          write_data = merge_bytes(image_carrier_ctrl, i_pwdata, i_pstrb);
          shadow_nxt.carrier.freeze = write_data[0];
          shadow_nxt.carrier.use_set = write_data[1];
          if (write_data[7:4] < CARRIER_SHIFT_MIN) begin
            shadow_nxt.carrier.loop_shift = CARRIER_SHIFT_MIN;
          end else begin
            shadow_nxt.carrier.loop_shift = write_data[7:4];
          end
        end
        ADDR_CARRIER_SET: begin
          write_data = merge_bytes(image_carrier_set, i_pwdata, i_pstrb);
          shadow_nxt.carrier.level_set = write_data[FIELD_W-1:0];
        end
        ADDR_NCO_FREQ: begin
          write_data = merge_bytes(image_nco_freq, i_pwdata, i_pstrb);
          shadow_nxt.nco.freq = write_data[NCO_W-1:0];
        end
        ADDR_FFE_CTRL: begin
          write_data = merge_bytes(image_ffe_ctrl, i_pwdata, i_pstrb);
          shadow_nxt.ffe.bank_sel = write_data[0];
        end
        ADDR_LMS_CTRL: begin
          write_data = merge_bytes(image_lms_ctrl, i_pwdata, i_pstrb);
          if (write_data[4:0] < 5'(STEP_K_MIN)) begin
            shadow_nxt.lms.step_k = 5'(STEP_K_MIN);
          end else if (write_data[4:0] > 5'(STEP_K_MAX)) begin
            shadow_nxt.lms.step_k = 5'(STEP_K_MAX);
          end else begin
            shadow_nxt.lms.step_k = write_data[4:0];
          end
          shadow_nxt.lms.freeze = write_data[8];
          shadow_nxt.lms.force_mode = write_data[10:9];
          shadow_nxt.lms.guard_en = write_data[12];
          shadow_nxt.lms.leak_shift = write_data[20:16];
        end
        ADDR_LMS_MSE_ENTER: begin
          write_data = merge_bytes(image_lms_mse_enter, i_pwdata, i_pstrb);
          shadow_nxt.lms.mse_enter = write_data[MSE_W-1:0];
        end
        ADDR_LMS_MSE_EXIT: begin
          write_data = merge_bytes(image_lms_mse_exit, i_pwdata, i_pstrb);
          shadow_nxt.lms.mse_exit = write_data[MSE_W-1:0];
        end
        ADDR_GUARD_CTRL: begin
          write_data = merge_bytes(image_guard_ctrl, i_pwdata, i_pstrb);
          if (write_data[7:0] < 8'(GUARD_THRESH_MIN)) begin
            shadow_nxt.lms.guard_thresh = 8'(GUARD_THRESH_MIN);
          end else begin
            shadow_nxt.lms.guard_thresh = write_data[7:0];
          end
          if (write_data[16+:HOLDOFF_W] < HOLDOFF_MIN) begin
            shadow_nxt.lms.guard_holdoff = HOLDOFF_MIN;
          end else begin
            shadow_nxt.lms.guard_holdoff = write_data[16+:HOLDOFF_W];
          end
        end
        ADDR_CPR_CTRL: begin
          write_data = merge_bytes(image_cpr_ctrl, i_pwdata, i_pstrb);
          kp_shift_clamped = (write_data[3:0] < KP_SHIFT_MIN) ? KP_SHIFT_MIN : write_data[3:0];
          ki_shift_floor = 5'(kp_shift_clamped) + KI_SHIFT_ABOVE_KP;
          if (ki_shift_floor < KI_SHIFT_MIN) begin
            ki_shift_floor = KI_SHIFT_MIN;
          end
          shadow_nxt.cpr.kp_shift = kp_shift_clamped;
          if (write_data[12:8] < ki_shift_floor) begin
            shadow_nxt.cpr.ki_shift = ki_shift_floor;
          end else begin
            shadow_nxt.cpr.ki_shift = write_data[12:8];
          end
        end
        ADDR_DEMAP_CTRL: begin
          write_data = merge_bytes(image_demap_ctrl, i_pwdata, i_pstrb);
          shadow_nxt.demap.qam64 = write_data[0];
          shadow_nxt.demap.rotation = write_data[9:8];
        end
        ADDR_MSE_CTRL: begin
          write_data = merge_bytes(image_mse_ctrl, i_pwdata, i_pstrb);
          shadow_nxt.mse.avg_shift = write_data[3:0];
        end
        default: begin
        end
      endcase
    end
  end

  // COMMANDS
  assign cmd_write = write_ok && (word_addr == ADDR_CMD) && i_pstrb[0];
  assign apply_request = cmd_write && i_pwdata[CMD_APPLY];
  assign apply_accept = apply_request && !apply_busy_r;
  assign apply_ignored = apply_request && apply_busy_r;
  assign snap_accept = cmd_write && i_pwdata[CMD_SNAPSHOT] && !snap_busy_r;
  assign snap_done = i_snap_done && snap_busy_r;
  assign clear_counters = cmd_write && i_pwdata[CMD_CLEAR_COUNTERS];
  assign tap_write = write_ok && (word_addr == ADDR_TAP_WDATA);

  // INTERRUPTS
  always_comb begin
    irq_source = '0;
    irq_source[IRQ_LOST_VALID] = i_lost_valid;
    irq_source[IRQ_DROP] = i_drop;
    irq_source[IRQ_SLIP] = i_slip;
    irq_source[IRQ_SNAP_DONE] = snap_done;
    irq_source[IRQ_TAP_SAT] = i_tap_sat;
    irq_source[IRQ_MODE_CHANGE] = i_mode_change;
    irq_source[IRQ_APPLY_IGNORED] = apply_ignored;

    irq_clear = '0;
    if (write_ok && (word_addr == ADDR_IRQ_STATUS) && i_pstrb[0]) begin
      irq_clear = i_pwdata[IRQ_W-1:0];
    end

    irq_enable_nxt = irq_enable_r;
    if (write_ok && (word_addr == ADDR_IRQ_ENABLE) && i_pstrb[0]) begin
      irq_enable_nxt = i_pwdata[IRQ_W-1:0];
    end

    // A source wins over a clear in the same cycle
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_source;
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      soft_rst_r <= 1'b0;
      shadow_r <= CFG_RESET;
      pending_r <= CFG_RESET;
      apply_r <= 1'b0;
      apply_busy_r <= 1'b0;
      snap_busy_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      tap_index_r <= '0;
      tap_bank_r <= 1'b0;
      tap_wdata_r <= '0;
      tap_wr_r <= 1'b0;
      snap_index_r <= '0;
    end else begin
      pready_r <= 1'b1;
      shadow_r <= shadow_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      apply_r <= apply_accept;
      tap_wr_r <= tap_write;

      if (write_ok && (word_addr == ADDR_CTRL) && i_pstrb[0]) begin
        soft_rst_r <= i_pwdata[0];
      end

      // Apply tag and pending set
      if (apply_accept) begin
        pending_r <= shadow_r;
        apply_busy_r <= 1'b1;
      end else if (i_apply_done) begin
        apply_busy_r <= 1'b0;
      end

      // Snapshot request
      if (snap_accept) begin
        snap_busy_r <= 1'b1;
      end else if (i_snap_done) begin
        snap_busy_r <= 1'b0;
      end

      // Tap access registers
      if (write_ok && (word_addr == ADDR_TAP_INDEX)) begin
        if (i_pstrb[0]) begin
          tap_index_r <= i_pwdata[TAP_INDEX_W-1:0];
        end
        if (i_pstrb[1]) begin
          tap_bank_r <= i_pwdata[TAP_BANK_BIT];
        end
      end
      if (tap_write) begin
        tap_wdata_r <= merge_bytes(tap_wdata_r, i_pwdata, i_pstrb);
      end
      if (write_ok && (word_addr == ADDR_SNAP_INDEX) && i_pstrb[0]) begin
        snap_index_r <= i_pwdata[TAP_INDEX_W-1:0];
      end
    end
  end

  // COUNTERS
  bqk_regs_counters #(
      .CLIP_INC_W (CLIP_INC_W),
      .FLOOR_INC_W(FLOOR_INC_W)
  ) u_counters (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear_counters),
      .i_clip_count       (i_clip_count),
      .i_floor_count      (i_floor_count),
      .i_lost_valid       (i_lost_valid),
      .i_drop             (i_drop),
      .i_slip             (i_slip),
      .i_mode_change      (i_mode_change),
      .o_clip_count       (clip_count),
      .o_floor_count      (floor_count),
      .o_lost_valid_count (lost_valid_count),
      .o_drop_count       (drop_count),
      .o_slip_count       (slip_count),
      .o_mode_change_count(mode_change_count)
  );

  // OUTPUTS
  assign o_soft_rst = soft_rst_r;
  assign o_apply = apply_r;
  assign o_cfg = pending_r;
  assign o_tap_wr = tap_wr_r;
  assign o_tap_bank = tap_bank_r;
  assign o_tap_index = tap_index_r;
  assign o_tap_wdata = tap_wdata_r;
  assign o_snap_req = snap_busy_r;
  assign o_snap_index = snap_index_r;
  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (D_LMS <= 8'h20 && D_LMS < (1 << HOLDOFF_W))
    else $error("bqk_regs: D_LMS above the HOLDOFF reset value");
  end

  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("bqk_regs: PREADY high in reset");

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // APB protocol of the requester
  assert property (i_psel && !i_penable |=> i_psel && i_penable)
  else $error("bqk_regs: APB setup phase not followed by access phase");

  assert property (i_psel && i_penable && !o_pready |=> i_psel && i_penable)
  else $error("bqk_regs: APB transfer dropped during a wait state");

  assert property (i_psel && i_penable && !o_pready |=> $stable(i_paddr) && $stable(i_pwrite))
  else $error("bqk_regs: APB transfer changed during a wait state");

  assert property (!$isunknown(o_pready) && !$isunknown(o_pslverr) && !$isunknown(o_irq))
  else $error("bqk_regs: APB or interrupt output unknown");

  // Apply tag
  assert property (o_apply |=> !o_apply)
  else $error("bqk_regs: apply tag longer than one cycle");

  assert property (o_apply |-> apply_busy_r)
  else $error("bqk_regs: apply tag without APPLY_BUSY");

  assert property (apply_busy_r && !apply_accept ##1 apply_busy_r |-> $stable(pending_r))
  else $error("bqk_regs: pending set changed while busy");

  assert property (i_apply_done |-> apply_busy_r)
  else $error("bqk_regs: apply tag returned while not busy");

  // Snapshot
  assert property (o_snap_req && !i_snap_done |=> o_snap_req)
  else $error("bqk_regs: snapshot request dropped early");

  // Tap writes
  assert property (o_tap_wr |-> (o_tap_bank != i_active_bank) && (o_tap_index <= TAP_INDEX_W'(TAP_INDEX_P)))
  else $error("bqk_regs: tap write to the active bank or past the last index");

  // Stored fields inside their limits
  assert property (shadow_r.lms.step_k inside {[5'(STEP_K_MIN) : 5'(STEP_K_MAX)]})
  else $error("bqk_regs: STEP_K out of range");

  assert property (shadow_r.lms.guard_thresh >= 8'(GUARD_THRESH_MIN))
  else $error("bqk_regs: THRESH below its minimum");

  assert property (shadow_r.lms.guard_holdoff >= HOLDOFF_MIN)
  else $error("bqk_regs: HOLDOFF below D_LMS");

  assert property (shadow_r.log.floor_level inside {[FLOOR_MIN : FLOOR_MAX]})
  else $error("bqk_regs: LOG_FLOOR out of range");

  assert property (shadow_r.agc.loop_shift >= AGC_SHIFT_MIN &&
                   shadow_r.carrier.loop_shift >= CARRIER_SHIFT_MIN)
  else $error("bqk_regs: LOOP_SHIFT below its minimum");

  assert property (shadow_r.cpr.kp_shift >= KP_SHIFT_MIN && shadow_r.cpr.ki_shift >= KI_SHIFT_MIN &&
                   shadow_r.cpr.ki_shift >= 5'(shadow_r.cpr.kp_shift) + KI_SHIFT_ABOVE_KP)
  else $error("bqk_regs: CPR_CTRL outside the stable region");

  // Interrupt output follows status and enable
  assert property (o_irq == |(irq_status_r & irq_enable_r))
  else $error("bqk_regs: interrupt output disagrees with status");
`endif

endmodule
