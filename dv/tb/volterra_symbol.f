rtl/bqk_pkg.sv
rtl/bqk_volterra_pkg.sv
rtl/bqk_sincos_table.sv
rtl/bqk_sincos.sv
rtl/bqk_volterra_lag.sv
rtl/bqk_volterra_symbol.sv
rtl/bqk_volterra.sv
