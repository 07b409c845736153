`verilator_config

// Testbench signals that Python reads and writes through VPI
public_flat_rw -module "anf_tb" -var "*"
public_flat_rw -module "anf_tb_phy" -var "*"
