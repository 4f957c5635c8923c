rtl/bqk_pkg.sv
rtl/bqk_ram_1r1w.sv
rtl/bqk_rf_macro_model.sv
rtl/bqk_out_fifo.sv
rtl/bqk_out.sv
