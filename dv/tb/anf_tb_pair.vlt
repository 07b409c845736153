`verilator_config

// Ports of the two-instance top that Python drives and reads through VPI
public_flat_rw -module "anf_tb_pair" -var "*"
