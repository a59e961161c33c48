[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_mpm_select.sv hm_mpm.sv mutant.sv mpm_miter.sv --top mpm_miter
prep -top mpm_miter
flatten
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_mpm_select.sv
hm_mpm.sv
mutant.sv
mpm_miter.sv
