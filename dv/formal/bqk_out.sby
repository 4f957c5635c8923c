[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top bqk_out_formal bqk_pkg.sv bqk_ram_1r1w.sv bqk_out_fifo.sv bqk_out.sv bqk_out_formal.sv
prep -top bqk_out_formal

[files]
rtl/bqk_pkg.sv
rtl/bqk_ram_1r1w.sv
rtl/bqk_out_fifo.sv
rtl/bqk_out.sv
dv/formal/bqk_out_formal.sv
