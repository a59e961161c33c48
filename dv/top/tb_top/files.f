+incdir+rtl
-f rtl/hm.f
+incdir+dv/common
+incdir+dv/model
+incdir+dv/top/tb_top
dv/common/hm_tb_pkg.sv
dv/common/hm_apb_if.sv
dv/models/hm_delay_line.sv
dv/model/hm_model_pkg.sv
dv/top/tb_top/tb_top.sv
