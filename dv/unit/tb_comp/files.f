+incdir+rtl
rtl/hm_pkg.sv
rtl/hm_comp.sv
dv/unit/tb_comp/tb_comp.sv
