-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/lane/lane.f
-f rtl/lane/lane_chk.f
+incdir+dv/unit/lane
dv/unit/lane/tb_lane_model_pkg.sv
dv/unit/lane/tb_lane.sv
