[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS hm_pkg.sv hm_mpm_select.sv hm_mpm.sv mutant.sv mpm_miter.sv --top mpm_miter
prep -top mpm_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_mpm_select.sv
hm_mpm.sv
mutant.sv
mpm_miter.sv
