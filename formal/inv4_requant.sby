[tasks]
bmc
cover

[options]
# PDR does not converge on this proof in CI time. The depth reaches every pair of phase counts
# and period parities at a period start with both windows around it judged and reported.
bmc: mode bmc
bmc: depth 52
cover: mode cover
cover: depth 40

[engines]
bmc: abc scorr; dc2; bmc3
cover: smtbmc yices

[script]
read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv4_requant.sv --top inv4_requant
prep -top inv4_requant

[files]
../rtl/hm_assert.svh
../rtl/hm_pkg.sv
../rtl/hm_sdq.sv
../rtl/hm_lsb.sv
../rtl/hm_mpm_select.sv
../rtl/hm_mpm.sv
mod_env.sv
inv4_requant.sv
