rtl/bqk_pkg.sv
rtl/bqk_cdc_pkg.sv
rtl/bqk_volterra_pkg.sv
rtl/bqk_regs_counters.sv
rtl/bqk_regs_shadow.sv
rtl/bqk_regs.sv
dv/formal/bqk_regs_formal.sv
dv/formal/bqk_regs_formal_tb.sv
