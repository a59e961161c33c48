+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_sdq.sv
rtl/hm_lsb.sv
rtl/hm_mpm_select.sv
rtl/hm_mpm.sv
dv/unit/tb_mod/tb_mod.sv
