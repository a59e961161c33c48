[options]
mode prove

[engines]
abc scorr -F 4; pdr

[script]
read_slang -DSYNTHESIS hm_pkg.sv hm_prot_balance.sv mutant.sv M23_miter.sv --top m23_miter
prep -top m23_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_prot_balance.sv
mutant.sv
M23_miter.sv
