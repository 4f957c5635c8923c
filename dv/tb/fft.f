rtl/bqk_cdc_pkg.sv
rtl/bqk_fft_product.sv
rtl/bqk_fft_twiddle.sv
rtl/bqk_fft_butterfly.sv
rtl/bqk_fft_stage.sv
rtl/bqk_fft.sv
