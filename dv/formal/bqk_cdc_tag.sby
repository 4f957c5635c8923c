# The compensator's bank select and the apply tag, in CDC = 1 builds.
# Proved: a block without the tag is computed with the bank of the block
# before it, and a tagged block with the select that came with its tag.
# STATUS.CDC_BANK shows the bank of the newest block. Soft resets and
# coefficient writes are free inputs, so both hold through them.
# unit: bqk_cdc alone at 2 lanes and overlap 6 (8 points), every input free.
# It also proves that each product takes the coefficient of its block's bank
# and that the banks change only by a coefficient write.
# unit14, unit140: bqk_cdc alone at 14 lanes (64 points) and 140 lanes (256
# points), every input free, without the coefficient checks.
# prove, lowcspr: the top of each build at 14 lanes, every port free. They
# add that the tag reaches the compensator AT_CDC cycles after the register
# unit's o_apply with the CDC_CTRL shadow of the APPLY cycle, that the
# pending select changes only with a tag, and that no coefficient write
# reaches a bank that a block between the input and the product uses.
# cover: a bank swap on a block that entered in a soft reset, at 8 points.
# Not proved: the FFTs are replaced by their ports (bqk_cdc_tag_fft_stub.sv),
# so their outputs and valid bits are free and no datapath value is part of
# the proof. The tops are not proved at 140 lanes. The coefficient checks
# are not proved at 64 or 256 points. The CDC_CTRL shadow itself is the
# register proof's.

[tasks]
unit
unit14
unit140
cover
prove
lowcspr

[options]
unit: mode prove
unit: depth 12
unit14: mode prove
unit14: depth 10
unit140: mode prove
unit140: depth 14
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 12
lowcspr: mode prove
lowcspr: depth 12
timeout 1800

[engines]
smtbmc yices

[script]
unit: read_slang -D SYNTHESIS -D FORMAL -G LANES=2 -G OVERLAP=6 --top bqk_cdc_tag_unit_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_cdc_tag_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_unit_formal.sv
unit14: read_slang -D SYNTHESIS -D FORMAL -G LANES=14 -G OVERLAP=48 -G COEF_CHECKS=0 --top bqk_cdc_tag_unit_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_cdc_tag_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_unit_formal.sv
unit140: read_slang -D SYNTHESIS -D FORMAL -G LANES=140 -G OVERLAP=48 -G COEF_CHECKS=0 --top bqk_cdc_tag_unit_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_cdc_tag_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_unit_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL -G LANES=2 -G OVERLAP=6 --top bqk_cdc_tag_unit_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_cdc_tag_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_unit_formal.sv
unit: prep -flatten -top bqk_cdc_tag_unit_formal
unit14: prep -flatten -top bqk_cdc_tag_unit_formal
unit140: prep -flatten -top bqk_cdc_tag_unit_formal
cover: prep -flatten -top bqk_cdc_tag_unit_formal
prove: read_slang -D SYNTHESIS -D FORMAL --top bqk_cdc_tag_formal regfile_ports.sv bqk_pkg.sv bqk_lms_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_ram_1r1w.sv bqk_regs_counters.sv bqk_regs_shadow.sv bqk_regs.sv bqk_agc.sv bqk_ingress.sv bqk_halfband_lane.sv bqk_interp.sv bqk_decim.sv bqk_log_table.sv bqk_log.sv bqk_hilbert_lane.sv bqk_hilbert.sv bqk_exp_table.sv bqk_sincos_table.sv bqk_sincos.sv bqk_field.sv bqk_carrier.sv bqk_nco.sv bqk_tap_bank_kernel.sv bqk_tap_bank.sv bqk_ffe_symbol.sv bqk_ffe.sv bqk_cpr_sin_table.sv bqk_cpr.sv bqk_lms_product.sv bqk_lms_square.sv bqk_lms_complex_product.sv bqk_lms_weighted_sum.sv bqk_lms_guard_moment.sv bqk_lms_rings.sv bqk_lms_error.sv bqk_lms_gradient.sv bqk_lms_power.sv bqk_lms_block_power.sv bqk_lms_moments.sv bqk_lms_mode.sv bqk_lms_guard.sv bqk_lms.sv bqk_mse_log_table.sv bqk_mse_recip_table.sv bqk_mse.sv bqk_demap_region_table.sv bqk_demap.sv bqk_out_fifo.sv bqk_out.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_top.sv bqk_cdc_tag_check.sv bqk_cdc_tag_link_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_formal.sv
lowcspr: read_slang -D SYNTHESIS -D FORMAL -G LOW_CSPR=1 --top bqk_cdc_tag_formal regfile_ports.sv bqk_pkg.sv bqk_lms_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_ram_1r1w.sv bqk_regs_counters.sv bqk_regs_shadow.sv bqk_regs.sv bqk_agc.sv bqk_ingress.sv bqk_halfband_lane.sv bqk_interp.sv bqk_decim.sv bqk_log_table.sv bqk_log.sv bqk_hilbert_lane.sv bqk_hilbert.sv bqk_exp_table.sv bqk_sincos_table.sv bqk_sincos.sv bqk_field.sv bqk_carrier.sv bqk_nco.sv bqk_tap_bank_kernel.sv bqk_tap_bank.sv bqk_ffe_symbol.sv bqk_ffe.sv bqk_cpr_sin_table.sv bqk_cpr.sv bqk_lms_product.sv bqk_lms_square.sv bqk_lms_complex_product.sv bqk_lms_weighted_sum.sv bqk_lms_guard_moment.sv bqk_lms_rings.sv bqk_lms_error.sv bqk_lms_gradient.sv bqk_lms_power.sv bqk_lms_block_power.sv bqk_lms_moments.sv bqk_lms_mode.sv bqk_lms_guard.sv bqk_lms.sv bqk_mse_log_table.sv bqk_mse_recip_table.sv bqk_mse.sv bqk_demap_region_table.sv bqk_demap.sv bqk_out_fifo.sv bqk_out.sv bqk_cdc_tag_fft_stub.sv bqk_cdc_product.sv bqk_cdc_bank.sv bqk_cdc.sv bqk_top.sv bqk_cdc_tag_check.sv bqk_cdc_tag_link_check.sv bqk_cdc_tag_keep_check.sv bqk_cdc_tag_coef_check.sv bqk_cdc_tag_formal.sv
prove: prep -flatten -top bqk_cdc_tag_formal
lowcspr: prep -flatten -top bqk_cdc_tag_formal

[files]
syn/regfile_ports.sv
rtl/bqk_pkg.sv
rtl/bqk_lms_pkg.sv
rtl/bqk_cdc_pkg.sv
rtl/bqk_volterra_pkg.sv
rtl/bqk_ram_1r1w.sv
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
rtl/bqk_lms.sv
rtl/bqk_mse_log_table.sv
rtl/bqk_mse_recip_table.sv
rtl/bqk_mse.sv
rtl/bqk_demap_region_table.sv
rtl/bqk_demap.sv
rtl/bqk_out_fifo.sv
rtl/bqk_out.sv
dv/formal/bqk_cdc_tag_fft_stub.sv
rtl/bqk_cdc_product.sv
rtl/bqk_cdc_bank.sv
rtl/bqk_cdc.sv
rtl/bqk_top.sv
dv/formal/bqk_cdc_tag_check.sv
dv/formal/bqk_cdc_tag_link_check.sv
dv/formal/bqk_cdc_tag_keep_check.sv
dv/formal/bqk_cdc_tag_coef_check.sv
dv/formal/bqk_cdc_tag_formal.sv
dv/formal/bqk_cdc_tag_unit_formal.sv
