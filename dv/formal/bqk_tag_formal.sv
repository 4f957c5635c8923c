module bqk_tag_formal
  import bqk_pkg::*;
  import bqk_volterra_pkg::*;
#(
    parameter int unsigned LANES    = 14,
    parameter bit          LOW_CSPR = 1'b0,
    parameter bit          VOLTERRA = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Every port of the top is free, APB included
    input logic                   i_adc_valid,
    input logic [LANES*ADC_W-1:0] i_adc_data,
    input logic                   i_psel,
    input logic                   i_penable,
    input logic                   i_pwrite,
    input logic [ APB_ADDR_W-1:0] i_paddr,
    input logic [ APB_DATA_W-1:0] i_pwdata,
    input logic [            3:0] i_pstrb,
    input logic                   i_tready
);

  // TAG ARRIVAL BY UNIT
  // Cycles from the register unit's o_apply to each unit's i_apply, summed
  // from the unit latencies of the design notes and the upsampler notes.
  localparam int unsigned RLANES = LOW_CSPR ? 2 * LANES : LANES;
  localparam int unsigned HILBERT_LATENCY = (31 + RLANES - 1) / RLANES + 4;
  localparam int unsigned INTERP_LATENCY = LOW_CSPR ? (3 + LANES - 1) / LANES + 4 : 0;
  localparam int unsigned DECIM_LATENCY = LOW_CSPR ? (3 + 2 * LANES - 1) / (2 * LANES) + 4 : 0;

  localparam int unsigned AT_INGRESS = 0;
  localparam int unsigned AT_INTERP = AT_INGRESS + 4;
  localparam int unsigned AT_LOG = AT_INTERP + INTERP_LATENCY;
  localparam int unsigned AT_HILBERT = AT_LOG + 5;
  localparam int unsigned AT_FIELD = AT_HILBERT + HILBERT_LATENCY;
  localparam int unsigned AT_CARRIER = AT_FIELD + 5;
  localparam int unsigned AT_NCO = AT_CARRIER + 1;
  localparam int unsigned AT_DECIM = AT_NCO + 8;
  localparam int unsigned AT_FFE = AT_DECIM + DECIM_LATENCY;
  localparam int unsigned AT_CPR = AT_FFE + ffe_latency(VOLTERRA);
  localparam int unsigned AT_DEMAP = AT_CPR + 4;
  localparam int unsigned T_TAG = AT_DEMAP + 4;

  // DESIGN UNDER TEST
  logic [      APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        tvalid;
  logic [  tdata_w(LANES)-1:0] tdata;
  logic [tdata_w(LANES)/8-1:0] tkeep;
  logic                        tlast;
  logic [         TUSER_W-1:0] tuser;
  logic                        irq;

  bqk_top #(
      .LANES   (LANES),
      .LOW_CSPR(LOW_CSPR),
      .VOLTERRA(VOLTERRA)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_adc_valid(i_adc_valid),
      .i_adc_data (i_adc_data),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (3'b000),
      .o_prdata   (prdata),
      .o_pready   (pready),
      .o_pslverr  (pslverr),
      .o_tvalid   (tvalid),
      .i_tready   (i_tready),
      .o_tdata    (tdata),
      .o_tkeep    (tkeep),
      .o_tlast    (tlast),
      .o_tuser    (tuser),
      .o_irq      (irq)
  );

  // TAG HISTORY
  // Bit n is the register unit's tag n cycles ago. The reset clears every
  // tag in flight, so it clears the history as well.
  logic [T_TAG:0] issued;
  logic           tag;

  assign tag = dut.u_regs.o_apply;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[T_TAG-1:0], tag};
    end
  end

  logic [T_TAG:0] expected;
  assign expected = {issued[T_TAG-1:0], tag};

  // KERNEL SETTINGS IN USE
  // The FFE takes ENABLE and the LMS engine the whole set with their own
  // tag, both from the pending set of the register unit.
  localparam volterra_cfg_t KERNEL_RESET = '{
      enable: KENABLE_RESET,
      freeze: KFREEZE_RESET,
      step: KSTEP_RESET
  };

  volterra_cfg_t pending_kernel;
  volterra_cfg_t past_pending_kernel;
  logic          enable_model;
  volterra_cfg_t lms_kernel_model;

  assign pending_kernel = dut.vol_cfg;

  always_ff @(posedge i_clk) begin
    past_pending_kernel <= pending_kernel;
    if (!i_rst_n) begin
      enable_model <= KENABLE_RESET;
      lms_kernel_model <= KERNEL_RESET;
    end else begin
      if (expected[AT_FFE]) begin
        enable_model <= pending_kernel.enable;
      end
      if (expected[AT_DEMAP]) begin
        lms_kernel_model <= pending_kernel;
      end
    end
  end

