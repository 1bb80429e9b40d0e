-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/ingress/ingress.f
-f rtl/ingress/ingress_chk.f
dv/unit/ingress/ingress_tb_if.sv
dv/unit/ingress/ingress_tb_pkg.sv
dv/unit/ingress/tb_ingress.sv
