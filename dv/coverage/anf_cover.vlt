`verilator_config

// Files left out of the coverage build, each listed with its reason in exclusions.tsv
coverage_off -file "*/anf_ldpc_pkg.sv"
coverage_off -file "*/dv/tb/anf_tb.sv"
coverage_off -file "*/dv/tb/anf_tb_axi_mem.sv"
coverage_off -file "*/dv/tb/anf_tb_inject.sv"
coverage_off -file "*/dv/tb/anf_tb_pair.sv"
coverage_off -file "*/dv/tb/anf_tb_phy.sv"
coverage_off -file "*/dv/tb/anf_tb_phy_meter.sv"
coverage_off -file "*/dv/tb/anf_tb_props.sv"
coverage_off -file "*/dv/tb/anf_tb_stall.sv"
coverage_off -file "*/dv/tb/anf_tb_stub.sv"
coverage_off -file "*/dv/unit/*"
