[tasks]
prove
cover

[options]
timeout 240
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top bqk_regs_formal bqk_pkg.sv bqk_cdc_pkg.sv bqk_regs_counters.sv bqk_regs_shadow.sv bqk_regs.sv bqk_regs_formal.sv
prep -top bqk_regs_formal

[files]
rtl/bqk_pkg.sv
rtl/bqk_cdc_pkg.sv
rtl/bqk_regs_counters.sv
rtl/bqk_regs_shadow.sv
rtl/bqk_regs.sv
dv/formal/bqk_regs_formal.sv
