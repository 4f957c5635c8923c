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

  // STATE
  logic pready_r;
  logic soft_rst_r;
  cfg_t pending;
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

  logic [APB_DATA_W-1:0] image_tap_index;
  logic [APB_DATA_W-1:0] image_status;
  logic                  shadow_hit;
  logic [APB_DATA_W-1:0] shadow_value;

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
      ADDR_TAP_INDEX, ADDR_TAP_WDATA, ADDR_SNAP_INDEX: read_only = 1'b0;
      default: mapped = shadow_hit;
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
      default: read_value = shadow_value;
    endcase
  end

  // SHADOW AND PENDING SET
  bqk_regs_shadow u_shadow (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_word_addr (word_addr),
      .i_write     (write_ok),
      .i_wdata     (i_pwdata),
      .i_strobe    (i_pstrb),
      .i_apply     (apply_accept),
      .o_hit       (shadow_hit),
      .o_read_value(shadow_value),
      .o_pending   (pending)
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
  assign o_cfg = pending;
  assign o_tap_wr = tap_wr_r;
  assign o_tap_bank = tap_bank_r;
  assign o_tap_index = tap_index_r;
  assign o_tap_wdata = tap_wdata_r;
  assign o_snap_req = snap_busy_r;
  assign o_snap_index = snap_index_r;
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

  // Interrupt output follows status and enable
  assert property (o_irq == |(irq_status_r & irq_enable_r))
  else $error("bqk_regs: interrupt output disagrees with status");
`endif

endmodule
