rtl/bqk_pkg.sv
rtl/bqk_lms_pkg.sv
rtl/bqk_cdc_pkg.sv
rtl/bqk_volterra_pkg.sv
rtl/bqk_ram_1r1w.sv
rtl/bqk_rf_macro_model.sv
rtl/bqk_regs_counters.sv
rtl/bqk_regs_shadow.sv
rtl/bqk_regs.sv
rtl/bqk_agc.sv
rtl/bqk_ingress.sv
rtl/bqk_halfband_lane.sv
rtl/bqk_interp.sv
rtl/bqk_decim.sv
rtl/bqk_log_table.sv
rtl/bqk_log.sv
rtl/bqk_hilbert_lane.sv
rtl/bqk_hilbert.sv
rtl/bqk_exp_table.sv
rtl/bqk_sincos_table.sv
rtl/bqk_sincos.sv
rtl/bqk_field.sv
rtl/bqk_carrier.sv
rtl/bqk_nco.sv
rtl/bqk_tap_bank_kernel.sv
rtl/bqk_tap_bank.sv
rtl/bqk_volterra_lag.sv
rtl/bqk_volterra_symbol.sv
rtl/bqk_volterra.sv
rtl/bqk_ffe_symbol.sv
rtl/bqk_ffe.sv
rtl/bqk_cpr_sin_table.sv
rtl/bqk_cpr.sv
rtl/bqk_lms_product.sv
rtl/bqk_lms_square.sv
rtl/bqk_lms_complex_product.sv
rtl/bqk_lms_weighted_sum.sv
rtl/bqk_lms_guard_moment.sv
rtl/bqk_lms_rings.sv
rtl/bqk_lms_error.sv
rtl/bqk_lms_gradient.sv
rtl/bqk_lms_power.sv
rtl/bqk_lms_block_power.sv
rtl/bqk_lms_moments.sv
rtl/bqk_lms_mode.sv
rtl/bqk_lms_guard.sv
rtl/bqk_lms_kernel_lag.sv
rtl/bqk_lms_kernel_square.sv
rtl/bqk_lms_kernel_rotate.sv
rtl/bqk_lms_kernel_phase.sv
rtl/bqk_lms_kernel_correlate.sv
rtl/bqk_lms_kernel_norm.sv
rtl/bqk_lms_kernel_update.sv
rtl/bqk_lms_kernel_line.sv
rtl/bqk_lms_kernel.sv
rtl/bqk_lms.sv
rtl/bqk_mse_log_table.sv
rtl/bqk_mse_recip_table.sv
rtl/bqk_mse.sv
rtl/bqk_demap_region_table.sv
rtl/bqk_demap.sv
rtl/bqk_out_fifo.sv
rtl/bqk_out.sv
rtl/bqk_top.sv
dv/formal/bqk_tag_formal.sv
dv/formal/bqk_tag_formal_tb.sv
