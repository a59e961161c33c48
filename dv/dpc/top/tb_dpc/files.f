+incdir+rtl
-f rtl/hm_dpc.f
+incdir+dv/common
+incdir+dv/dpc/model
+incdir+dv/dpc/top/tb_dpc
dv/common/hm_tb_pkg.sv
dv/common/hm_apb_if.sv
dv/dpc/models/hm_dpc_engines.sv
dv/dpc/models/hm_dpc_pdn.sv
dv/dpc/models/hm_dpc_sensors.sv
dv/dpc/models/hm_dpc_pll.sv
dv/dpc/model/hm_dpc_model_pkg.sv
dv/dpc/top/tb_dpc/tb_dpc.sv
