+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_sense.sv
dv/unit/tb_sense/tb_sense.sv
dv/common/hm_tb_timebase.sv
dv/common/hm_tb_clock.sv
