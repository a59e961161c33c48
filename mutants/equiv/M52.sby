[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS hm_pkg.sv hm_lsb.sv mutant.sv lsb_miter.sv --top lsb_miter
prep -top lsb_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_lsb.sv
mutant.sv
lsb_miter.sv
