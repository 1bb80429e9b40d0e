-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
rtl/ingress/hsm_ingress_throttle.sv
dv/unit/ingress/tb_throttle.sv
