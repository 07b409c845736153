`verilator_config

// Testbench ports that Python drives and reads
public_flat_rw -module "anf_bf_tb" -var "*"

// Decoder signals that the unit tests sample for load and preemption figures
public_flat_rd -module "anf_bf_pool" -var "do_preempt"
public_flat_rd -module "anf_bf_dec" -var "decoding"
