// Compensator bank select checks, bound into the compensated builds.
bind bqk_top bqk_cdc_tag_link_check #(
    .LANES   (LANES),
    .LOW_CSPR(LOW_CSPR)
) u_cdc_link_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tag         (u_regs.o_apply),
    .i_shadow_sel  (u_regs.u_shadow.shadow_r.cdc.bank_sel),
    .i_pending_sel (cfg.cdc.bank_sel),
    .i_cdc_apply   (gen_cdc.u_cdc.i_apply),
    .i_cdc_bank_sel(gen_cdc.u_cdc.i_bank_sel)
);

bind bqk_cdc bqk_cdc_tag_check #(
    .LANES  (LANES),
    .OVERLAP(OVERLAP)
) u_tag_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_apply      (i_apply),
    .i_bank_sel   (i_bank_sel),
    .i_block_bank (u_bank.i_bank),
    .i_active_bank(o_active_bank)
);

bind bqk_cdc_bank bqk_cdc_tag_keep_check #(
    .N(N)
) u_keep_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_wr        (i_wr),
    .i_wr_bank   (i_wr_bank),
    .i_wr_index  (i_wr_index),
    .i_coef_c    (coef_c_r),
    .i_coef_minus(coef_minus_r),
    .i_coef_plus (coef_plus_r)
);

bind bqk_cdc_product bqk_cdc_tag_coef_check u_coef_check (
    .i_clk       (i_clk),
    .i_check     (i_check),
    .i_bank      (i_bank),
    .i_c         (i_c),
    .i_minus     (i_minus),
    .i_plus      (i_plus),
    .i_coef_c    (coef_c_r),
    .i_coef_minus(coef_minus_r),
    .i_coef_plus (coef_plus_r)
);
