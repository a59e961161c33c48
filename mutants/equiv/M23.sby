[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_prot_balance.sv mutant.sv M23_miter.sv --top m23_miter
prep -top m23_miter
flatten
check -assert

[files]
hm_assert.svh
hm_pkg.sv
hm_prot_balance.sv
mutant.sv
M23_miter.sv
