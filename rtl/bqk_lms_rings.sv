// Ring errors of the LMS error symbols with scaled rings and the ring offset.
module bqk_lms_rings
  import bqk_pkg::*;
  import bqk_lms_pkg::*;
#(
    parameter int unsigned ERRORS = 10
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_soft_rst,
    input  logic [       ERRORS-1:0][      SOFT_W-1:0] i_z_i,       // three cycles ahead of i_zc
    input  logic [       ERRORS-1:0][      SOFT_W-1:0] i_z_q,
    input  logic [BLOCK_POWER_W-1:0]                   i_power,     // Pr, one cycle ahead of i_zc
    input  logic                                       i_valid,     // block on i_zc
    input  logic                                       i_qam64,     // order of that block
    input  logic                                       i_cm,        // 64-QAM block with S = 1
    output logic [       ERRORS-1:0][LMS_RADIUS_W-1:0] o_radius     // r, one cycle after i_zc
);

  localparam int unsigned SQUARE_W = LMS_SQUARE_W;
  localparam int unsigned SCALED_W = BLOCK_POWER_W + LMS_RING_C_W - 12 + 1;  // v_s, unsigned
  localparam int unsigned DIFF_W = SCALED_W + 2;  // v_s + 64 - s, signed
  localparam int unsigned FLOOR_W = BLOCK_POWER_W + 12 - 19 + 1;  // rho_min
  localparam int unsigned FLOOR_C_W = $clog2(LMS_FLOOR_C + 1);
  localparam int unsigned COMMON_SHIFT = 10;  // (Es 2^14 - Pn) >> 10
  localparam int unsigned COMMON_W = BLOCK_POWER_W - COMMON_SHIFT + 2;
  localparam int unsigned CM_RING = 6;  // 64-QAM ring of LMS_CM_RING_C
  localparam int unsigned CM_COMMON_SHIFT = 9;  // twice the weight in the constant-modulus stage
  localparam int unsigned CM_COMMON_W = BLOCK_POWER_W - CM_COMMON_SHIFT + 2;
  localparam int unsigned RHO_BOUND = 43691;  // 2^23 (2/3) / 2^7, above every rho
  localparam int unsigned RHO_BOUND_CM = 90496;  // (2^23 58/42 + 64) / 2^7, constant modulus
  localparam int unsigned RADIAL_W = DIFF_W + 2;  // v_s + 64 - s + 128 (c - phi)
  localparam int unsigned TERM_W = LMS_RHO_W + LMS_WORD_W + 1;
  localparam int unsigned NUMER_W = TERM_W + $clog2(ERRORS);
  localparam int unsigned WEIGHT_W = LMS_WORD_W + $clog2(ERRORS);
  localparam int unsigned LEAD_W = $clog2(WEIGHT_W);
  localparam int unsigned PRODUCT_W = NUMER_W + LMS_RECIP_W + 1;
  localparam int unsigned RECIP_SHIFT = 12;  // 1/D is T_r 2^-(12+L)
  localparam int unsigned RECIP_HALF = LMS_RECIP_W / 2;
  localparam int unsigned SHIFTED_W = PRODUCT_W - RECIP_SHIFT;
  localparam int unsigned NF = span_shift(LMS_OFFSET_SPAN, ERRORS);  // sums averaged over 2^NF
  localparam int unsigned OFFSET_DELAY = NF == 0 ? 3 : 5;  // cycles from i_zc to the offset load
  localparam int unsigned SUM_N_W = NUMER_W + NF;  // A_N, signed
  localparam int unsigned SUM_D_W = WEIGHT_W + NF;  // A_D, unsigned
  localparam int unsigned SUM_LEAD_W = $clog2(SUM_D_W);
  localparam int unsigned SUM_PRODUCT_W = SUM_N_W + LMS_RECIP_W + 1;
  localparam int unsigned SUM_SHIFTED_W = SUM_PRODUCT_W - RECIP_SHIFT;

  function automatic logic [LMS_RADIUS_W-1:0] sat_radius(input logic signed [RADIAL_W-1:0] value);
    if (value > RADIAL_W'(2 ** (LMS_RADIUS_W - 1) - 1))
      return LMS_RADIUS_W'(2 ** (LMS_RADIUS_W - 1) - 1);
    if (value < -$signed(RADIAL_W'(2 ** (LMS_RADIUS_W - 1))))
      return LMS_RADIUS_W'(2 ** (LMS_RADIUS_W - 1));
    return value[LMS_RADIUS_W-1:0];
  endfunction

  function automatic logic [LMS_OFFSET_W-1:0] sat_offset(input logic signed [SHIFTED_W-1:0] value);
    if (value > SHIFTED_W'(2 ** (LMS_OFFSET_W - 1) - 1))
      return LMS_OFFSET_W'(2 ** (LMS_OFFSET_W - 1) - 1);
    if (value < -$signed(SHIFTED_W'(2 ** (LMS_OFFSET_W - 1))))
      return LMS_OFFSET_W'(2 ** (LMS_OFFSET_W - 1));
    return value[LMS_OFFSET_W-1:0];
  endfunction

  function automatic logic [LMS_OFFSET_W-1:0] sat_sum_offset(
      input logic signed [SUM_SHIFTED_W-1:0] value);
    if (value > SUM_SHIFTED_W'(2 ** (LMS_OFFSET_W - 1) - 1))
      return LMS_OFFSET_W'(2 ** (LMS_OFFSET_W - 1) - 1);
    if (value < -$signed(SUM_SHIFTED_W'(2 ** (LMS_OFFSET_W - 1))))
      return LMS_OFFSET_W'(2 ** (LMS_OFFSET_W - 1));
    return value[LMS_OFFSET_W-1:0];
  endfunction

  // (Pn C + 2^11) >> 12
  function automatic logic [SCALED_W-1:0] scale_ring(input logic [SCALED_W+11:0] product);
    logic [SCALED_W+11:0] rounded;
    rounded = product + (SCALED_W + 12)'(2 ** 11);
    return SCALED_W'(rounded >> 12);
  endfunction

  // SQUARES
  logic [ERRORS-1:0][    SQUARE_W:0] square;
  logic [ERRORS-1:0][  SQUARE_W-1:0] square_r;
  logic [ERRORS-1:0][LMS_WORD_W-1:0] word_r;

  for (genvar i = 0; i < ERRORS; i++) begin : g_square
    bqk_lms_square #(
        .IN_W (SOFT_W),
        .OUT_W(SQUARE_W + 1),
        .TERMS(1)
    ) u_square (
        .i_a  (i_z_i[i]),
        .i_b  (i_z_q[i]),
        .o_sum(square[i])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ERRORS; i++) begin
      square_r[i] <= SQUARE_W'(square[i]);
      word_r[i]   <= square_word(square[i] + (SQUARE_W + 1)'(2 ** (LMS_WORD_SHIFT - 1)));
    end
  end

  // WEIGHT
  logic [  ERRORS-1:0][  SQUARE_W-1:0] square_d_r;
  logic [  ERRORS-1:0][LMS_WORD_W-1:0] word_d_r;
  logic [WEIGHT_W-1:0]                 weight_r;

  always_ff @(posedge i_clk) begin
    logic [WEIGHT_W-1:0] weight;
    weight = '0;
    for (int i = 0; i < ERRORS; i++) begin
      weight = weight + WEIGHT_W'(word_r[i]);
    end
    weight_r   <= weight;
    square_d_r <= square_r;
    word_d_r   <= word_r;
  end

  // SCALED RINGS
  // Rings, midpoints, floor and common term are formed for both orders from
  // Pn a cycle ahead, because the order is known only on i_zc. The terms of
  // the ring errors that do not depend on the symbol are summed here too, so
  // that each ring error is one subtraction and each floor test one compare.
  logic [        ERRORS-1:0][  SQUARE_W-1:0]                square_c_r;
  logic [        ERRORS-1:0][LMS_WORD_W-1:0]                word_c_r;
  logic [               1:0][ LMS_RINGS-1:0][ SCALED_W-1:0] ring_r;
  logic [               1:0][ LMS_RINGS-2:0][ SCALED_W-1:0] mid_r;
  logic [       FLOOR_W-1:0]                                floor_r;
  logic [               1:0][ LMS_RINGS-1:0][   DIFF_W-1:0] limit_r;  // v_s + 64 + 128 rho_min
  logic [               1:0][ LMS_RINGS-1:0][ RADIAL_W-1:0] base_r;  // v_s + 64 + 128 c
  logic [               1:0][  RADIAL_W-1:0]                floor_base_r;  // 128 (c - rho_min)
  logic [      SCALED_W-1:0]                                cm_ring_r;  // constant-modulus stage
  logic [        DIFF_W-1:0]                                cm_limit_r;
  logic [      RADIAL_W-1:0]                                cm_base_r;
  logic [      RADIAL_W-1:0]                                cm_floor_base_r;
  logic [     SCALED_W+11:0]                                cm_ring_product;
  logic [               1:0][ LMS_RINGS-1:0][SCALED_W+11:0] ring_product;
  logic [               1:0][ LMS_RINGS-2:0][SCALED_W+11:0] mid_product;
  logic [BLOCK_POWER_W+12:0]                                floor_product;

  // Only the rings and midpoints that a ring choice can reach get a
  // product. Synthesis removes a kept product whose result is never used,
  // and the equivalence check then finds its box without a partner. The
  // constant-modulus ring is the 64-QAM ring of the same constant.
  for (genvar order = 0; order < 2; order++) begin : g_order
    for (genvar k = 0; k < LMS_RINGS; k++) begin : g_ring
      if (order != 0 || k <= LMS_MIDS_16) begin : g_used
        bqk_lms_product #(
            .A_W  (BLOCK_POWER_W),
            .B_W  (LMS_RING_C_W),
            .OUT_W(SCALED_W + 12)
        ) u_ring (
            .i_a      (i_power),
            .i_b      (LMS_RING_C[order][k]),
            .o_product(ring_product[order][k])
        );
      end else begin : g_unused
        assign ring_product[order][k] = '0;
      end
    end
    for (genvar k = 0; k < LMS_RINGS - 1; k++) begin : g_mid
      if (order != 0 || k < LMS_MIDS_16) begin : g_used
        bqk_lms_product #(
            .A_W  (BLOCK_POWER_W),
            .B_W  (LMS_RING_C_W),
            .OUT_W(SCALED_W + 12)
        ) u_mid (
            .i_a      (i_power),
            .i_b      (LMS_MID_C[order][k]),
            .o_product(mid_product[order][k])
        );
      end else begin : g_unused
        assign mid_product[order][k] = '0;
      end
    end
  end

  assign cm_ring_product = ring_product[1][CM_RING];

  bqk_lms_product #(
      .A_W  (BLOCK_POWER_W),
      .B_W  (FLOOR_C_W),
      .OUT_W(BLOCK_POWER_W + 13)
  ) u_floor (
      .i_a      (i_power),
      .i_b      (FLOOR_C_W'(LMS_FLOOR_C)),
      .o_product(floor_product)
  );

  always_ff @(posedge i_clk) begin
    logic [FLOOR_W-1:0] floor;
    floor = FLOOR_W'((floor_product + (BLOCK_POWER_W + 13)'(2 ** 18)) >> 19);
    square_c_r <= square_d_r;
    word_c_r   <= word_d_r;
    for (int order = 0; order < 2; order++) begin
      logic signed [COMMON_W-1:0] common;
      logic signed [RADIAL_W-1:0] common_radial;
      common = COMMON_W'($signed(((BLOCK_POWER_W + 2)'(order != 0 ? ES_QAM64 : ES_QAM16)
          << LMS_UNIT_SHIFT) - (BLOCK_POWER_W + 2)'(i_power)) >>> COMMON_SHIFT);
      common_radial = RADIAL_W'(common) <<< LMS_RING_SHIFT;
      for (int k = 0; k < LMS_RINGS; k++) begin
        logic [SCALED_W-1:0] ring;
        ring = scale_ring(ring_product[order][k]);
        ring_r[order][k] <= ring;
        limit_r[order][k] <= DIFF_W'(ring) + DIFF_W'(2 ** (LMS_RING_SHIFT - 1))
            + (DIFF_W'(floor) << LMS_RING_SHIFT);
        base_r[order][k] <= RADIAL_W'(ring) + RADIAL_W'(2 ** (LMS_RING_SHIFT - 1)) + common_radial;
      end
      for (int k = 0; k < LMS_RINGS - 1; k++) begin
        mid_r[order][k] <= scale_ring(mid_product[order][k]);
      end
      floor_base_r[order] <= common_radial - (RADIAL_W'(floor) <<< LMS_RING_SHIFT);
    end
    floor_r <= floor;
  end

  always_ff @(posedge i_clk) begin
    logic [FLOOR_W-1:0] floor;
    logic [SCALED_W-1:0] ring;
    logic signed [CM_COMMON_W-1:0] common;
    logic signed [RADIAL_W-1:0] common_radial;
    floor = FLOOR_W'((floor_product + (BLOCK_POWER_W + 13)'(2 ** 18)) >> 19);
    ring = scale_ring(cm_ring_product);
    common = CM_COMMON_W'($signed(((BLOCK_POWER_W + 2)'(ES_QAM64) << LMS_UNIT_SHIFT) -
                                  (BLOCK_POWER_W + 2)'(i_power)) >>> CM_COMMON_SHIFT);
    common_radial = RADIAL_W'(common) <<< LMS_RING_SHIFT;
    cm_ring_r <= ring;
    cm_limit_r <= DIFF_W'(ring) + DIFF_W'(2 ** (LMS_RING_SHIFT - 1))
        + (DIFF_W'(floor) << LMS_RING_SHIFT);
    cm_base_r <= RADIAL_W'(ring) + RADIAL_W'(2 ** (LMS_RING_SHIFT - 1)) + common_radial;
    cm_floor_base_r <= common_radial - (RADIAL_W'(floor) <<< LMS_RING_SHIFT);
  end

  // RING ERRORS
  // Every ring is tried in parallel: its difference, its floor test and its
  // sum with c - phi, so that the ring choice is a final select. Both orders
  // are worked out and the order of the block picks one of them last,
  // because it arrives with the apply tag late in the cycle.
  // The floor test s > v_s + 64 + 128 rho_min is the test of the difference
  // against the floor, because neither side wraps. The ring errors wrap in
  // RADIAL_W bits in any order of their terms.
  // The upper clamp of rho is left out, because it never acts. s is at most
  // 2^23, so a ring above a midpoint exceeds s by at most 2/3 of 2^23, and
  // the inner ring is at most 0.2 of the block power.
  logic [LMS_OFFSET_W-1:0]                 offset_r;
  logic [      ERRORS-1:0][ LMS_RHO_W-1:0] rho_r;
  logic [      ERRORS-1:0][LMS_WORD_W-1:0] word_e_r;

  always_ff @(posedge i_clk) begin
    logic signed [RADIAL_W-1:0] offset;
    offset = RADIAL_W'($signed(offset_r)) <<< LMS_RING_SHIFT;
    for (int i = 0; i < ERRORS; i++) begin
      logic [1:0][   LMS_RHO_W-1:0] rho_order;
      logic [1:0][LMS_RADIUS_W-1:0] radius_order;
      logic [   LMS_RHO_W-1:0] cm_rho;
      logic [LMS_RADIUS_W-1:0] cm_radius;
      for (int order = 0; order < 2; order++) begin
        logic signed [RADIAL_W-1:0] floor_radial;
        logic [3:0] ring;
        logic [LMS_RINGS-1:0] floored;
        logic [LMS_RINGS-1:0][LMS_RHO_W-1:0] rho;
        logic [LMS_RINGS-1:0][LMS_RADIUS_W-1:0] radius;
        floor_radial = floor_base_r[order] - offset;
        ring = '0;
        for (int k = 0; k < LMS_RINGS - 1; k++) begin
          if ((order != 0 || k < LMS_MIDS_16) && SCALED_W'(square_c_r[i]) >= mid_r[order][k]) begin
            ring = 4'(k + 1);
          end
        end
        for (int k = 0; k < LMS_RINGS; k++) begin
          logic signed [  DIFF_W-1:0] difference;
          logic signed [RADIAL_W-1:0] radial;
          difference = DIFF_W'(ring_r[order][k]) + DIFF_W'(2 ** (LMS_RING_SHIFT - 1))
              - DIFF_W'(square_c_r[i]);
          radial = base_r[order][k] - RADIAL_W'(square_c_r[i]) - offset;
          floored[k] = DIFF_W'(square_c_r[i]) > limit_r[order][k];
          rho[k] = LMS_RHO_W'(difference >>> LMS_RING_SHIFT);
          radius[k] = sat_radius(radial >>> LMS_RING_SHIFT);
        end
        if (floored[ring]) begin
          rho_order[order]    = LMS_RHO_W'(-$signed(LMS_RHO_W'(floor_r)));
          radius_order[order] = sat_radius(floor_radial >>> LMS_RING_SHIFT);
        end else begin
          rho_order[order]    = rho[ring];
          radius_order[order] = radius[ring];
        end
      end
      begin
        logic signed [  DIFF_W-1:0] difference;
        logic signed [RADIAL_W-1:0] radial;
        logic signed [RADIAL_W-1:0] floor_radial;
        difference = DIFF_W'(cm_ring_r) + DIFF_W'(2 ** (LMS_RING_SHIFT - 1))
            - DIFF_W'(square_c_r[i]);
        radial = cm_base_r - RADIAL_W'(square_c_r[i]) - offset;
        floor_radial = cm_floor_base_r - offset;
        if (DIFF_W'(square_c_r[i]) > cm_limit_r) begin
          cm_rho    = LMS_RHO_W'(-$signed(LMS_RHO_W'(floor_r)));
          cm_radius = sat_radius(floor_radial >>> LMS_RING_SHIFT);
        end else begin
          cm_rho    = LMS_RHO_W'(difference >>> LMS_RING_SHIFT);
          cm_radius = sat_radius(radial >>> LMS_RING_SHIFT);
        end
      end
      rho_r[i]    <= i_cm ? cm_rho : rho_order[i_qam64];
      o_radius[i] <= i_cm ? cm_radius : radius_order[i_qam64];
    end
    word_e_r <= word_c_r;
  end

  // OFFSET NUMERATOR
  // The weighted sum is one carry-save tree of the partial products, so that
  // it is registered one cycle after its block is on i_zc.
  logic [NUMER_W-1:0] numer;
  logic [NUMER_W-1:0] numer_r;

  bqk_lms_weighted_sum #(
      .TERMS(ERRORS),
      .A_W  (LMS_RHO_W),
      .B_W  (LMS_WORD_W),
      .OUT_W(NUMER_W)
  ) u_numer (
      .i_a  (rho_r),
      .i_b  (word_e_r),
      .o_sum(numer)
  );

  always_ff @(posedge i_clk) begin
    numer_r <= numer;
  end

  // OFFSET VALID
  logic [OFFSET_DELAY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_rst) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[OFFSET_DELAY-2:0], i_valid};
    end
  end

  if (NF == 0) begin : g_block

    // LEADING ONE
    logic [        LEAD_W-1:0] lead_r;
    logic [LMS_RECIP_BITS-1:0] index_r;
    logic                      empty_r;

    always_ff @(posedge i_clk) begin
      logic [LEAD_W-1:0] lead;
      logic [WEIGHT_W+LMS_RECIP_BITS-1:0] scaled;
      lead = '0;
      for (int b = 1; b < WEIGHT_W; b++) begin
        if (weight_r[b]) lead = LEAD_W'(b);
      end
      scaled = (WEIGHT_W + LMS_RECIP_BITS)'(weight_r) << LMS_RECIP_BITS;
      lead_r  <= lead;
      index_r <= LMS_RECIP_BITS'(scaled >> lead);
      empty_r <= weight_r == '0;
    end

    // RECIPROCAL
    logic [LMS_RECIP_W-1:0] recip_r;
    logic [LMS_RECIP_W-1:0] recip_d_r;
    logic [     LEAD_W-1:0] lead_c_r;
    logic [     LEAD_W-1:0] numer_lead_r;
    logic                   empty_c_r;
    logic                   numer_empty_r;

    always_ff @(posedge i_clk) begin
      recip_r       <= lms_recip(index_r);
      lead_c_r      <= lead_r;
      empty_c_r     <= empty_r;
      recip_d_r     <= recip_r;
      numer_lead_r  <= lead_c_r;
      numer_empty_r <= empty_c_r;
    end

    // PRODUCT
    // The product is kept as two partial products, one per half of the
    // reciprocal, and the offset stage adds them, because the whole product
    // was one of the longest paths at 140 lanes.
    logic [PRODUCT_W-1:0] product_low;
    logic [PRODUCT_W-1:0] product_high;
    logic [PRODUCT_W-1:0] product_low_r;
    logic [PRODUCT_W-1:0] product_high_r;
    logic [   LEAD_W-1:0] product_lead_r;
    logic                 product_empty_r;

    bqk_lms_product #(
        .A_W     (NUMER_W),
        .B_W     (RECIP_HALF),
        .OUT_W   (PRODUCT_W),
        .A_SIGNED(1'b1)
    ) u_low (
        .i_a      (numer_r),
        .i_b      (recip_d_r[RECIP_HALF-1:0]),
        .o_product(product_low)
    );

    bqk_lms_product #(
        .A_W     (NUMER_W),
        .B_W     (LMS_RECIP_W - RECIP_HALF),
        .OUT_W   (PRODUCT_W),
        .A_SIGNED(1'b1)
    ) u_high (
        .i_a      (numer_r),
        .i_b      (recip_d_r[LMS_RECIP_W-1:RECIP_HALF]),
        .o_product(product_high)
    );

    always_ff @(posedge i_clk) begin
      product_low_r   <= product_low;
      product_high_r  <= product_high;
      product_lead_r  <= numer_lead_r;
      product_empty_r <= numer_empty_r;
    end

    // OFFSET
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        offset_r <= '0;
      end else if (valid_r[OFFSET_DELAY-1]) begin
        logic signed [PRODUCT_W-1:0] rounded;
        logic [5:0] shift;
        shift = 6'(RECIP_SHIFT) + 6'(product_lead_r);
        rounded = $signed(product_low_r) + $signed(product_high_r << RECIP_HALF) +
            (PRODUCT_W'(1) << (shift - 6'd1));
        offset_r <= product_empty_r ? '0 : sat_offset(SHIFTED_W'(rounded >>> shift));
      end
    end

