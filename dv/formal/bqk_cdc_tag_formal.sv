module bqk_cdc_tag_formal
  import bqk_pkg::*;
  import bqk_cdc_pkg::*;
#(
    parameter int unsigned LANES    = 14,
    parameter bit          LOW_CSPR = 1'b0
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
  // Cycles from the register unit's o_apply to each unit's i_apply, as in
  // the apply tag proof, with the compensator between the baseband field
  // and the FFE.
  localparam int unsigned N = cdc_n(LANES, CDC_OVERLAP);
  localparam int unsigned CDC_LATENCY = cdc_latency(LANES, CDC_OVERLAP);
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
  localparam int unsigned AT_CDC = AT_DECIM + DECIM_LATENCY;
  localparam int unsigned AT_FFE = AT_CDC + CDC_LATENCY;
  localparam int unsigned AT_CPR = AT_FFE + 7;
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
      .CDC     (1'b1)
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

  // CHECKS OF THE PROPERTY
  // The link from the registers to the compensator input, and each block's
  // bank from the input to the product. The coefficient checks are proved
  // on the compensator alone, with every input free.
  bqk_cdc_tag_link_check #(
      .LANES   (LANES),
      .LOW_CSPR(LOW_CSPR)
  ) u_link_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tag         (dut.u_regs.o_apply),
      .i_shadow_sel  (dut.u_regs.u_shadow.shadow_r.cdc.bank_sel),
      .i_pending_sel (dut.cfg.cdc.bank_sel),
      .i_cdc_apply   (dut.gen_cdc.u_cdc.i_apply),
      .i_cdc_bank_sel(dut.gen_cdc.u_cdc.i_bank_sel)
  );

  bqk_cdc_tag_check #(
      .LANES  (LANES),
      .OVERLAP(CDC_OVERLAP)
  ) u_bank_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_apply      (dut.gen_cdc.u_cdc.i_apply),
      .i_bank_sel   (dut.gen_cdc.u_cdc.i_bank_sel),
      .i_block_bank (dut.gen_cdc.u_cdc.u_bank.i_bank),
      .i_active_bank(dut.gen_cdc.u_cdc.o_active_bank)
  );

  // TAG HISTORY
  // Bit n is the register unit's tag n cycles ago, cleared by the reset.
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

  // INDUCTION INVARIANTS
  // The tag at every unit input, inside the compensator, and the register
  // unit's busy flag, which keeps a second APPLY from overwriting the pending
  // select while a tag is in flight.
  logic [T_TAG:0] tag_at;
  logic           in_flight;

  assign in_flight = |expected;

  always_comb begin
    tag_at = '0;
    tag_at[AT_INGRESS] = dut.u_ingress.i_apply;
    tag_at[AT_LOG] = dut.u_log.i_apply;
    tag_at[AT_HILBERT] = dut.u_hilbert.i_apply;
    tag_at[AT_FIELD] = dut.u_field.i_apply;
    tag_at[AT_CARRIER] = dut.u_carrier.i_apply;
    tag_at[AT_NCO] = dut.u_nco.i_apply;
    tag_at[AT_CDC] = dut.gen_cdc.u_cdc.i_apply;
    tag_at[AT_FFE] = dut.u_ffe.i_apply;
    tag_at[AT_CPR] = dut.u_cpr.i_apply;
    tag_at[AT_DEMAP] = dut.u_demap.i_apply;
    tag_at[T_TAG] = dut.u_regs.i_apply_done;
  end

  logic [T_TAG:0] tag_mask;

  always_comb begin
    tag_mask = '0;
    tag_mask[AT_INGRESS] = 1'b1;
    tag_mask[AT_LOG] = 1'b1;
    tag_mask[AT_HILBERT] = 1'b1;
    tag_mask[AT_FIELD] = 1'b1;
    tag_mask[AT_CARRIER] = 1'b1;
    tag_mask[AT_NCO] = 1'b1;
    tag_mask[AT_CDC] = 1'b1;
    tag_mask[AT_FFE] = 1'b1;
    tag_mask[AT_CPR] = 1'b1;
    tag_mask[AT_DEMAP] = 1'b1;
    tag_mask[T_TAG] = 1'b1;
  end

  localparam int unsigned FFT_LATENCY = fft_latency(N);

  logic units_ok;
  logic upsampler_ok;
  logic compensator_ok;
  logic pipeline_ok;
  logic link_ok;
  logic busy_ok;
  logic single_ok;

  assign units_ok = ((tag_at ^ expected) & tag_mask) == '0 && dut.u_tap_bank.i_apply == expected[AT_FFE]
      && dut.u_lms.i_apply == expected[AT_DEMAP] && dut.u_mse.i_apply == expected[AT_DEMAP];
  assign compensator_ok = dut.gen_cdc.u_cdc.apply_r == expected[AT_CDC+1+:CDC_LATENCY];
  assign busy_ok = dut.u_regs.apply_busy_r == in_flight;
  assign single_ok = (expected & (expected - 1'b1)) == '0;

  // The link check's history matches the tags in flight, and the select that
  // a tag in flight carried is still the pending one.
  always_comb begin
    link_ok = u_link_check.tag_r == expected[AT_CDC:1];
    for (int unsigned k = 0; k < AT_CDC; k++) begin
      link_ok &= !expected[k+1] || u_link_check.carried_r[k] == dut.cfg.cdc.bank_sel;
    end
  end

  // Every block between the compensator input and the product already
  // follows the rule.
  always_comb begin
    pipeline_ok = dut.gen_cdc.u_cdc.active_r == dut.gen_cdc.u_cdc.bank_r[0];
    for (int unsigned k = 0; k < FFT_LATENCY; k++) begin
      pipeline_ok &= dut.gen_cdc.u_cdc.bank_r[k] == (u_bank_check.tag_r[k] ? u_bank_check.select_r[k]
          : dut.gen_cdc.u_cdc.bank_r[k+1]);
      pipeline_ok &= u_bank_check.status_r[k] == dut.gen_cdc.u_cdc.bank_r[k+1];
    end
  end

  // WRITES TO THE IDLE BANK
  // The register unit's refusal rule keeps a coefficient write away from the
  // bank of every block between the compensator input and the product, so
  // that each block is computed with one bank only.
  logic write_idle;

  assign write_idle = !dut.gen_cdc.u_cdc.i_coef_wr
      || {dut.gen_cdc.u_cdc.bank_r, dut.gen_cdc.u_cdc.block_bank}
      == {(FFT_LATENCY + 2){!dut.gen_cdc.u_cdc.i_coef_bank}};

  if (LOW_CSPR) begin : g_upsampler
    assign upsampler_ok = dut.gen_interp.u_interp.i_apply == expected[AT_INTERP]
        && dut.gen_decim.u_decim.i_apply == expected[AT_DECIM];
  end else begin : g_no_upsampler
    assign upsampler_ok = 1'b1;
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

  always @(posedge i_clk) begin
    if (started && i_rst_n) begin
      cdc_write_idle : assert (write_idle);
      invariant_units : assert (units_ok && upsampler_ok);
      invariant_compensator : assert (compensator_ok);
      invariant_pipeline : assert (pipeline_ok);
      invariant_busy : assert (busy_ok);
      invariant_link : assert (link_ok);
      invariant_single : assert (single_ok);
    end
  end

`else

  // INVARIANTS
  default clocking cb @(posedge i_clk);
  endclocking

  cdc_write_idle :
  assert property (disable iff (!i_rst_n) write_idle)
  else $error("formal cdc_tag: coefficient write to a bank that a block in flight uses");

  invariant_units :
  assert property (disable iff (!i_rst_n) units_ok && upsampler_ok)
  else $error("formal cdc_tag: a unit's tag is off its cycle");

  invariant_compensator :
  assert property (disable iff (!i_rst_n) compensator_ok)
  else $error("formal cdc_tag: a tag inside the compensator is off its cycle");

  invariant_pipeline :
  assert property (disable iff (!i_rst_n) pipeline_ok)
  else $error("formal cdc_tag: a block in the compensator has a bank its tag did not give");

  invariant_busy :
  assert property (disable iff (!i_rst_n) busy_ok)
  else $error("formal cdc_tag: APPLY_BUSY differs from a tag in flight");

  invariant_link :
  assert property (disable iff (!i_rst_n) link_ok)
  else $error("formal cdc_tag: the link check's history differs from the tags in flight");

  invariant_single :
  assert property (disable iff (!i_rst_n) single_ok)
  else $error("formal cdc_tag: two tags in flight");

`endif

endmodule
