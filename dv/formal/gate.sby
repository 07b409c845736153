[tasks]
ci

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top anf_formal_gate anf_pkg.sv anf_ldpc_pkg.sv anf_crc_pkg.sv anf_ram_1r1w.sv anf_fifo.sv anf_formal_stage_crc.sv anf_stage_outbuf.sv anf_formal_gate.sv
prep -top anf_formal_gate

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_ldpc_pkg.sv
../../rtl/anf_crc_pkg.sv
../../rtl/anf_ram_1r1w.sv
../../rtl/anf_fifo.sv
anf_formal_stage_crc.sv
../../rtl/anf_stage_outbuf.sv
anf_formal_gate.sv
