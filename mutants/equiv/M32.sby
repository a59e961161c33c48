[options]
mode prove

[engines]
abc scorr -F 8; pdr

[script]
read_slang -DSYNTHESIS hm_pkg.sv hm_sense.sv hm_comp.sv mutant.sv M39_miter.sv M32_miter.sv --top m32_miter
prep -top m32_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_sense.sv
hm_comp.sv
mutant.sv
M39_miter.sv
M32_miter.sv
