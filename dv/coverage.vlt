`verilator_config

// The FFE and LMS tests force the NCO outputs through VPI, which Verilator
// honours only on nets marked forceable.
forceable -module "bqk_nco" -var "o_valid"
forceable -module "bqk_nco" -var "o_i"
forceable -module "bqk_nco" -var "o_q"

// TESTBENCH PROBES
// The testbench reads unit ports and a few registers inside the top, so
// every unit is public except the compensator's FFTs and bin products and the
// kernel's forward path. Made public, the FFTs' many small signals took the
// C++ of a compensated model from 126 MB to 312 MB. The ports of the FFT and
// of the forward path stay public for their unit suites.
public_flat_rw -module "bqk_fft" -var "i_*"
public_flat_rw -module "bqk_fft" -var "o_*"
public_flat_rw -module "bqk_volterra" -var "i_*"
public_flat_rw -module "bqk_volterra" -var "o_*"
public_flat_rw -module "bqk_a*" -var "*"
public_flat_rw -module "bqk_ca*" -var "*"
public_flat_rw -module "bqk_cdc" -var "*"
public_flat_rw -module "bqk_cdc_bank" -var "*"
public_flat_rw -module "bqk_cp*" -var "*"
public_flat_rw -module "bqk_d*" -var "*"
public_flat_rw -module "bqk_e*" -var "*"
public_flat_rw -module "bqk_ffe*" -var "*"
public_flat_rw -module "bqk_fi*" -var "*"
public_flat_rw -module "bqk_h*" -var "*"
public_flat_rw -module "bqk_i*" -var "*"
public_flat_rw -module "bqk_l*" -var "*"
public_flat_rw -module "bqk_m*" -var "*"
public_flat_rw -module "bqk_n*" -var "*"
public_flat_rw -module "bqk_o*" -var "*"
public_flat_rw -module "bqk_r*" -var "*"
public_flat_rw -module "bqk_s*" -var "*"
public_flat_rw -module "bqk_t*" -var "*"
