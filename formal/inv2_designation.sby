[tasks]
prove
rotations
cover

[options]
prove: mode prove
rotations: mode bmc
# A rotation lasts a period, 16 cycles at this size. The depth holds two whole rotations of
# every phase after its first window start and a change of the phase count at cycle 32.
rotations: depth 52
cover: mode cover
cover: depth 40

[engines]
prove: abc scorr; pdr
rotations: abc scorr; dc2; bmc3
cover: smtbmc yices

[script]
prove: read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv2_designation.sv --top inv2_designation
rotations: read_slang -DHM_SMALL -DSYNTHESIS -DROTATIONS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv2_designation.sv --top inv2_designation
cover: read_slang -DHM_SMALL -DSYNTHESIS hm_pkg.sv hm_sdq.sv hm_lsb.sv hm_mpm_select.sv hm_mpm.sv mod_env.sv inv2_designation.sv --top inv2_designation
prep -top inv2_designation

[files]
../rtl/hm_assert.svh
../rtl/hm_pkg.sv
../rtl/hm_sdq.sv
../rtl/hm_lsb.sv
../rtl/hm_mpm_select.sv
../rtl/hm_mpm.sv
mod_env.sv
inv2_designation.sv
