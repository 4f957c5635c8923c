rtl/bqk_pkg.sv
rtl/bqk_lms_pkg.sv
dv/formal/bqk_lms_mode_power_stub.sv
dv/formal/bqk_lms_mode_moments_stub.sv
rtl/bqk_lms_mode.sv
dv/formal/bqk_lms_mode_formal.sv
dv/formal/bqk_lms_mode_formal_tb.sv
