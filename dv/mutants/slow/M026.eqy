[gold]
read_slang -D SYNTHESIS -G LANES=2 --top bqk_demap {gold}/bqk_pkg.sv {gold}/bqk_demap_region_table.sv {gold}/bqk_demap.sv
prep -flatten -top bqk_demap
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -G LANES=2 --top bqk_demap {gate}/bqk_pkg.sv {gate}/bqk_demap_region_table.sv {gate}/bqk_demap.sv
prep -flatten -top bqk_demap
memory_map
opt_clean

[strategy sat]
use sat
depth 2
