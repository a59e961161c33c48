[tasks]
bmc
cover

[options]
# PDR does not converge on this proof in CI time, so it is bounded at two periods plus the
# pipeline.
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm.sv mod_env.sv inv4_requant.sv --top inv4_requant
prep -top inv4_requant

[files]
../rtl/hm_assert.svh
../rtl/hm_pkg.sv
../rtl/hm_sdq.sv
../rtl/hm_lsb.sv
../rtl/hm_mpm.sv
mod_env.sv
inv4_requant.sv
