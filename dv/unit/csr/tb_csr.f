-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/csr/csr.f
-f rtl/csr/csr_chk.f
rtl/lib/hsm_hold_chk.sv
rtl/lib/hsm_hold_stats_pkg.sv
rtl/lib/hsm_idle_chk.sv
rtl/top/hsm_hold_bind.sv
dv/unit/csr/tb_csr.sv
