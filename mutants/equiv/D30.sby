[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS hm_dpc_pkg.sv hm_dpc_limit.sv mutant.sv dpc_limit_miter.sv --top dpc_limit_miter
prep -top dpc_limit_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_dpc_pkg.sv
hm_dpc_limit.sv
mutant.sv
dpc_limit_miter.sv
