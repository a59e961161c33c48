+incdir+rtl
-f rtl/hm.f
+incdir+dv/top/tb_plant
dv/models/hm_rand_pkg.sv
dv/models/hm_loop_model_pkg.sv
dv/models/hm_delay_line.sv
dv/models/hm_power_stage.sv
dv/models/hm_plant.sv
dv/models/hm_vadc_model.sv
dv/models/hm_iadc_model.sv
dv/top/tb_plant/tb_plant.sv
