[gold]
read_slang -D SYNTHESIS -G N=8 -G LENGTH=8 -G IN_W=3 -G MID_W=5 -G OUT_W=5 -G SHIFT=0 --top bqk_fft_stage {gold}/bqk_cdc_pkg.sv {gold}/bqk_fft_product.sv {gold}/bqk_fft_twiddle.sv {gold}/bqk_fft_butterfly.sv {gold}/bqk_fft_stage.sv
prep -flatten -top bqk_fft_stage
opt_clean

[gate]
read_slang -D SYNTHESIS -G N=8 -G LENGTH=8 -G IN_W=3 -G MID_W=5 -G OUT_W=5 -G SHIFT=0 --top bqk_fft_stage {gate}/bqk_cdc_pkg.sv {gate}/bqk_fft_product.sv {gate}/bqk_fft_twiddle.sv {gate}/bqk_fft_butterfly.sv {gate}/bqk_fft_stage.sv
prep -flatten -top bqk_fft_stage
opt_clean

[strategy sat]
use sat
depth 2
