[tasks]
ci

[options]
mode bmc
depth 5

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top anf_formal_cas anf_pkg.sv anf_map_set.sv anf_formal_cas.sv
prep -top anf_formal_cas

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_map_set.sv
anf_formal_cas.sv
