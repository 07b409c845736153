[tasks]
ci

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top anf_formal_age anf_pkg.sv anf_dsched_pkg.sv anf_ram_1r1w.sv anf_dsched_queues.sv anf_formal_age.sv
prep -top anf_formal_age

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_dsched_pkg.sv
../../rtl/anf_ram_1r1w.sv
../../rtl/anf_dsched_queues.sv
anf_formal_age.sv
