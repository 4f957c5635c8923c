// APB4 register file with shadowed settings, apply tag, snapshot and interrupts.
module bqk_regs
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 140,
    parameter bit          LOW_CSPR = 1'b0,
    parameter bit          CDC      = 1'b0,
    parameter bit          VOLTERRA = 1'b0,

    localparam int unsigned CLIP_INC_W  = $clog2(LANES + 1),
    localparam int unsigned FLOOR_INC_W = $clog2(rlanes(LANES, LOW_CSPR) + 1),
    localparam int unsigned CDC_N       = cdc_n(LANES, CDC_OVERLAP),
    localparam int unsigned CDC_INDEX_W = $clog2(CDC_N)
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
    input logic [  GAIN_W-1:0] i_agc_gain,
    input logic [ FIELD_W-1:0] i_carrier_level,
    input logic [   MSE_W-1:0] i_mse,
    input logic [        15:0] i_snr_db,
    input logic [ PHASE_W-1:0] i_cpr_phase,
    input logic                i_dd_mode,
    input logic                i_mode_hold,
    input logic                i_cm_stage,
    input logic [LMS_Z2_W-1:0] i_lms_z2,
    input logic [LMS_Z4_W-1:0] i_lms_z4,

    // Compensator coefficient port, idle when CDC = 0
    output logic                   o_cdc_coef_wr,
    output logic                   o_cdc_coef_bank,
    output logic [CDC_INDEX_W-1:0] o_cdc_coef_index,
    output logic [ CDC_COEF_W-1:0] o_cdc_coef_wdata_i,
    output logic [ CDC_COEF_W-1:0] o_cdc_coef_wdata_q,
    output logic                   o_cdc_coef_rd_bank,
    output logic [CDC_INDEX_W-1:0] o_cdc_coef_rd_index,
    input  logic [ CDC_COEF_W-1:0] i_cdc_coef_rdata_i,
    input  logic [ CDC_COEF_W-1:0] i_cdc_coef_rdata_q,
    input  logic                   i_cdc_active_bank,
    input  logic                   i_cdc_sat,

    // Volterra kernel settings and bank port, idle when VOLTERRA = 0
    output volterra_cfg_t                      o_vol_cfg,
    output logic                               o_kernel_wr,
    output logic                               o_kernel_bank,
    output logic          [KERNEL_INDEX_W-1:0] o_kernel_index,
    output logic          [    APB_DATA_W-1:0] o_kernel_wdata,
    output logic                               o_kernel_rd_bank,
    output logic          [KERNEL_INDEX_W-1:0] o_kernel_rd_index,
    input  logic          [    APB_DATA_W-1:0] i_kernel_rdata,
    output logic          [KERNEL_INDEX_W-1:0] o_ksnap_index,
    input  logic          [    APB_DATA_W-1:0] i_ksnap_data,
    input  logic                               i_kernel_sat,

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
  localparam word_addr_t ADDR_TAP_INDEX = word_addr_t'(12'h200 >> 2);
  localparam word_addr_t ADDR_TAP_WDATA = word_addr_t'(12'h204 >> 2);
  localparam word_addr_t ADDR_SNAP_INDEX = word_addr_t'(12'h210 >> 2);
  localparam word_addr_t ADDR_SNAP_DATA = word_addr_t'(12'h214 >> 2);
  localparam word_addr_t ADDR_CDC_INDEX = word_addr_t'(12'h230 >> 2);
  localparam word_addr_t ADDR_CDC_DATA = word_addr_t'(12'h234 >> 2);
  localparam word_addr_t ADDR_KERNEL_INDEX = word_addr_t'(12'h240 >> 2);
  localparam word_addr_t ADDR_KERNEL_DATA = word_addr_t'(12'h244 >> 2);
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
  localparam word_addr_t ADDR_LMS_Z2 = word_addr_t'(12'h394 >> 2);
  localparam word_addr_t ADDR_LMS_Z4 = word_addr_t'(12'h398 >> 2);

  // Field positions
  localparam int unsigned CMD_APPLY = 0;
  localparam int unsigned CMD_SNAPSHOT = 1;
  localparam int unsigned CMD_CLEAR_COUNTERS = 2;
  localparam int unsigned TAP_BANK_BIT = 8;
  localparam int unsigned SNAP_ENTRIES = FFE_TAPS + 1;
  localparam int unsigned BUILD_LOW_CSPR_BIT = 16;
  localparam int unsigned BUILD_CDC_BIT = 17;
  localparam int unsigned STATUS_CDC_BANK_BIT = 5;
  localparam int unsigned STATUS_MODE_HOLD_BIT = 6;
  localparam int unsigned STATUS_CM_STAGE_BIT = 7;
  localparam int unsigned CDC_BANK_BIT = 8;
  localparam int unsigned CDC_DATA_Q_LSB = 16;
  localparam int unsigned BUILD_VOLTERRA_BIT = 18;
  localparam int unsigned STATUS_KERNEL_SAT_BIT = 8;
  localparam int unsigned KERNEL_BANK_BIT = 8;
  localparam int unsigned IRQ_KERNEL_SAT = 8;

  // The snapshot index and the interrupt word grow by the kernel's entries
  localparam int unsigned SNAP_INDEX_W = VOLTERRA ? KSNAP_INDEX_W : TAP_INDEX_W;
  localparam int unsigned IRQ_BITS = VOLTERRA ? IRQ_KERNEL_SAT + 1 : IRQ_W;

  // The compensator's interrupt source exists only in CDC builds
  localparam logic [IRQ_BITS-1:0] IRQ_USED = CDC ? '1 : ~(IRQ_BITS'(1) << IRQ_CDC_SAT);

  // STATE
  cfg_t                          pending;

  logic                          pready_r;
  logic                          soft_rst_r;
  logic                          apply_r;
  logic                          apply_busy_r;
  logic                          snap_busy_r;
  logic       [    IRQ_BITS-1:0] irq_status_r;
  logic       [    IRQ_BITS-1:0] irq_status_nxt;
  logic       [    IRQ_BITS-1:0] irq_enable_r;
  logic       [    IRQ_BITS-1:0] irq_enable_nxt;
  logic                          irq_r;
  logic       [ TAP_INDEX_W-1:0] tap_index_r;
  logic                          tap_bank_r;
  logic       [  APB_DATA_W-1:0] tap_wdata_r;
  logic                          tap_wr_r;
  logic       [SNAP_INDEX_W-1:0] snap_index_r;

  // APB DECODE
  word_addr_t                    word_addr;
  logic                          access;
  logic                          write_access;
  logic                          read_access;
  logic                          mapped;
  logic                          read_only;
  logic                          tap_refused;
  logic                          error;
  logic                          write_ok;
  logic       [  APB_DATA_W-1:0] read_value;

  logic       [  APB_DATA_W-1:0] image_tap_index;
  logic       [  APB_DATA_W-1:0] image_status;
  logic                          shadow_hit;
  logic       [  APB_DATA_W-1:0] shadow_value;
  logic       [  APB_DATA_W-1:0] image_cdc_index;
  logic       [  APB_DATA_W-1:0] image_cdc_data;
  logic                          cdc_refused;
  logic                          cdc_bank_in_use;
  logic       [  APB_DATA_W-1:0] image_kernel_index;
  logic       [  APB_DATA_W-1:0] image_kernel_data;
  logic       [  APB_DATA_W-1:0] image_ksnap_data;
  logic                          kernel_refused;
  logic                          kernel_sat_seen;

  logic                          cmd_write;
  logic                          apply_request;
  logic                          apply_accept;
  logic                          apply_ignored;
  logic                          snap_accept;
  logic                          snap_done;
  logic                          clear_counters;
  logic                          tap_write;
  logic       [    IRQ_BITS-1:0] irq_source;
  logic       [    IRQ_BITS-1:0] irq_clear;

  logic       [     COUNT_W-1:0] clip_count;
  logic       [     COUNT_W-1:0] floor_count;
  logic       [     COUNT_W-1:0] lost_valid_count;
  logic       [     COUNT_W-1:0] drop_count;
  logic       [     COUNT_W-1:0] slip_count;
  logic       [     COUNT_W-1:0] mode_change_count;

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
      ADDR_LMS_Z2, ADDR_LMS_Z4: read_only = 1'b1;
      ADDR_CTRL, ADDR_CMD, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE: read_only = 1'b0;
      ADDR_TAP_INDEX, ADDR_TAP_WDATA, ADDR_SNAP_INDEX: read_only = 1'b0;
      ADDR_CDC_INDEX, ADDR_CDC_DATA: mapped = CDC;
      ADDR_KERNEL_INDEX, ADDR_KERNEL_DATA: mapped = VOLTERRA;
      default: mapped = shadow_hit;
    endcase
  end

  // Tap writes only go to the idle bank and never during an apply
  assign tap_refused = (tap_bank_r == i_active_bank) || apply_busy_r
                       || (tap_index_r > TAP_INDEX_W'(TAP_INDEX_P));

  assign error = access && (!mapped || (i_pwrite && read_only)
                            || (i_pwrite && (word_addr == ADDR_TAP_WDATA) && tap_refused)
                            || (i_pwrite && (word_addr == ADDR_CDC_DATA) && cdc_refused)
                            || (i_pwrite && (word_addr == ADDR_KERNEL_DATA) && kernel_refused));
  assign write_ok = write_access && !error;

  assign o_pslverr = error;
  assign o_prdata = (read_access && !error) ? read_value : '0;

  // LOCAL IMAGES
  always_comb begin
    image_tap_index = '0;
    image_tap_index[TAP_INDEX_W-1:0] = tap_index_r;
    image_tap_index[TAP_BANK_BIT] = tap_bank_r;

    image_status = '0;
    image_status[0] = apply_busy_r;
    image_status[1] = snap_busy_r;
    image_status[2] = i_dd_mode;
    image_status[3] = soft_rst_r;
    image_status[4] = i_active_bank;
    image_status[STATUS_CDC_BANK_BIT] = cdc_bank_in_use;
    image_status[STATUS_MODE_HOLD_BIT] = i_mode_hold;
    image_status[STATUS_CM_STAGE_BIT] = i_cm_stage;
    image_status[STATUS_KERNEL_SAT_BIT] = kernel_sat_seen;
  end

  // READ MUX
  always_comb begin
    read_value = '0;
    unique case (word_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: begin
        read_value[15:0] = 16'(LANES);
        read_value[BUILD_LOW_CSPR_BIT] = LOW_CSPR;
        read_value[BUILD_CDC_BIT] = CDC;
        read_value[BUILD_VOLTERRA_BIT] = VOLTERRA;
      end
      ADDR_CTRL: read_value = APB_DATA_W'(soft_rst_r);
      ADDR_STATUS: read_value = image_status;
      ADDR_IRQ_STATUS: read_value = APB_DATA_W'(irq_status_r);
      ADDR_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable_r);
      ADDR_TAP_INDEX: read_value = image_tap_index;
      ADDR_SNAP_INDEX: read_value = APB_DATA_W'(snap_index_r);
      ADDR_SNAP_DATA: begin
        if (snap_index_r < SNAP_INDEX_W'(SNAP_ENTRIES)) begin
          read_value = i_snap_data;
        end else begin
          read_value = image_ksnap_data;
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
      ADDR_LMS_Z2: read_value = APB_DATA_W'(i_lms_z2);
      ADDR_LMS_Z4: read_value = APB_DATA_W'(i_lms_z4);
      ADDR_CDC_INDEX: read_value = image_cdc_index;
      ADDR_CDC_DATA: read_value = image_cdc_data;
      ADDR_KERNEL_INDEX: read_value = image_kernel_index;
      ADDR_KERNEL_DATA: read_value = image_kernel_data;
      default: read_value = shadow_value;
    endcase
  end

  // SHADOW AND PENDING SET
  bqk_regs_shadow #(
      .CDC     (CDC),
      .VOLTERRA(VOLTERRA)
  ) u_shadow (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word_addr  (word_addr),
      .i_write      (write_ok),
      .i_wdata      (i_pwdata),
      .i_strobe     (i_pstrb),
      .i_apply      (apply_accept),
      .o_hit        (shadow_hit),
      .o_read_value (shadow_value),
      .o_pending    (pending),
      .o_vol_pending(o_vol_cfg)
  );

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
    irq_source[IRQ_CDC_SAT] = CDC && i_cdc_sat;
    if (VOLTERRA) begin
      irq_source[IRQ_BITS-1] = i_kernel_sat;
    end

    // Strobes per byte, since the kernel's bit 8 sits in byte 1
    irq_clear = '0;
    irq_enable_nxt = irq_enable_r;
    for (int b = 0; b < IRQ_BITS; b++) begin
      if (write_ok && (word_addr == ADDR_IRQ_STATUS) && i_pstrb[b/8]) begin
        irq_clear[b] = i_pwdata[b];
      end
      if (write_ok && (word_addr == ADDR_IRQ_ENABLE) && i_pstrb[b/8]) begin
        irq_enable_nxt[b] = i_pwdata[b] && IRQ_USED[b];
      end
    end

    // A source wins over a clear in the same cycle
    irq_status_nxt = ((irq_status_r & ~irq_clear) | irq_source) & IRQ_USED;
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      soft_rst_r <= 1'b0;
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
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      apply_r <= apply_accept;
      tap_wr_r <= tap_write;

      if (write_ok && (word_addr == ADDR_CTRL) && i_pstrb[0]) begin
        soft_rst_r <= i_pwdata[0];
      end

      // Apply tag
      if (apply_accept) begin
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
        snap_index_r <= i_pwdata[SNAP_INDEX_W-1:0];
      end
    end
  end

  // COMPENSATOR COEFFICIENTS
  if (CDC) begin : gen_cdc
    logic [CDC_INDEX_W-1:0] index_r;
    logic                   bank_r;
    logic                   coef_wr_r;
    logic                   coef_bank_r;
    logic [CDC_INDEX_W-1:0] coef_index_r;
    logic [ CDC_COEF_W-1:0] coef_i_r;
    logic [ CDC_COEF_W-1:0] coef_q_r;
    logic                   index_write;
    logic                   data_access;
    logic                   data_write;
    // verilator lint_off UNUSEDSIGNAL
    // Bits outside the I and Q fields are reserved
    logic [ APB_DATA_W-1:0] data_merged;
    // verilator lint_on UNUSEDSIGNAL

    // The bank read data is registered from the index and bank of the
    // previous cycle. Both change only at the end of an access, and APB puts
    // a setup cycle before the next one, so the data is always current.
    always_comb begin
      image_cdc_index = '0;
      image_cdc_index[CDC_INDEX_W-1:0] = index_r;
      image_cdc_index[CDC_BANK_BIT] = bank_r;

      image_cdc_data = '0;
      image_cdc_data[CDC_COEF_W-1:0] = i_cdc_coef_rdata_i;
      image_cdc_data[CDC_DATA_Q_LSB+:CDC_COEF_W] = i_cdc_coef_rdata_q;
    end

    // Writes only go to the bank not in use and never during an apply
    assign cdc_refused = (bank_r == i_cdc_active_bank) || apply_busy_r;
    assign cdc_bank_in_use = i_cdc_active_bank;

    assign index_write = write_ok && (word_addr == ADDR_CDC_INDEX);
    assign data_access = access && !error && (word_addr == ADDR_CDC_DATA);
    assign data_write = data_access && i_pwrite;
    assign data_merged = merge_bytes(image_cdc_data, i_pwdata, i_pstrb);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        index_r <= '0;
        bank_r <= 1'b0;
        coef_wr_r <= 1'b0;
        coef_bank_r <= 1'b0;
        coef_index_r <= '0;
        coef_i_r <= '0;
        coef_q_r <= '0;
      end else begin
        coef_wr_r <= data_write;

        // Index and bank
        if (index_write) begin
          if (i_pstrb[0]) begin
            index_r <= i_pwdata[CDC_INDEX_W-1:0];
          end
          if (i_pstrb[1]) begin
            bank_r <= i_pwdata[CDC_BANK_BIT];
          end
        end else if (data_access) begin
          index_r <= index_r + 1'b1;
        end

        // Coefficient write
        if (data_write) begin
          coef_bank_r <= bank_r;
          coef_index_r <= index_r;
          coef_i_r <= data_merged[CDC_COEF_W-1:0];
          coef_q_r <= data_merged[CDC_DATA_Q_LSB+:CDC_COEF_W];
        end
      end
    end

    assign o_cdc_coef_wr = coef_wr_r;
    assign o_cdc_coef_bank = coef_bank_r;
    assign o_cdc_coef_index = coef_index_r;
    assign o_cdc_coef_wdata_i = coef_i_r;
    assign o_cdc_coef_wdata_q = coef_q_r;
    assign o_cdc_coef_rd_bank = bank_r;
    assign o_cdc_coef_rd_index = index_r;

  end else begin : gen_no_cdc
    // verilator lint_off UNUSEDSIGNAL
    // The coefficient port has no compensator behind it in this build
    logic unused_inputs;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_inputs = ^{i_cdc_coef_rdata_i, i_cdc_coef_rdata_q, i_cdc_active_bank, i_cdc_sat};

    assign image_cdc_index = '0;
    assign image_cdc_data = '0;
    assign cdc_refused = 1'b1;
    assign cdc_bank_in_use = 1'b0;
    assign o_cdc_coef_wr = 1'b0;
    assign o_cdc_coef_bank = 1'b0;
    assign o_cdc_coef_index = '0;
    assign o_cdc_coef_wdata_i = '0;
    assign o_cdc_coef_wdata_q = '0;
    assign o_cdc_coef_rd_bank = 1'b0;
    assign o_cdc_coef_rd_index = '0;
  end

  // VOLTERRA KERNEL BANK
  if (VOLTERRA) begin : gen_kernel
    logic [KERNEL_INDEX_W-1:0] index_r;
    logic                      bank_r;
    logic                      kernel_wr_r;
    logic                      kernel_bank_r;
    logic [KERNEL_INDEX_W-1:0] kernel_index_r;
    logic [    APB_DATA_W-1:0] kernel_wdata_r;
    logic                      sat_seen_r;
    logic                      index_write;
    logic                      data_access;
    logic                      data_write;

    // As for the compensator bank, the read data comes from the index and
    // bank of the previous cycle, which an access never changes in its own
    // cycle.
    always_comb begin
      image_kernel_index = '0;
      image_kernel_index[KERNEL_INDEX_W-1:0] = index_r;
      image_kernel_index[KERNEL_BANK_BIT] = bank_r;
    end

    assign image_kernel_data = i_kernel_rdata;
    assign image_ksnap_data = (snap_index_r >= SNAP_INDEX_W'(KSNAP_BASE))
        && (snap_index_r <= SNAP_INDEX_W'(KSNAP_BASE + KERNEL_INDEX_PSI)) ? i_ksnap_data : '0;

    // Writes only go to the idle tap bank and never during an apply
    assign kernel_refused = (bank_r == i_active_bank) || apply_busy_r;

    assign index_write = write_ok && (word_addr == ADDR_KERNEL_INDEX);
    assign data_access = access && !error && (word_addr == ADDR_KERNEL_DATA);
    assign data_write = data_access && i_pwrite;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        index_r <= '0;
        bank_r <= 1'b0;
        kernel_wr_r <= 1'b0;
        kernel_bank_r <= 1'b0;
        kernel_index_r <= '0;
        kernel_wdata_r <= '0;
        sat_seen_r <= 1'b0;
      end else begin
        kernel_wr_r <= data_write;

        // Index and bank
        if (index_write) begin
          if (i_pstrb[0]) begin
            index_r <= i_pwdata[KERNEL_INDEX_W-1:0];
          end
          if (i_pstrb[1]) begin
            bank_r <= i_pwdata[KERNEL_BANK_BIT];
          end
        end else if (data_access) begin
          index_r <= index_r + 1'b1;
        end

        // Entry write, strobed bytes merged into the entry's image
        if (data_write) begin
          kernel_bank_r  <= bank_r;
          kernel_index_r <= index_r;
          kernel_wdata_r <= merge_bytes(image_kernel_data, i_pwdata, i_pstrb);
        end

        if (i_kernel_sat) begin
          sat_seen_r <= 1'b1;
        end
      end
    end

    assign kernel_sat_seen = sat_seen_r;
    assign o_kernel_wr = kernel_wr_r;
    assign o_kernel_bank = kernel_bank_r;
    assign o_kernel_index = kernel_index_r;
    assign o_kernel_wdata = kernel_wdata_r;
    assign o_kernel_rd_bank = bank_r;
    assign o_kernel_rd_index = index_r;
    assign o_ksnap_index = snap_index_r[KERNEL_INDEX_W-1:0];

  end else begin : gen_no_kernel
    // verilator lint_off UNUSEDSIGNAL
    // The kernel port has no kernel behind it in this build
    logic unused_kernel;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_kernel = ^{i_kernel_rdata, i_ksnap_data, i_kernel_sat};

    assign image_kernel_index = '0;
    assign image_kernel_data = '0;
    assign image_ksnap_data = '0;
    assign kernel_refused = 1'b1;
    assign kernel_sat_seen = 1'b0;
    assign o_kernel_wr = 1'b0;
    assign o_kernel_bank = 1'b0;
    assign o_kernel_index = '0;
    assign o_kernel_wdata = '0;
    assign o_kernel_rd_bank = 1'b0;
    assign o_kernel_rd_index = '0;
    assign o_ksnap_index = '0;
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
  assign o_cfg = pending;
  assign o_tap_wr = tap_wr_r;
  assign o_tap_bank = tap_bank_r;
  assign o_tap_index = tap_index_r;
  assign o_tap_wdata = tap_wdata_r;
  assign o_snap_req = snap_busy_r;
  assign o_snap_index = snap_index_r[TAP_INDEX_W-1:0];
  assign o_irq = irq_r;

  // ASSERTIONS
`ifndef SYNTHESIS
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

  assert property (access |=> !i_penable)
  else $error("bqk_regs: APB access not followed by an idle or setup cycle");

  assert property (!$isunknown(o_pready) && !$isunknown(o_pslverr) && !$isunknown(o_irq))
  else $error("bqk_regs: APB or interrupt output unknown");

  // Apply tag
  assert property (o_apply |=> !o_apply)
  else $error("bqk_regs: apply tag longer than one cycle");

  assert property (o_apply |-> apply_busy_r)
  else $error("bqk_regs: apply tag without APPLY_BUSY");

  assert property (apply_busy_r && !apply_accept ##1 apply_busy_r |-> $stable(pending))
  else $error("bqk_regs: pending set changed while busy");

  assert property (i_apply_done |-> apply_busy_r)
  else $error("bqk_regs: apply tag returned while not busy");

  // Snapshot
  assert property (o_snap_req && !i_snap_done |=> o_snap_req)
  else $error("bqk_regs: snapshot request dropped early");

  // Tap writes
  assert property (o_tap_wr |-> (o_tap_bank != i_active_bank) && (o_tap_index <= TAP_INDEX_W'(TAP_INDEX_P)))
  else $error("bqk_regs: tap write to the active bank or past the last index");

  assert property (((irq_status_r | irq_enable_r) & ~IRQ_USED) == '0)
  else $error("bqk_regs: interrupt bit of an absent source set");

  // Coefficient port
  if (CDC) begin : gen_cdc_checks
    logic                 accessed;
    logic [CDC_INDEX_W:0] address;  // bank and bin of the read port
    logic [CDC_INDEX_W:0] written;  // bank and bin of the write port

    assign accessed = gen_cdc.data_access;
    assign address  = {o_cdc_coef_rd_bank, o_cdc_coef_rd_index};
    assign written  = {o_cdc_coef_bank, o_cdc_coef_index};

    // Last cycle's values. The checks skip the first cycle after i_rst_n,
    // where these still hold the cycle before the reset. The condition sits
    // in the property, because disable iff sees the values after the edge.
    logic                   settled_r;
    logic                   accessed_r;
    logic                   idle_r;
    logic                   write_r;
    logic [  CDC_INDEX_W:0] address_r;
    logic [  CDC_INDEX_W:0] written_r;
    logic [CDC_INDEX_W-1:0] next_index_r;

    always_ff @(posedge i_clk) begin
      settled_r <= i_rst_n;
      accessed_r <= accessed;
      idle_r <= !accessed && !gen_cdc.index_write;
      write_r <= o_cdc_coef_wr;
      address_r <= address;
      written_r <= written;
      next_index_r <= o_cdc_coef_rd_index + 1'b1;
    end

    // Read data current in every access cycle
    assert property (settled_r && accessed |-> address == address_r)
    else $error("bqk_regs: coefficient read address changed before the access");

    assert property (settled_r && accessed |-> !(write_r && (written_r == address)))
    else $error("bqk_regs: coefficient read overlaps a write to the same bin");

    // Accepted accesses step the index by one, wrapping at CDC_N
    assert property (settled_r && accessed_r |-> o_cdc_coef_rd_index == next_index_r)
    else $error("bqk_regs: coefficient index did not step");

    assert property (settled_r && idle_r |-> address == address_r)
    else $error("bqk_regs: coefficient index changed without an access");

    // Writes reach only the bank not in use, outside an apply
    assert property (o_cdc_coef_wr |-> (o_cdc_coef_bank != i_cdc_active_bank) && !apply_busy_r)
    else $error("bqk_regs: coefficient write to the bank in use or during an apply");

    assert property (o_cdc_coef_wr |=> !o_cdc_coef_wr)
    else $error("bqk_regs: coefficient write longer than one cycle");
  end else begin : gen_no_cdc_checks
    assert property (!o_cdc_coef_wr && !cdc_bank_in_use)
    else $error("bqk_regs: coefficient port active in a build without the compensator");
  end

  // Kernel bank port
  if (VOLTERRA) begin : gen_kernel_checks
    assert property (o_kernel_wr |-> (o_kernel_bank != i_active_bank) && !apply_busy_r)
    else $error("bqk_regs: kernel write to the active bank or during an apply");

    assert property (o_kernel_wr |=> !o_kernel_wr)
    else $error("bqk_regs: kernel write longer than one cycle");

    assert property (gen_kernel.data_access |=> o_kernel_rd_index == $past(
        o_kernel_rd_index
    ) + 1'b1)
    else $error("bqk_regs: kernel index did not step");

    assert property (i_kernel_sat |=> kernel_sat_seen && irq_status_r[IRQ_KERNEL_SAT])
    else $error("bqk_regs: kernel saturation not recorded");
  end else begin : gen_no_kernel_checks
    assert property (!o_kernel_wr && !kernel_sat_seen)
    else $error("bqk_regs: kernel port active in a build without the kernel");
  end

  // Interrupt output follows status and enable
  assert property (o_irq == |(irq_status_r & irq_enable_r))
  else $error("bqk_regs: interrupt output disagrees with status");
`endif

endmodule
