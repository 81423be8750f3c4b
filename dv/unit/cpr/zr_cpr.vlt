`verilator_config

// Let the testbench start the symbol count just below the carry into the high half
public_flat_rw -module "zr_cpr" -var "base_lo_q"
