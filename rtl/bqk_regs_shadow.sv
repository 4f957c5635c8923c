// Shadow and pending settings of the register file, with their write clamps.
module bqk_regs_shadow
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter bit CDC      = 1'b0,
    parameter bit VOLTERRA = 1'b0,

    localparam int unsigned WORD_W = APB_ADDR_W - 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [    WORD_W-1:0] i_word_addr,
    input  logic                           i_write,       // accepted write in its access cycle
    input  logic          [APB_DATA_W-1:0] i_wdata,
    input  logic          [           3:0] i_strobe,
    input  logic                           i_apply,       // accepted APPLY
    output logic                           o_hit,         // address of a shadowed register
    output logic          [APB_DATA_W-1:0] o_read_value,
    output cfg_t                           o_pending,
    output volterra_cfg_t                  o_vol_pending
);

  // REGISTER MAP
  typedef logic [WORD_W-1:0] word_addr_t;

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
  localparam word_addr_t ADDR_LMS_POWER_WINDOW = word_addr_t'(12'h14C >> 2);
  localparam word_addr_t ADDR_LMS_K16 = word_addr_t'(12'h150 >> 2);
  localparam word_addr_t ADDR_LMS_K64 = word_addr_t'(12'h154 >> 2);
  localparam word_addr_t ADDR_LMS_CM64 = word_addr_t'(12'h158 >> 2);
  localparam word_addr_t ADDR_LMS_MSE64 = word_addr_t'(12'h15C >> 2);
  localparam word_addr_t ADDR_CDC_CTRL = word_addr_t'(12'h160 >> 2);
  localparam word_addr_t ADDR_KERNEL_CTRL = word_addr_t'(12'h170 >> 2);

  // Field positions
  localparam int unsigned K_ENTER_LSB = 0;
  localparam int unsigned K_EXIT_LSB = 16;
  localparam int unsigned MSE_ENTER_LSB = 0;
  localparam int unsigned MSE_EXIT_LSB = 16;

  // Write clamps
  localparam logic [INT_W-1:0] FLOOR_MIN = INT_W'(1);
  localparam logic [INT_W-1:0] FLOOR_RESET = INT_W'(1);
  localparam logic [INT_W-1:0] FLOOR_MAX = INT_W'((1 << (INT_W - 1)) - 1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_MIN = HOLDOFF_W'(d_lms(VOLTERRA));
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
      log: '{floor_level: FLOOR_RESET},
      carrier: '{level_set: '0, loop_shift: 4'd7, use_set: 1'b0, freeze: 1'b0},
      nco: '{freq: '0},
      ffe: '{bank_sel: 1'b0},
      lms: '{
          step_k: 5'd10,
          leak_shift: 5'd0,
          freeze: 1'b0,
          force_mode: FORCE_AUTO,
          guard_en: 1'b0,
          mse_enter: MSE_W'(16'h1456),
          mse_exit: MSE_W'(16'h2000),
          power_high: WINDOW_W'(8'h80),
          power_low: WINDOW_W'(8'h28),
          guard_thresh: 8'h40,
          guard_holdoff: HOLDOFF_W'(8'h20),
          k16_enter: K_THRESH_W'(10'h188),
          k16_exit: K_THRESH_W'(10'h192),
          k64_enter: K_THRESH_W'(10'h16B),
          k64_exit: K_THRESH_W'(10'h17A),
          cm64_stage: K_THRESH_W'(10'h16C),
          mse64_enter: MSE_W'(16'h1456),
          mse64_exit: MSE_W'(16'h2000)
      },
      cpr: '{kp_shift: 4'd4, ki_shift: 5'd10},
      demap: '{qam64: 1'b0, rotation: 2'd0},
      mse: '{avg_shift: 4'd6},
      cdc: '{bank_sel: 1'b0}
  };

  cfg_t shadow_r;
  cfg_t shadow_nxt;
  cfg_t pending_r;

  // SHADOW IMAGES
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
  logic [APB_DATA_W-1:0] image_lms_power_window;
  logic [APB_DATA_W-1:0] image_guard_ctrl;
  logic [APB_DATA_W-1:0] image_cpr_ctrl;
  logic [APB_DATA_W-1:0] image_demap_ctrl;
  logic [APB_DATA_W-1:0] image_mse_ctrl;
  logic [APB_DATA_W-1:0] image_lms_k16;
  logic [APB_DATA_W-1:0] image_lms_k64;
  logic [APB_DATA_W-1:0] image_lms_cm64;
  logic [APB_DATA_W-1:0] image_lms_mse64;
  logic [APB_DATA_W-1:0] image_cdc_ctrl;
  logic [APB_DATA_W-1:0] image_kernel_ctrl;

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

    image_lms_power_window = '0;
    image_lms_power_window[0+:WINDOW_W] = shadow_r.lms.power_low;
    image_lms_power_window[8+:WINDOW_W] = shadow_r.lms.power_high;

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

    image_lms_k16 = '0;
    image_lms_k16[K_ENTER_LSB+:K_THRESH_W] = shadow_r.lms.k16_enter;
    image_lms_k16[K_EXIT_LSB+:K_THRESH_W] = shadow_r.lms.k16_exit;

    image_lms_k64 = '0;
    image_lms_k64[K_ENTER_LSB+:K_THRESH_W] = shadow_r.lms.k64_enter;
    image_lms_k64[K_EXIT_LSB+:K_THRESH_W] = shadow_r.lms.k64_exit;

    image_lms_cm64 = APB_DATA_W'(shadow_r.lms.cm64_stage);

    image_lms_mse64 = '0;
    image_lms_mse64[MSE_ENTER_LSB+:MSE_W] = shadow_r.lms.mse64_enter;
    image_lms_mse64[MSE_EXIT_LSB+:MSE_W] = shadow_r.lms.mse64_exit;

    image_cdc_ctrl = APB_DATA_W'(shadow_r.cdc.bank_sel);
  end

  // READ
  always_comb begin
    o_hit = 1'b1;
    o_read_value = '0;
    unique case (i_word_addr)
      ADDR_AGC_CTRL: o_read_value = image_agc_ctrl;
      ADDR_AGC_GAIN_SET: o_read_value = image_agc_gain_set;
      ADDR_DARK_LEVEL: o_read_value = image_dark_level;
      ADDR_LOG_FLOOR: o_read_value = image_log_floor;
      ADDR_CARRIER_CTRL: o_read_value = image_carrier_ctrl;
      ADDR_CARRIER_SET: o_read_value = image_carrier_set;
      ADDR_NCO_FREQ: o_read_value = image_nco_freq;
      ADDR_FFE_CTRL: o_read_value = image_ffe_ctrl;
      ADDR_LMS_CTRL: o_read_value = image_lms_ctrl;
      ADDR_LMS_MSE_ENTER: o_read_value = image_lms_mse_enter;
      ADDR_LMS_MSE_EXIT: o_read_value = image_lms_mse_exit;
      ADDR_LMS_POWER_WINDOW: o_read_value = image_lms_power_window;
      ADDR_GUARD_CTRL: o_read_value = image_guard_ctrl;
      ADDR_CPR_CTRL: o_read_value = image_cpr_ctrl;
      ADDR_DEMAP_CTRL: o_read_value = image_demap_ctrl;
      ADDR_MSE_CTRL: o_read_value = image_mse_ctrl;
      ADDR_LMS_K16: o_read_value = image_lms_k16;
      ADDR_LMS_K64: o_read_value = image_lms_k64;
      ADDR_LMS_CM64: o_read_value = image_lms_cm64;
      ADDR_LMS_MSE64: o_read_value = image_lms_mse64;
      ADDR_CDC_CTRL: begin
        o_hit = CDC;
        o_read_value = CDC ? image_cdc_ctrl : '0;
      end
      ADDR_KERNEL_CTRL: begin
        o_hit = VOLTERRA;
        o_read_value = image_kernel_ctrl;
      end
      default: o_hit = 1'b0;
    endcase
  end

  // WRITES
  logic [APB_DATA_W-1:0] write_data;
  logic [           3:0] kp_shift_clamped;
  logic [           4:0] ki_shift_floor;

  always_comb begin
    shadow_nxt = shadow_r;
    write_data = merge_bytes(o_read_value, i_wdata, i_strobe);
    kp_shift_clamped = '0;
    ki_shift_floor = '0;

    if (i_write) begin
      unique case (i_word_addr)
        ADDR_AGC_CTRL: begin
          shadow_nxt.agc.freeze  = write_data[0];
          shadow_nxt.agc.use_set = write_data[1];
          if (write_data[7:4] < AGC_SHIFT_MIN) begin
            shadow_nxt.agc.loop_shift = AGC_SHIFT_MIN;
          end else begin
            shadow_nxt.agc.loop_shift = write_data[7:4];
          end
        end
        ADDR_AGC_GAIN_SET: begin
          shadow_nxt.agc.gain_set = write_data[GAIN_W-1:0];
        end
        ADDR_DARK_LEVEL: begin
          shadow_nxt.agc.dark_level = write_data[DARK_W-1:0];
        end
        ADDR_LOG_FLOOR: begin
          if (write_data[INT_W-1:0] < FLOOR_MIN) begin
            shadow_nxt.log.floor_level = FLOOR_MIN;
          end else if (write_data[INT_W-1:0] > FLOOR_MAX) begin
            shadow_nxt.log.floor_level = FLOOR_MAX;
          end else begin
            shadow_nxt.log.floor_level = write_data[INT_W-1:0];
          end
        end
        ADDR_CARRIER_CTRL: begin
          shadow_nxt.carrier.freeze  = write_data[0];
          shadow_nxt.carrier.use_set = write_data[1];
          if (write_data[7:4] < CARRIER_SHIFT_MIN) begin
            shadow_nxt.carrier.loop_shift = CARRIER_SHIFT_MIN;
          end else begin
            shadow_nxt.carrier.loop_shift = write_data[7:4];
          end
        end
        ADDR_CARRIER_SET: begin
          shadow_nxt.carrier.level_set = write_data[FIELD_W-1:0];
        end
        ADDR_NCO_FREQ: begin
          shadow_nxt.nco.freq = write_data[NCO_W-1:0];
        end
        ADDR_FFE_CTRL: begin
          shadow_nxt.ffe.bank_sel = write_data[0];
        end
        ADDR_LMS_CTRL: begin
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
          shadow_nxt.lms.mse_enter = write_data[MSE_W-1:0];
        end
        ADDR_LMS_MSE_EXIT: begin
          shadow_nxt.lms.mse_exit = write_data[MSE_W-1:0];
        end
        ADDR_LMS_POWER_WINDOW: begin
          shadow_nxt.lms.power_low  = write_data[0+:WINDOW_W];
          shadow_nxt.lms.power_high = write_data[8+:WINDOW_W];
        end
        ADDR_GUARD_CTRL: begin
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
          kp_shift_clamped = (write_data[3:0] < KP_SHIFT_MIN) ? KP_SHIFT_MIN : write_data[3:0];
          ki_shift_floor   = 5'(kp_shift_clamped) + KI_SHIFT_ABOVE_KP;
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
          shadow_nxt.demap.qam64 = write_data[0];
          shadow_nxt.demap.rotation = write_data[9:8];
        end
        ADDR_MSE_CTRL: begin
          shadow_nxt.mse.avg_shift = write_data[3:0];
        end
        ADDR_LMS_K16: begin
          shadow_nxt.lms.k16_enter = write_data[K_ENTER_LSB+:K_THRESH_W];
          shadow_nxt.lms.k16_exit  = write_data[K_EXIT_LSB+:K_THRESH_W];
        end
        ADDR_LMS_K64: begin
          shadow_nxt.lms.k64_enter = write_data[K_ENTER_LSB+:K_THRESH_W];
          shadow_nxt.lms.k64_exit  = write_data[K_EXIT_LSB+:K_THRESH_W];
        end
        ADDR_LMS_CM64: begin
          shadow_nxt.lms.cm64_stage = write_data[K_THRESH_W-1:0];
        end
        ADDR_LMS_MSE64: begin
          shadow_nxt.lms.mse64_enter = write_data[MSE_ENTER_LSB+:MSE_W];
          shadow_nxt.lms.mse64_exit  = write_data[MSE_EXIT_LSB+:MSE_W];
        end
        ADDR_CDC_CTRL: begin
          if (CDC) begin
            shadow_nxt.cdc.bank_sel = write_data[0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // SHADOW AND PENDING SET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r  <= CFG_RESET;
      pending_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
      if (i_apply) begin
        pending_r <= shadow_r;
      end
    end
  end

  assign o_pending = pending_r;

  // KERNEL SETTINGS
  if (VOLTERRA) begin : g_kernel
    localparam volterra_cfg_t KERNEL_RESET = '{
        enable: KENABLE_RESET,
        freeze: KFREEZE_RESET,
        step: KSTEP_RESET
    };

    volterra_cfg_t kernel_r;
    volterra_cfg_t kernel_nxt;
    volterra_cfg_t kernel_pending_r;

    always_comb begin
      image_kernel_ctrl = '0;
      image_kernel_ctrl[4:0] = kernel_r.step;
      image_kernel_ctrl[8] = kernel_r.freeze;
      image_kernel_ctrl[16] = kernel_r.enable;
    end

    always_comb begin
      kernel_nxt = kernel_r;
      if (i_write && (i_word_addr == ADDR_KERNEL_CTRL)) begin
        if (write_data[4:0] < 5'(STEP_K_MIN)) begin
          kernel_nxt.step = 5'(STEP_K_MIN);
        end else if (write_data[4:0] > 5'(STEP_K_MAX)) begin
          kernel_nxt.step = 5'(STEP_K_MAX);
        end else begin
          kernel_nxt.step = write_data[4:0];
        end
        kernel_nxt.freeze = write_data[8];
        kernel_nxt.enable = write_data[16];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        kernel_r <= KERNEL_RESET;
        kernel_pending_r <= KERNEL_RESET;
      end else begin
        kernel_r <= kernel_nxt;
        if (i_apply) begin
          kernel_pending_r <= kernel_r;
        end
      end
    end

    assign o_vol_pending = kernel_pending_r;

`ifndef SYNTHESIS
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        kernel_r.step inside {[5'(STEP_K_MIN) : 5'(STEP_K_MAX)]})
    else $error("bqk_regs_shadow: kernel STEP out of range");

    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && !i_apply |=> $stable(
        kernel_pending_r
    ))
    else $error("bqk_regs_shadow: kernel pending settings changed without an APPLY");
`endif
  end else begin : g_no_kernel
    assign image_kernel_ctrl = '0;
    assign o_vol_pending = '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (d_lms(VOLTERRA) <= 8'h20 && d_lms(VOLTERRA) < (1 << HOLDOFF_W))
    else $error("bqk_regs_shadow: D_LMS above the HOLDOFF reset value");
  end

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  assert property (i_rst_n && !i_apply |=> $stable(o_pending))
  else $error("bqk_regs_shadow: pending set changed without an APPLY");

  assert property (i_rst_n && !i_write |=> $stable(shadow_r))
  else $error("bqk_regs_shadow: shadow changed without a write");

  // Stored fields inside their limits
  assert property (shadow_r.lms.step_k inside {[5'(STEP_K_MIN) : 5'(STEP_K_MAX)]})
  else $error("bqk_regs_shadow: STEP_K out of range");

  assert property (shadow_r.lms.guard_thresh >= 8'(GUARD_THRESH_MIN))
  else $error("bqk_regs_shadow: THRESH below its minimum");

  assert property (shadow_r.lms.guard_holdoff >= HOLDOFF_MIN)
  else $error("bqk_regs_shadow: HOLDOFF below D_LMS");

  // The compensator bank select exists only in CDC builds
  assert property (CDC || (!shadow_r.cdc.bank_sel && !o_pending.cdc.bank_sel))
  else $error("bqk_regs_shadow: CDC_CTRL set in a build without the compensator");

  assert property (shadow_r.log.floor_level inside {[FLOOR_MIN : FLOOR_MAX]})
  else $error("bqk_regs_shadow: LOG_FLOOR out of range");

  assert property (shadow_r.agc.loop_shift >= AGC_SHIFT_MIN &&
                   shadow_r.carrier.loop_shift >= CARRIER_SHIFT_MIN)
  else $error("bqk_regs_shadow: LOOP_SHIFT below its minimum");

  assert property (shadow_r.cpr.kp_shift >= KP_SHIFT_MIN && shadow_r.cpr.ki_shift >= KI_SHIFT_MIN &&
                   shadow_r.cpr.ki_shift >= 5'(shadow_r.cpr.kp_shift) + KI_SHIFT_ABOVE_KP)
  else $error("bqk_regs_shadow: CPR_CTRL outside the stable region");
`endif

endmodule
