[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS hm_dpc_pkg.sv hm_sync.sv hm_dpc_pstate.sv mutant.sv dpc_pstate_miter.sv --top dpc_pstate_miter
prep -top dpc_pstate_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_dpc_pkg.sv
hm_sync.sv
hm_dpc_pstate.sv
mutant.sv
dpc_pstate_miter.sv
