[tasks]
prove
cover

[options]
# Unbounded: the harness states the facts that make rule 5 inductive, so one
# step of induction proves them all together.
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS hm_dpc_pkg.sv hm_sync.sv hm_dpc_pstate.sv dpc_rule5_vf.sv --top dpc_rule5_vf
prep -top dpc_rule5_vf

[files]
../rtl/hm_assert.svh
../rtl/hm_dpc_pkg.sv
../rtl/hm_sync.sv
../rtl/hm_dpc_pstate.sv
dpc_rule5_vf.sv