`ifndef SYNTHESIS
    a_leading_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
        valid_r[1] && !numer_empty_r |-> ($past(
        weight_r, 3
    ) >> numer_lead_r) == WEIGHT_W'(1));
`endif

  end else begin : g_averaged

    // Both sums reach their accumulators before the offset load, and a reset
    // in between clears the accumulators as well as the pending load. The
    // weight sum is known two cycles ahead of the numerator, so its
    // accumulator runs one cycle earlier to give the leading one a stage.
    // (A + 2^(NF-1)) >> NF is written as (A >> NF) + A[NF-1], so each update
    // is one carry chain.

    // WEIGHT ACCUMULATOR
    logic [WEIGHT_W-1:0] weight_c_r;
    logic [WEIGHT_W-1:0] weight_e_r;
    logic [ SUM_D_W-1:0] sum_d_r;

    always_ff @(posedge i_clk) begin
      weight_c_r <= weight_r;
      weight_e_r <= weight_c_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        sum_d_r <= '0;
      end else if (valid_r[0]) begin
        sum_d_r <= sum_d_r - (sum_d_r >> NF) - SUM_D_W'(sum_d_r[NF-1]) + SUM_D_W'(weight_e_r);
      end
    end

    // NUMERATOR ACCUMULATOR
    logic [SUM_N_W-1:0] sum_n_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        sum_n_r <= '0;
      end else if (valid_r[1]) begin
        logic signed [SUM_N_W-1:0] share;
        share = $signed(sum_n_r) >>> NF;
        sum_n_r <= sum_n_r - share - SUM_N_W'(sum_n_r[NF-1]) + SUM_N_W'($signed(numer_r));
      end
    end

    // LEADING ONE
    logic [    SUM_LEAD_W-1:0] lead_d_r;
    logic [LMS_RECIP_BITS-1:0] index_d_r;
    logic                      empty_d_r;

    always_ff @(posedge i_clk) begin
      logic [SUM_LEAD_W-1:0] lead;
      logic [SUM_D_W+LMS_RECIP_BITS-1:0] scaled;
      lead = '0;
      for (int b = 1; b < SUM_D_W; b++) begin
        if (sum_d_r[b]) lead = SUM_LEAD_W'(b);
      end
      scaled = (SUM_D_W + LMS_RECIP_BITS)'(sum_d_r) << LMS_RECIP_BITS;
      lead_d_r  <= lead;
      index_d_r <= LMS_RECIP_BITS'(scaled >> lead);
      empty_d_r <= sum_d_r == '0;
    end

    // RECIPROCAL
    logic [LMS_RECIP_W-1:0] recip_r;
    logic [ SUM_LEAD_W-1:0] recip_lead_r;
    logic                   recip_empty_r;
    logic [    SUM_N_W-1:0] numer_d_r;

    always_ff @(posedge i_clk) begin
      recip_r       <= lms_recip(index_d_r);
      recip_lead_r  <= lead_d_r;
      recip_empty_r <= empty_d_r;
      numer_d_r     <= sum_n_r;
    end

    // PRODUCT
    logic [SUM_PRODUCT_W-1:0] product;
    logic [SUM_PRODUCT_W-1:0] product_r;
    logic [   SUM_LEAD_W-1:0] product_lead_r;
    logic                     product_empty_r;

    bqk_lms_product #(
        .A_W     (SUM_N_W),
        .B_W     (LMS_RECIP_W),
        .OUT_W   (SUM_PRODUCT_W),
        .A_SIGNED(1'b1)
    ) u_product (
        .i_a      (numer_d_r),
        .i_b      (recip_r),
        .o_product(product)
    );

    always_ff @(posedge i_clk) begin
      product_r       <= product;
      product_lead_r  <= recip_lead_r;
      product_empty_r <= recip_empty_r;
    end

    // OFFSET
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_soft_rst) begin
        offset_r <= '0;
      end else if (valid_r[OFFSET_DELAY-1]) begin
        logic signed [SUM_PRODUCT_W-1:0] rounded;
        logic [6:0] shift;
        shift   = 7'(RECIP_SHIFT) + 7'(product_lead_r);
        rounded = $signed(product_r) + (SUM_PRODUCT_W'(1) << (shift - 7'd1));
        offset_r <= product_empty_r ? '0 : sat_sum_offset(SUM_SHIFTED_W'(rounded >>> shift));
      end
    end

`ifndef SYNTHESIS
    a_leading_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) !empty_d_r |-> ($past(
        sum_d_r
    ) >> lead_d_r) == SUM_D_W'(1));

    a_weight_sum_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst)
        sum_d_r <= ((SUM_D_W'(2 ** LMS_WORD_W - 1) * SUM_D_W'(ERRORS)) << NF)
        + SUM_D_W'(2 ** (NF - 1) - 1));
`endif

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (LMS_RING_C[1][CM_RING] != LMS_CM_RING_C) begin : g_cm_ring_error
    $error("64-QAM ring %0d is not the constant-modulus ring", CM_RING);
  end

  a_offset_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(offset_r));

  logic check_cm_r;

  always_ff @(posedge i_clk) begin
    check_cm_r <= i_cm;
  end

  for (genvar i = 0; i < ERRORS; i++) begin : g_rho_check
    a_rho_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) valid_r[0] |-> $signed(
        rho_r[i]
    ) <= $signed(
        LMS_RHO_W'(check_cm_r ? RHO_BOUND_CM : RHO_BOUND)
    ));
  end

  a_radius_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_rst) valid_r[0] |-> !$isunknown(
      o_radius
  ));
`endif

endmodule
