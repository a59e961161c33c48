[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_lsb.sv mutant.sv lsb_miter.sv --top lsb_miter
prep -top lsb_miter
flatten
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_lsb.sv
mutant.sv
lsb_miter.sv
