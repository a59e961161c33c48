[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DHM_DPC_SMALL -DSYNTHESIS hm_dpc_pkg.sv hm_dpc_grant_select.sv hm_dpc_grant.sv dpc_rule4_fairness.sv --top dpc_rule4_fairness
prep -top dpc_rule4_fairness

[files]
../rtl/hm_assert.svh
../rtl/hm_dpc_pkg.sv
../rtl/hm_dpc_grant_select.sv
../rtl/hm_dpc_grant.sv
dpc_rule4_fairness.sv