`ifdef FORMAL

  // START IN RESET
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      tag_ingress : assert (dut.u_ingress.i_apply == expected[AT_INGRESS]);
      tag_log : assert (dut.u_log.i_apply == expected[AT_LOG]);
      tag_hilbert : assert (dut.u_hilbert.i_apply == expected[AT_HILBERT]);
      tag_field : assert (dut.u_field.i_apply == expected[AT_FIELD]);
      tag_carrier : assert (dut.u_carrier.i_apply == expected[AT_CARRIER]);
      tag_nco : assert (dut.u_nco.i_apply == expected[AT_NCO]);
      tag_tap_bank : assert (dut.u_tap_bank.i_apply == expected[AT_FFE]);
      tag_ffe : assert (dut.u_ffe.i_apply == expected[AT_FFE]);
      tag_cpr : assert (dut.u_cpr.i_apply == expected[AT_CPR]);
      tag_lms : assert (dut.u_lms.i_apply == expected[AT_DEMAP]);
      tag_mse : assert (dut.u_mse.i_apply == expected[AT_DEMAP]);
      tag_demap : assert (dut.u_demap.i_apply == expected[AT_DEMAP]);
      tag_done : assert (dut.u_regs.i_apply_done == expected[T_TAG]);
    end
  end

  if (LOW_CSPR) begin : g_upsampler
    always @(posedge i_clk) begin
      if (started && i_rst_n) begin
        tag_interp : assert (dut.gen_interp.u_interp.i_apply == expected[AT_INTERP]);
        tag_decim : assert (dut.gen_decim.u_decim.i_apply == expected[AT_DECIM]);
      end
    end
  end

  // A tag in flight sees the pending set it left with. The lemmas tie the
  // register unit's busy flag to the tag history for the induction.
  if (VOLTERRA) begin : g_kernel
    always @(posedge i_clk) begin
      if (started && i_rst_n) begin
        tag_volterra : assert (dut.u_ffe.g_volterra.u_volterra.i_apply == expected[AT_FFE]);
        kernel_enable_in_use : assert (dut.u_ffe.g_volterra.u_volterra.enable_r == enable_model);
        kernel_lms_in_use : assert (dut.u_lms.g_volterra.u_kernel.cfg_r == lms_kernel_model);
        if (expected[T_TAG:1] != '0) begin
          kernel_pending_held : assert (pending_kernel == past_pending_kernel);
        end
        lemma_one_tag : assert ((expected & (expected - 1'b1)) == '0);
        lemma_busy : assert (dut.u_regs.apply_busy_r == (expected != '0));
      end
    end
  end

  // REACHABILITY
  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cover_done : cover (dut.u_regs.i_apply_done);
      cover_done_in_soft_rst : cover (dut.u_regs.i_apply_done && dut.u_regs.o_soft_rst);
    end
  end

`else

  // PROPERTIES
  default clocking cb @(posedge i_clk);
  endclocking

  tag_ingress :
  assert property (disable iff (!i_rst_n) dut.u_ingress.i_apply == expected[AT_INGRESS])
  else $error("formal tag: ingress tag is off its cycle");

  tag_log :
  assert property (disable iff (!i_rst_n) dut.u_log.i_apply == expected[AT_LOG])
  else $error("formal tag: log tag is off its cycle");

  tag_hilbert :
  assert property (disable iff (!i_rst_n) dut.u_hilbert.i_apply == expected[AT_HILBERT])
  else $error("formal tag: Hilbert tag is off its cycle");

  tag_field :
  assert property (disable iff (!i_rst_n) dut.u_field.i_apply == expected[AT_FIELD])
  else $error("formal tag: field tag is off its cycle");

  tag_carrier :
  assert property (disable iff (!i_rst_n) dut.u_carrier.i_apply == expected[AT_CARRIER])
  else $error("formal tag: carrier tag is off its cycle");

  tag_nco :
  assert property (disable iff (!i_rst_n) dut.u_nco.i_apply == expected[AT_NCO])
  else $error("formal tag: NCO tag is off its cycle");

  tag_tap_bank :
  assert property (disable iff (!i_rst_n) dut.u_tap_bank.i_apply == expected[AT_FFE])
  else $error("formal tag: tap bank tag is off its cycle");

  tag_ffe :
  assert property (disable iff (!i_rst_n) dut.u_ffe.i_apply == expected[AT_FFE])
  else $error("formal tag: FFE tag is off its cycle");

  tag_cpr :
  assert property (disable iff (!i_rst_n) dut.u_cpr.i_apply == expected[AT_CPR])
  else $error("formal tag: phase tracker tag is off its cycle");

  tag_lms :
  assert property (disable iff (!i_rst_n) dut.u_lms.i_apply == expected[AT_DEMAP])
  else $error("formal tag: LMS tag is off its cycle");

  tag_mse :
  assert property (disable iff (!i_rst_n) dut.u_mse.i_apply == expected[AT_DEMAP])
  else $error("formal tag: MSE tag is off its cycle");

  tag_demap :
  assert property (disable iff (!i_rst_n) dut.u_demap.i_apply == expected[AT_DEMAP])
  else $error("formal tag: demapper tag is off its cycle");

  tag_done :
  assert property (disable iff (!i_rst_n) dut.u_regs.i_apply_done == expected[T_TAG])
  else $error("formal tag: the tag did not return in T_TAG cycles");

  if (LOW_CSPR) begin : g_upsampler
    tag_interp :
    assert property (disable iff (!i_rst_n) dut.gen_interp.u_interp.i_apply == expected[AT_INTERP])
    else $error("formal tag: interpolator tag is off its cycle");

    tag_decim :
    assert property (disable iff (!i_rst_n) dut.gen_decim.u_decim.i_apply == expected[AT_DECIM])
    else $error("formal tag: decimator tag is off its cycle");
  end

  if (VOLTERRA) begin : g_kernel
    tag_volterra :
    assert property (disable iff (!i_rst_n) dut.u_ffe.g_volterra.u_volterra.i_apply == expected[AT_FFE])
    else $error("formal tag: kernel tag is off its cycle");

    kernel_enable_in_use :
    assert property (disable iff (!i_rst_n) ##1 dut.u_ffe.g_volterra.u_volterra.enable_r == enable_model)
    else $error("formal tag: kernel enable in use is not the one its tag carried");

    kernel_lms_in_use :
    assert property (disable iff (!i_rst_n) ##1 dut.u_lms.g_volterra.u_kernel.cfg_r == lms_kernel_model)
    else $error("formal tag: kernel step or freeze in use is not the one its tag carried");

    kernel_pending_held :
    assert property (disable iff (!i_rst_n) expected[T_TAG:1] != '0 |-> $stable(pending_kernel))
    else $error("formal tag: pending kernel settings changed while a tag was in flight");
  end

`endif

endmodule
