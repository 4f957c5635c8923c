[tasks]
prove release
cover release
kernel volterra
kernel_cover volterra

[options]
timeout 240
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16
kernel: mode prove
kernel: depth 12
kernel_cover: mode cover
kernel_cover: depth 16

[engines]
smtbmc yices

[script]
release: read_slang -D SYNTHESIS -D FORMAL --top bqk_regs_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_regs_counters.sv bqk_regs_shadow.sv bqk_regs.sv bqk_regs_formal.sv
volterra: read_slang -D SYNTHESIS -D FORMAL -G VOLTERRA=1 --top bqk_regs_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_volterra_pkg.sv bqk_regs_counters.sv bqk_regs_shadow.sv bqk_regs.sv bqk_regs_formal.sv
prep -top bqk_regs_formal

[files]
rtl/bqk_pkg.sv
rtl/bqk_cdc_pkg.sv
rtl/bqk_volterra_pkg.sv
rtl/bqk_regs_counters.sv
rtl/bqk_regs_shadow.sv
rtl/bqk_regs.sv
dv/formal/bqk_regs_formal.sv
