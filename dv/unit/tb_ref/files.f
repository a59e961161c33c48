+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_ref.sv
dv/unit/tb_ref/tb_ref.sv
dv/common/hm_tb_timebase.sv
dv/common/hm_tb_clock.sv
