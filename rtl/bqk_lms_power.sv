// Signal power estimate and the LMS normalization factors.
module bqk_lms_power
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned LANES = 140
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    input logic i_valid,
    input logic [LANES-1:0][FIELD_W-1:0] i_x_i,
    input logic [LANES-1:0][FIELD_W-1:0] i_x_q,
    output logic [LMS_FACTOR_W-1:0] o_gain_dd,  // F for each mode, order and K bin
    output logic [1:0][1:0][LMS_FACTOR_W-1:0] o_gain_rd,  // indexed by order, then bin
    output logic [1:0][LMS_FACTOR_W-1:0] o_gain_cm,  // 64-QAM constant-modulus stage, by bin
    output logic [5:0] o_lead  // L, leading one of P_n
);

  localparam int unsigned ERRORS = err_symbols(LANES);
  localparam int unsigned SAMPLE_W = 2 * FIELD_W + 2;  // four lanes of |x|^2
  localparam int unsigned POWER_W = 27;
  localparam int unsigned AVG_SHIFT = 5;
  localparam logic [POWER_W-1:0] POWER_MIN = POWER_W'(1) << 15;
  localparam int unsigned ERRORS_W = $clog2(ERRORS + 1);
  localparam int unsigned NORM_W = POWER_W + ERRORS_W;
  localparam int unsigned MANT_BITS = LMS_RECIP_BITS;
  localparam int unsigned RECIP_W = LMS_RECIP_W;
  localparam int unsigned FACTOR_W = LMS_FACTOR_W;
  localparam int unsigned MODE_W = 12;
  localparam logic [MODE_W-1:0] MODE_DD = 12'd2048;  // 1024 B, B = 2
  localparam logic [1:0][1:0][MODE_W-1:0] MODE_RD = {
    {12'd2731, 12'd1560},  // 64-QAM, K bin 1 and 0
    {12'd2867, 12'd1638}  // 16-QAM
  };
  localparam logic [1:0][MODE_W-1:0] MODE_CM = {12'd1560, 12'd780};  // K bin 1 and 0
  localparam int unsigned POWER_LANES[4] = '{0, 3, 7, 10};

  // LANE POWER
  logic [         3:0][FIELD_W-1:0] sample_i;
  logic [         3:0][FIELD_W-1:0] sample_q;
  logic [SAMPLE_W-1:0]              sample_power;
  logic [SAMPLE_W-1:0]              sample_power_r;
  logic                             sample_valid_r;

  always_comb begin
    for (int n = 0; n < 4; n++) begin
      sample_i[n] = i_x_i[POWER_LANES[n]];
      sample_q[n] = i_x_q[POWER_LANES[n]];
    end
  end

  bqk_lms_square #(
      .IN_W (FIELD_W),
      .OUT_W(SAMPLE_W),
      .TERMS(4)
  ) u_sample_power (
      .i_a  (sample_i),
      .i_b  (sample_q),
      .o_sum(sample_power)
  );

  always_ff @(posedge i_clk) begin
    sample_power_r <= sample_power;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= i_valid;
    end
  end

  // RUNNING AVERAGE
  logic [POWER_W-1:0] power_r;
  logic               first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      power_r <= POWER_MIN;
      first_r <= 1'b1;
    end else if (sample_valid_r) begin
      first_r <= 1'b0;
      if (first_r) begin
        power_r <= POWER_W'(sample_power_r) << AVG_SHIFT;
      end else begin
        power_r <= power_r - ((power_r + POWER_W'(2 ** (AVG_SHIFT - 1))) >> AVG_SHIFT)
            + POWER_W'(sample_power_r);
      end
    end
  end

  // CLAMP AND SCALE BY ERROR COUNT
  // One stage only, because the gradient registers the selected gain a stage
  // ahead of its use and the gain must still come from the same P.
  logic [POWER_W-1:0] clamped;
  logic [ NORM_W-1:0] scaled;
  logic [ NORM_W-1:0] scaled_r;

  assign clamped = (power_r < POWER_MIN) ? POWER_MIN : power_r;

  bqk_lms_product #(
      .A_W  (POWER_W),
      .B_W  (ERRORS_W),
      .OUT_W(NORM_W)
  ) u_scaled (
      .i_a      (clamped),
      .i_b      (ERRORS_W'(ERRORS)),
      .o_product(scaled)
  );

  always_ff @(posedge i_clk) begin
    scaled_r <= scaled;
  end

  // LEADING ONE AND MANTISSA
  logic [          5:0] lead_r;
  logic [MANT_BITS-1:0] mantissa_r;

  always_ff @(posedge i_clk) begin
    logic [5:0] lead;
    lead = 6'd15;
    for (int b = 16; b < NORM_W; b++) begin
      if (scaled_r[b]) lead = 6'(b);
    end
    lead_r <= lead;
    mantissa_r <= MANT_BITS'(scaled_r >> (lead - 6'(MANT_BITS)));
  end

  // RECIPROCAL TABLE
  logic [RECIP_W-1:0] recip_r;
  logic [        5:0] recip_lead_r;

  always_ff @(posedge i_clk) begin
    recip_r      <= lms_recip(mantissa_r);
    recip_lead_r <= lead_r;
  end

  // MODE GAINS
  function automatic logic [FACTOR_W-1:0] mode_gain(input logic [RECIP_W+MODE_W-1:0] product);
    logic [RECIP_W+MODE_W-1:0] rounded;
    rounded = product + (RECIP_W + MODE_W)'(512);
    return FACTOR_W'(rounded >> 10);
  endfunction

  logic [RECIP_W+MODE_W-1:0] dd_product;
  logic [1:0][1:0][RECIP_W+MODE_W-1:0] rd_product;
  logic [1:0][RECIP_W+MODE_W-1:0] cm_product;

  bqk_lms_product #(
      .A_W  (RECIP_W),
      .B_W  (MODE_W),
      .OUT_W(RECIP_W + MODE_W)
  ) u_gain_dd (
      .i_a      (recip_r),
      .i_b      (MODE_DD),
      .o_product(dd_product)
  );

  for (genvar order = 0; order < 2; order++) begin : g_order
    for (genvar bin = 0; bin < 2; bin++) begin : g_bin
      bqk_lms_product #(
          .A_W  (RECIP_W),
          .B_W  (MODE_W),
          .OUT_W(RECIP_W + MODE_W)
      ) u_gain_rd (
          .i_a      (recip_r),
          .i_b      (MODE_RD[order][bin]),
          .o_product(rd_product[order][bin])
      );
    end
  end

  for (genvar bin = 0; bin < 2; bin++) begin : g_cm_bin
    bqk_lms_product #(
        .A_W  (RECIP_W),
        .B_W  (MODE_W),
        .OUT_W(RECIP_W + MODE_W)
    ) u_gain_cm (
        .i_a      (recip_r),
        .i_b      (MODE_CM[bin]),
        .o_product(cm_product[bin])
    );
  end

  always_ff @(posedge i_clk) begin
    o_gain_dd <= mode_gain(dd_product);
    for (int bin = 0; bin < 2; bin++) begin
      o_gain_cm[bin] <= mode_gain(cm_product[bin]);
    end
    for (int order = 0; order < 2; order++) begin
      for (int bin = 0; bin < 2; bin++) begin
        o_gain_rd[order][bin] <= mode_gain(rd_product[order][bin]);
      end
    end
    o_lead <= recip_lead_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lead >= 6'd15 && o_lead < 6'(NORM_W));
`endif

endmodule
