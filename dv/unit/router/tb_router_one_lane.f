-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/router/router.f
-f rtl/router/router_chk.f
dv/unit/router/tb_router.sv
dv/unit/router/tb_router_one_lane.sv
