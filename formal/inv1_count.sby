[tasks]
limits
cover

[options]
limits: mode bmc
limits: depth 52
cover: mode cover
cover: depth 40

[engines]
limits: abc scorr; dc2; bmc3
cover: smtbmc yices

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv1_count.sv --top inv1_count
prep -top inv1_count

[files]
../rtl/hm_assert.svh
../rtl/hm_pkg.sv
../rtl/hm_sdq.sv
../rtl/hm_lsb.sv
../rtl/hm_mpm_select.sv
../rtl/hm_mpm.sv
mod_env.sv
inv1_count.sv
