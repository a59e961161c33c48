+incdir+rtl
rtl/hm_dpc_pkg.sv
rtl/hm_sync.sv
rtl/hm_dpc_pstate.sv
dv/common/hm_tb_clock.sv
dv/dpc/unit/tb_dpc_pstate/tb_dpc_pstate.sv
