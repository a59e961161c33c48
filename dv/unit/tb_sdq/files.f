+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_sdq.sv
dv/unit/tb_sdq/tb_sdq.sv
