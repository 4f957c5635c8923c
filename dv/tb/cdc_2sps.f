-f rtl/bqk_2sps.f
dv/formal/bqk_cdc_tag_check.sv
dv/formal/bqk_cdc_tag_link_check.sv
dv/formal/bqk_cdc_tag_keep_check.sv
dv/formal/bqk_cdc_tag_coef_check.sv
dv/tb/bqk_cdc_tag_bind.sv
