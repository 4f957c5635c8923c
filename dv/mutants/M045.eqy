[gold]
read_slang -D SYNTHESIS -G ERRORS=8 --top bqk_lms_rings {gold}/bqk_pkg.sv {gold}/bqk_lms_pkg.sv {gold}/bqk_lms_product.sv {gold}/bqk_lms_square.sv {gold}/bqk_lms_weighted_sum.sv {gold}/bqk_lms_rings.sv
prep -flatten -top bqk_lms_rings
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS -G ERRORS=8 --top bqk_lms_rings {gate}/bqk_pkg.sv {gate}/bqk_lms_pkg.sv {gate}/bqk_lms_product.sv {gate}/bqk_lms_square.sv {gate}/bqk_lms_weighted_sum.sv {gate}/bqk_lms_rings.sv
prep -flatten -top bqk_lms_rings
memory_map
opt_clean

[strategy sat]
use sat
depth 8
