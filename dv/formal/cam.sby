[tasks]
ci

[options]
mode bmc
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top anf_formal_cam anf_pkg.sv anf_cmdq_cam.sv anf_formal_cam.sv
prep -top anf_formal_cam

[files]
../../rtl/anf_pkg.sv
../../rtl/anf_cmdq_cam.sv
anf_formal_cam.sv
