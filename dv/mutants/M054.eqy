[gold]
read_slang -D SYNTHESIS -G LANES=14 --top bqk_lms_moments {gold}/bqk_pkg.sv {gold}/bqk_lms_pkg.sv {gold}/bqk_lms_product.sv {gold}/bqk_lms_moments.sv
prep -flatten -top bqk_lms_moments
opt_clean

[gate]
read_slang -D SYNTHESIS -G LANES=14 --top bqk_lms_moments {gate}/bqk_pkg.sv {gate}/bqk_lms_pkg.sv {gate}/bqk_lms_product.sv {gate}/bqk_lms_moments.sv
prep -flatten -top bqk_lms_moments
opt_clean

[strategy sat]
use sat
depth 2
