+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_reg_pkg.sv
rtl/hm_sync.sv
rtl/hm_reset_sync.sv
rtl/hm_sense.sv
rtl/hm_ref.sv
rtl/hm_comp.sv
rtl/hm_sdq.sv
rtl/hm_mpm_select.sv
rtl/hm_mpm.sv
rtl/hm_lsb.sv
rtl/hm_prot_balance.sv
rtl/hm_prot.sv
rtl/hm_regs_shadow.sv
rtl/hm_regs_events.sv
rtl/hm_regs.sv
rtl/hm_top.sv
