-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
rtl/mirror/hsm_mirror.sv
rtl/mirror/hsm_mirror_chk.sv
rtl/mirror/hsm_mirror_bind.sv
dv/unit/mirror/tb_mirror.sv
