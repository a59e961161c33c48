[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang -DSYNTHESIS hm_pkg.sv hm_reg_pkg.sv hm_regs_shadow.sv hm_regs_events.sv hm_regs.sv mutant.sv regs_miter.sv --top regs_miter
prep -top regs_miter
flatten
select -assert-count 1 t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce t:$ff t:$dlatch t:$mem_v2
setundef -init -zero
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_reg_pkg.sv
hm_regs_shadow.sv
hm_regs_events.sv
hm_regs.sv
mutant.sv
regs_miter.sv
