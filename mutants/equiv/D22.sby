[options]
mode prove

[engines]
# The AIG is rewritten ahead of the sweep, which brings the proof at 32
# engines from about eight minutes to under two.
abc dc2; scorr; pdr

[script]
read_slang -DSYNTHESIS hm_dpc_pkg.sv hm_dpc_grant_select.sv mutant.sv dpc_grant_select_miter.sv --top dpc_grant_select_miter
prep -top dpc_grant_select_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_dpc_pkg.sv
hm_dpc_grant_select.sv
mutant.sv
dpc_grant_select_miter.sv
