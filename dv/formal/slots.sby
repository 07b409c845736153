[tasks]
ci

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top anf_formal_slots anf_pkg.sv anf_fifo.sv anf_stage_slots.sv anf_formal_slots.sv
prep -top anf_formal_slots

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_fifo.sv
../../rtl/anf_stage_slots.sv
anf_formal_slots.sv
