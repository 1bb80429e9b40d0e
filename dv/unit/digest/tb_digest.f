-f rtl/hsm_lib.f
-f rtl/hsm_lib_chk.f
rtl/mirror/hsm_mirror_digest_crc.sv
rtl/mirror/hsm_mirror_digest_channel.sv
rtl/mirror/hsm_mirror_digest_compare.sv
rtl/mirror/hsm_mirror_digest.sv
rtl/mirror/hsm_mirror_digest_chk.sv
rtl/mirror/hsm_mirror_digest_bind.sv
dv/unit/digest/tb_digest.sv
