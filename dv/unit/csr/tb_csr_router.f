-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/csr/csr.f
-f rtl/csr/csr_chk.f
-f rtl/router/router.f
-f rtl/router/router_chk.f
dv/unit/csr/tb_csr_router.sv
