+incdir+rtl
rtl/hm_dpc_pkg.sv
rtl/hm_dpc_reg_pkg.sv
rtl/hm_sync.sv
rtl/hm_reset_sync.sv
rtl/hm_dpc_sense.sv
rtl/hm_dpc_droop.sv
rtl/hm_dpc_grant_select.sv
rtl/hm_dpc_grant.sv
rtl/hm_dpc_energy.sv
rtl/hm_dpc_limit.sv
rtl/hm_dpc_pstate.sv
rtl/hm_dpc_regs_shadow.sv
rtl/hm_dpc_regs.sv
rtl/hm_dpc_top.sv
