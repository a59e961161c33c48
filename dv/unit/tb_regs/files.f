+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_reg_pkg.sv
rtl/hm_reset_sync.sv
rtl/hm_regs_shadow.sv
rtl/hm_regs_events.sv
rtl/hm_regs.sv
dv/unit/tb_regs/tb_regs.sv
