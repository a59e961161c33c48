[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc scorr; pdr
cover: smtbmc yices

[script]
read_slang -DHM_DPC_SMALL -DSYNTHESIS hm_dpc_pkg.sv hm_dpc_reg_pkg.sv hm_dpc_sense.sv hm_dpc_droop.sv dpc_rule1_droop.sv --top dpc_rule1_droop
prep -top dpc_rule1_droop

[files]
../rtl/hm_assert.svh
../rtl/hm_dpc_pkg.sv
../rtl/hm_dpc_reg_pkg.sv
../rtl/hm_dpc_sense.sv
../rtl/hm_dpc_droop.sv
dpc_rule1_droop.sv
