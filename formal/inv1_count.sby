[tasks]
prove
limits
cover

[options]
prove: mode prove
limits: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc scorr; pdr
limits: abc scorr; pdr
cover: smtbmc yices

[script]
prove: read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv1_count.sv --top inv1_count
limits: read_slang -DHM_SMALL -DSYNTHESIS -DINV1_KNOWN_LIMITS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv1_count.sv --top inv1_count
cover: read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv1_count.sv --top inv1_count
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
