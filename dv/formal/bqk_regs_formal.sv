module bqk_regs_formal
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 14,
    parameter bit          VOLTERRA = 1'b0,

    localparam int unsigned CLIP_INC_W  = $clog2(LANES + 1),
    localparam int unsigned FLOOR_INC_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB requester, not held to the protocol
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [           3:0] i_pstrb,

    // Tag returning from the pipeline
    input logic i_apply_done,

    // Everything else the unit sees
    input logic                   i_active_bank,
    input logic                   i_snap_done,
    input logic [ APB_DATA_W-1:0] i_snap_data,
    input logic [ CLIP_INC_W-1:0] i_clip_count,
    input logic [FLOOR_INC_W-1:0] i_floor_count,
    input logic                   i_lost_valid,
    input logic                   i_drop,
    input logic                   i_slip,
    input logic                   i_mode_change,
    input logic                   i_tap_sat,
    input logic [     GAIN_W-1:0] i_agc_gain,
    input logic [    FIELD_W-1:0] i_carrier_level,
    input logic [      MSE_W-1:0] i_mse,
    input logic [           15:0] i_snr_db,
    input logic [    PHASE_W-1:0] i_cpr_phase,
    input logic                   i_dd_mode,
    input logic                   i_mode_hold
);

  // REGISTER ADDRESSES
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_NCO_FREQ = 12'h118;
  localparam logic [APB_ADDR_W-1:0] ADDR_LMS_POWER_WINDOW = 12'h14C;
  localparam logic [APB_ADDR_W-1:0] ADDR_KERNEL_CTRL = 12'h170;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLIP_COUNT = 12'h300;

  // POWER WINDOW, 16 BITS STORED AS WRITTEN
  localparam int unsigned WINDOW_BITS = 2 * WINDOW_W;
  localparam logic [WINDOW_BITS-1:0] WINDOW_RESET = 16'h8028;

  // KERNEL SETTINGS, STEP STORED CLAMPED
  localparam volterra_cfg_t KERNEL_RESET = '{
      enable: KENABLE_RESET,
      freeze: KFREEZE_RESET,
      step: KSTEP_RESET
  };

  function automatic logic [APB_DATA_W-1:0] kernel_image(input volterra_cfg_t kernel);
    logic [APB_DATA_W-1:0] image;
    image = '0;
    image[4:0] = kernel.step;
    image[8] = kernel.freeze;
    image[16] = kernel.enable;
    return image;
  endfunction

  function automatic volterra_cfg_t kernel_written(input logic [APB_DATA_W-1:0] data);
    volterra_cfg_t kernel;
    kernel.enable = data[16];
    kernel.freeze = data[8];
    if (data[4:0] < 5'(STEP_K_MIN)) begin
      kernel.step = 5'(STEP_K_MIN);
    end else if (data[4:0] > 5'(STEP_K_MAX)) begin
      kernel.step = 5'(STEP_K_MAX);
    end else begin
      kernel.step = data[4:0];
    end
    return kernel;
  endfunction

  // COUNTERS IN REGISTER MAP ORDER
  localparam int unsigned COUNTERS = 6;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  function automatic logic [COUNT_W-1:0] count_rule(input logic [COUNT_W-1:0] count,
                                                    input logic [COUNT_W-1:0] increment,
                                                    input logic clear);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    if (clear) begin
      return increment;
    end
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  function automatic logic word_is(input logic [APB_ADDR_W-1:0] address,
                                   input logic [APB_ADDR_W-1:0] register);
    return address[APB_ADDR_W-1:2] == register[APB_ADDR_W-1:2];
  endfunction

  // DESIGN UNDER TEST
  logic [ APB_DATA_W-1:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   soft_rst;
  logic                   apply;
  cfg_t                   cfg;
  logic                   tap_wr;
  logic                   tap_bank;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic [ APB_DATA_W-1:0] tap_wdata;
  logic                   snap_req;
  logic [TAP_INDEX_W-1:0] snap_index;
  logic                   irq;
  volterra_cfg_t          vol_cfg;

  bqk_regs #(
      .LANES   (LANES),
      .LOW_CSPR(1'b0),
      .VOLTERRA(VOLTERRA)
  ) dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .o_soft_rst         (soft_rst),
      .o_apply            (apply),
      .o_cfg              (cfg),
      .i_apply_done       (i_apply_done),
      .o_tap_wr           (tap_wr),
      .o_tap_bank         (tap_bank),
      .o_tap_index        (tap_index),
      .o_tap_wdata        (tap_wdata),
      .i_active_bank      (i_active_bank),
      .o_snap_req         (snap_req),
      .i_snap_done        (i_snap_done),
      .o_snap_index       (snap_index),
      .i_snap_data        (i_snap_data),
      .i_clip_count       (i_clip_count),
      .i_floor_count      (i_floor_count),
      .i_lost_valid       (i_lost_valid),
      .i_drop             (i_drop),
      .i_slip             (i_slip),
      .i_mode_change      (i_mode_change),
      .i_tap_sat          (i_tap_sat),
      .i_agc_gain         (i_agc_gain),
      .i_carrier_level    (i_carrier_level),
      .i_mse              (i_mse),
      .i_snr_db           (i_snr_db),
      .i_cpr_phase        (i_cpr_phase),
      .i_dd_mode          (i_dd_mode),
      .i_mode_hold        (i_mode_hold),
      .i_lms_z2           ('0),
      .i_lms_z4           ('0),
      .o_cdc_coef_wr      (),
      .o_cdc_coef_bank    (),
      .o_cdc_coef_index   (),
      .o_cdc_coef_wdata_i (),
      .o_cdc_coef_wdata_q (),
      .o_cdc_coef_rd_bank (),
      .o_cdc_coef_rd_index(),
      .i_cdc_coef_rdata_i ('0),
      .i_cdc_coef_rdata_q ('0),
      .i_cdc_active_bank  (1'b0),
      .i_cdc_sat          (1'b0),
      .o_vol_cfg          (vol_cfg),
      .o_kernel_wr        (),
      .o_kernel_bank      (),
      .o_kernel_index     (),
      .o_kernel_wdata     (),
      .o_kernel_rd_bank   (),
      .o_kernel_rd_index  (),
      .i_kernel_rdata     ('0),
      .o_ksnap_index      (),
      .i_ksnap_data       ('0),
      .i_kernel_sat       (1'b0),
      .o_irq              (irq)
  );

  // MODEL STATE
  logic             ready;
  logic             busy;
  logic             tag;
  logic             in_flight;  // tag between the ingress and the last unit
  logic             soft_reset;
  logic [NCO_W-1:0] nco_shadow;
  logic [NCO_W-1:0] nco_pending;
  logic [NCO_W-1:0] nco_merged;
  logic [WINDOW_BITS-1:0] window_shadow;
  logic [WINDOW_BITS-1:0] window_pending;
  logic [WINDOW_BITS-1:0] window_merged;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_model;
  volterra_cfg_t    kernel_shadow;
  volterra_cfg_t    kernel_pending;
  logic [APB_DATA_W-1:0] kernel_merged;

  // APB DECODE
  logic             access;
  logic             apply_request;
  logic             apply_accept;
  logic             ctrl_write;
  logic             nco_write;
  logic             window_write;
  logic             window_read;
  logic             kernel_write;
  logic             kernel_read;
  logic             status_read;
  logic             clear_request;
  logic             count_read;
  logic [      2:0] count_index;

  // COUNTER VIEW
  logic [COUNTERS-1:0][COUNT_W-1:0] increment;
  logic [COUNTERS-1:0][COUNT_W-1:0] count;  // counters of the design
  logic [COUNTERS-1:0][COUNT_W-1:0] count_next;  // rule applied to the design's counters

  assign increment[0] = COUNT_W'(i_clip_count);
  assign increment[1] = COUNT_W'(i_floor_count);
  assign increment[2] = COUNT_W'(i_lost_valid);
  assign increment[3] = COUNT_W'(i_drop);
  assign increment[4] = COUNT_W'(i_slip);
  assign increment[5] = COUNT_W'(i_mode_change);

  assign count[0] = dut.clip_count;
  assign count[1] = dut.floor_count;
  assign count[2] = dut.lost_valid_count;
  assign count[3] = dut.drop_count;
  assign count[4] = dut.slip_count;
  assign count[5] = dut.mode_change_count;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      count_next[counter] = count_rule(count[counter], increment[counter], clear_request);
    end
  end

  assign access = i_psel && i_penable && pready;
  assign apply_request = access && i_pwrite && word_is(
      i_paddr, ADDR_CMD
  ) && i_pstrb[0] && i_pwdata[0];
  assign apply_accept = apply_request && !busy;
  assign ctrl_write = access && i_pwrite && word_is(i_paddr, ADDR_CTRL) && i_pstrb[0];
  assign nco_write = access && i_pwrite && word_is(i_paddr, ADDR_NCO_FREQ);
  assign window_write = access && i_pwrite && word_is(i_paddr, ADDR_LMS_POWER_WINDOW);
  assign window_read = access && !i_pwrite && word_is(i_paddr, ADDR_LMS_POWER_WINDOW);
  assign kernel_write = VOLTERRA && access && i_pwrite && word_is(i_paddr, ADDR_KERNEL_CTRL);
  assign kernel_read = VOLTERRA && access && !i_pwrite && word_is(i_paddr, ADDR_KERNEL_CTRL);
  assign status_read = access && !i_pwrite && word_is(i_paddr, ADDR_STATUS);
  assign clear_request = access && i_pwrite && word_is(
      i_paddr, ADDR_CMD
  ) && i_pstrb[0] && i_pwdata[2];
  assign count_index = i_paddr[4:2];
  assign count_read = access && !i_pwrite && count_index < 3'(COUNTERS)
                      && i_paddr[APB_ADDR_W-1:5] == ADDR_CLIP_COUNT[APB_ADDR_W-1:5];

  // REGISTER MODEL
  always_comb begin
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      nco_merged[8*byte_index+:8] = i_pstrb[byte_index] ? i_pwdata[8*byte_index+:8]
                                                        : nco_shadow[8*byte_index+:8];
    end
    for (int byte_index = 0; byte_index < WINDOW_BITS / 8; byte_index++) begin
      window_merged[8*byte_index+:8] = i_pstrb[byte_index] ? i_pwdata[8*byte_index+:8]
                                                           : window_shadow[8*byte_index+:8];
    end
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      kernel_merged[8*byte_index+:8] = i_pstrb[byte_index] ? i_pwdata[8*byte_index+:8]
                                                           : kernel_image(kernel_shadow)[8*byte_index+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready <= 1'b0;
      busy <= 1'b0;
      tag <= 1'b0;
      in_flight <= 1'b0;
      soft_reset <= 1'b0;
      nco_shadow <= '0;
      nco_pending <= '0;
      window_shadow <= WINDOW_RESET;
      window_pending <= WINDOW_RESET;
      kernel_shadow <= KERNEL_RESET;
      kernel_pending <= KERNEL_RESET;
      count_model <= '0;
    end else begin
      ready <= 1'b1;
      tag   <= apply_accept;
      if (apply_accept) begin
        busy <= 1'b1;
        nco_pending <= nco_shadow;
        window_pending <= window_shadow;
        kernel_pending <= kernel_shadow;
      end else if (i_apply_done) begin
        busy <= 1'b0;
      end
      if (tag) begin
        in_flight <= 1'b1;
      end else if (i_apply_done) begin
        in_flight <= 1'b0;
      end
      if (ctrl_write) begin
        soft_reset <= i_pwdata[0];
      end
      if (nco_write) begin
        nco_shadow <= nco_merged;
      end
      if (window_write) begin
        window_shadow <= window_merged;
      end
      if (kernel_write) begin
        kernel_shadow <= kernel_written(kernel_merged);
      end
      for (int counter = 0; counter < COUNTERS; counter++) begin
        count_model[counter] <= count_rule(count_model[counter], increment[counter], clear_request);
      end
    end
  end

`ifdef FORMAL

  // HISTORY FOR ONE-CYCLE CHECKS
  logic past_rst_n;
  logic past_accept;
  cfg_t past_cfg;
  volterra_cfg_t past_vol_cfg;
  logic past_clear;
  logic [COUNTERS-1:0][COUNT_W-1:0] past_count;
  logic [COUNTERS-1:0][COUNT_W-1:0] past_count_next;

  always_ff @(posedge i_clk) begin
    past_rst_n <= i_rst_n;
    past_accept <= apply_accept;
    past_cfg <= cfg;
    past_vol_cfg <= vol_cfg;
    past_clear <= clear_request;
    past_count <= count;
    past_count_next <= count_next;
  end

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  // The tag returns once, at least one cycle after it left
  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_apply_done || in_flight);
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    if (started) begin
      regs_ready : assert (pready == (i_rst_n && ready));
      if (i_rst_n) begin
        regs_tag : assert (apply == tag);
        regs_soft_rst : assert (soft_rst == soft_reset);
        regs_pending_copy : assert (cfg.nco.freq == nco_pending);
        regs_window_pending : assert ({cfg.lms.power_high, cfg.lms.power_low} == window_pending);
      end
      if (window_read) begin
        regs_window_read : assert (prdata == APB_DATA_W'(window_shadow) && !pslverr);
      end
      if (status_read) begin
        regs_busy_read : assert (prdata[0] == busy && !pslverr);
      end
      if (past_rst_n && !past_accept) begin
        regs_pending_stable : assert (cfg == past_cfg && vol_cfg == past_vol_cfg);
      end
      if (count_read) begin
        regs_count_read : assert (prdata == count_model[count_index] && !pslverr);
      end
    end
  end

  // The kernel settings are pending like the rest of the set
  if (VOLTERRA) begin : g_kernel
    always @(posedge i_clk) begin
      if (started && i_rst_n) begin
        regs_kernel_pending : assert (vol_cfg == kernel_pending);
        lemma_kernel_shadow : assert (dut.u_shadow.g_kernel.kernel_r == kernel_shadow);
        cover_kernel_apply : cover (apply_accept && kernel_shadow != kernel_pending);
        cover_kernel_step_clamped : cover (kernel_write && i_pstrb[0] && i_pwdata[4:0] > 5'(STEP_K_MAX));
      end
      if (started && kernel_read) begin
        regs_kernel_read : assert (prdata == kernel_image(kernel_shadow) && !pslverr);
      end
    end
  end

  // A counter at its maximum leaves it only by a clear or by reset
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    always @(posedge i_clk) begin
      if (started) begin
        if (!past_rst_n) begin
          regs_count_reset : assert (count[counter] == '0);
        end
        if (past_rst_n && !past_clear && past_count[counter] == COUNT_MAX) begin
          regs_count_max : assert (count[counter] == COUNT_MAX);
        end
        if (past_rst_n) begin
          regs_count_step : assert (count[counter] == past_count_next[counter]);
        end
      end
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover_apply_in_soft_rst : cover (apply_accept && soft_rst);
      cover_done_in_soft_rst : cover (i_apply_done && soft_rst && busy);
      cover_ignored_on_done : cover (apply_request && busy && i_apply_done);
      cover_soft_rst_mid_apply : cover (ctrl_write && i_pwdata[0] && in_flight);
      cover_window_inverted : cover (apply_accept && window_shadow[7:0] > window_shadow[15:8]);
    end
  end

  // INDUCTION LEMMAS ON THE IMPLEMENTATION
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      lemma_busy : assert (dut.apply_busy_r == busy);
      lemma_ready : assert (dut.pready_r == ready);
      lemma_shadow : assert (dut.u_shadow.shadow_r.nco.freq == nco_shadow);
      lemma_window : assert ({dut.u_shadow.shadow_r.lms.power_high,
                              dut.u_shadow.shadow_r.lms.power_low} == window_shadow);
      lemma_flight : assert (!(tag && in_flight) && (!in_flight || busy) && (!tag || busy));
      lemma_count : assert (count == count_model);
    end
  end

`else

  // PROPERTIES
  default clocking cb @(posedge i_clk);
  endclocking

  logic count_load = 1'b0;  // set by the testbench in a cycle where it loads the counters

  regs_ready :
  assert property (##1 pready == (i_rst_n && $past(i_rst_n)))
  else $error("formal regs: PREADY disagrees with the reset rule");

  regs_tag :
  assert property (disable iff (!i_rst_n) ##1 apply == $past(i_rst_n && apply_accept))
  else $error("formal regs: apply tag is not one cycle per accepted APPLY");

  regs_soft_rst :
  assert property (disable iff (!i_rst_n) ctrl_write |=> soft_rst == $past(i_pwdata[0]))
  else $error("formal regs: soft_reset reset flop disagrees with the last CTRL write");

  regs_soft_rst_hold :
  assert property (disable iff (!i_rst_n) !ctrl_write |=> $stable(soft_rst))
  else $error("formal regs: soft_reset reset flop changed without a CTRL write");

  regs_pending_copy :
  assert property (disable iff (!i_rst_n) apply_accept |=> cfg.nco.freq == $past(nco_shadow))
  else $error("formal regs: pending NCO word is not the shadow of the APPLY cycle");

  regs_window_pending :
  assert property (disable iff (!i_rst_n) {cfg.lms.power_high, cfg.lms.power_low} == window_pending)
  else $error("formal regs: pending power window is not the shadow of the last APPLY");

  regs_window_read :
  assert property (window_read |-> prdata == APB_DATA_W'(window_shadow) && !pslverr)
  else $error("formal regs: LMS_POWER_WINDOW read disagrees with the written value");

  regs_busy_read :
  assert property (status_read |-> prdata[0] == busy && !pslverr)
  else $error("formal regs: STATUS.APPLY_BUSY disagrees with the apply rule");

  regs_pending_stable :
  assert property (disable iff (!i_rst_n) !apply_accept |=> $stable(cfg) && $stable(vol_cfg))
  else $error("formal regs: pending set changed without an accepted APPLY");

  if (VOLTERRA) begin : g_kernel
    regs_kernel_pending :
    assert property (disable iff (!i_rst_n) vol_cfg == kernel_pending)
    else $error("formal regs: pending kernel settings are not the shadow of the last APPLY");

    regs_kernel_read :
    assert property (kernel_read |-> prdata == kernel_image(kernel_shadow) && !pslverr)
    else $error("formal regs: KERNEL_CTRL read disagrees with the written value");
  end

  regs_count_read :
  assert property (count_read |-> prdata == count_model[count_index] && !pslverr)
  else $error("formal regs: counter read disagrees with the counting rule");

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count
    regs_count_reset :
    assert property (!i_rst_n |=> count[counter] == '0)
    else $error("formal regs: counter %0d not zero after reset", counter);

    regs_count_max :
    assert property (disable iff (!i_rst_n) count[counter] == COUNT_MAX && !clear_request
                     |=> count[counter] == COUNT_MAX)
    else $error("formal regs: counter %0d left its maximum without a clear or reset", counter);

    regs_count_step :
    assert property (disable iff (!i_rst_n || count_load) 1'b1
                     |=> count[counter] == $past(count_next[counter]))
    else $error("formal regs: counter %0d disagrees with the counting rule", counter);
  end

  env_apply_done :
  assert property (disable iff (!i_rst_n) i_apply_done |-> in_flight)
  else $error("formal regs: testbench returned a tag that was not in flight");

`endif

endmodule
