`verilator_config

// Generated constant tables, with no branches to cover
coverage_off -file "*/anf_ldpc_pkg.sv"

// Testbench code, apart from the plan's cover points in anf_tb_cover.sv
coverage_off -file "*/dv/tb/anf_tb.sv"
coverage_off -file "*/dv/tb/anf_tb_axi_mem.sv"
coverage_off -file "*/dv/tb/anf_tb_pair.sv"
coverage_off -file "*/dv/tb/anf_tb_phy.sv"
coverage_off -file "*/dv/tb/anf_tb_stall.sv"
coverage_off -file "*/dv/tb/anf_tb_stub.sv"
coverage_off -file "*/dv/unit/*"
