rtl/bqk_pkg.sv
rtl/bqk_hilbert_lane.sv
rtl/bqk_hilbert.sv
