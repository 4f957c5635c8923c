`verilator_config

// The FFE and LMS tests force the NCO outputs through VPI, which Verilator
// honours only on nets marked forceable.
forceable -module "bqk_nco" -var "o_valid"
forceable -module "bqk_nco" -var "o_i"
forceable -module "bqk_nco" -var "o_q"
