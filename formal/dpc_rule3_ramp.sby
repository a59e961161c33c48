[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DHM_DPC_SMALL -DSYNTHESIS hm_dpc_pkg.sv hm_dpc_grant_select.sv hm_dpc_grant.sv dpc_rule3_ramp.sv --top dpc_rule3_ramp
prep -top dpc_rule3_ramp

[files]
../rtl/hm_assert.svh
../rtl/hm_dpc_pkg.sv
../rtl/hm_dpc_grant_select.sv
../rtl/hm_dpc_grant.sv
dpc_rule3_ramp.sv
