[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sync.sv hm_prot_balance.sv hm_prot.sv prot_inv5.sv --top prot_inv5
prep -top prot_inv5

[files]
../rtl/hm_assert.svh
../rtl/hm_pkg.sv
../rtl/hm_sync.sv
../rtl/hm_prot_balance.sv
../rtl/hm_prot.sv
prot_inv5.sv
