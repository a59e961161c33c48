+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_sync.sv
rtl/hm_prot_balance.sv
rtl/hm_prot.sv
dv/unit/tb_prot/tb_prot.sv
dv/common/hm_tb_timebase.sv
dv/common/hm_tb_clock.sv
