`verilator_config

// Ports that Python drives when anf_tb_phy is the top level
public_flat_rw -module "anf_tb_phy" -var "clk"
public_flat_rw -module "anf_tb_phy" -var "tb_rst_n"
public_flat_rw -module "anf_tb_phy" -var "dut_rst_n"
public_flat_rw -module "anf_tb_phy" -var "cycle"
public_flat_rw -module "anf_tb_phy" -var "phy_tx*"
