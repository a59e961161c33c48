+incdir+rtl
rtl/hm_dpc_pkg.sv
rtl/hm_dpc_reg_pkg.sv
rtl/hm_dpc_grant_select.sv
rtl/hm_dpc_grant.sv
dv/common/hm_tb_clock.sv
dv/dpc/unit/tb_dpc_grant/tb_dpc_grant.sv
