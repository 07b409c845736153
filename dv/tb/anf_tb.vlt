`verilator_config

// Testbench signals that Python reads through VPI
public_flat_rd -module "anf_tb" -var "*"
public_flat_rd -module "anf_tb_phy" -var "*"
public_flat_rd -module "anf_tb_axi_mem" -var "storage"
public_flat_rd -module "anf_tb_axi_mem" -var "read_beats"
public_flat_rd -module "anf_tb_axi_mem" -var "read_bursts"
public_flat_rd -module "anf_tb_axi_mem" -var "write_bursts"

// Signals that Python writes. Keep this list short, because Verilator evaluates
// the logic behind a writable signal on every half cycle.
public_flat_rw -module "anf_tb" -var "clk"
public_flat_rw -module "anf_tb" -var "rst_n"
public_flat_rw -module "anf_tb" -var "tb_rst_n"
public_flat_rw -module "anf_tb" -var "s_apb_*"
public_flat_rw -module "anf_tb" -var "cfg_*"
public_flat_rw -module "anf_tb" -var "push_*"
public_flat_rw -module "anf_tb" -var "*_mem_pause"
public_flat_rw -module "anf_tb_phy" -var "cfg_*"
public_flat_rw -module "anf_tb_phy" -var "ctl_*"
public_flat_rw -module "anf_tb_phy" -var "load_*"

// Retry timer of the stripe rebuild, held at zero by test_rebuild_open_stripe_closes
public_flat_rw -module "anf_recov_rebuild_start" -var "retry_timer"
