[tasks]
ci
deep

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
ci: read_slang -DSYNTHESIS -DFORMAL --top anf_formal_commit anf_pkg.sv anf_ram_1r1w.sv anf_cmdq_ramq.sv anf_fifo.sv anf_cmdq_commit.sv anf_formal_commit.sv
deep: read_slang -G SLOTS=8 -DSYNTHESIS -DFORMAL --top anf_formal_commit anf_pkg.sv anf_ram_1r1w.sv anf_cmdq_ramq.sv anf_fifo.sv anf_cmdq_commit.sv anf_formal_commit.sv
prep -top anf_formal_commit

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_ram_1r1w.sv
../../rtl/anf_cmdq_ramq.sv
../../rtl/anf_fifo.sv
../../rtl/anf_cmdq_commit.sv
anf_formal_commit.sv
