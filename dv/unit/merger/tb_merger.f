-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/merger/merger.f
-f rtl/merger/merger_chk.f
dv/unit/merger/tb_merger_pkg.sv
dv/unit/merger/tb_merger.sv
