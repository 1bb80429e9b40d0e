// Hot-standby mirror
rtl/mirror/hsm_mirror.sv
rtl/mirror/hsm_mirror_digest_crc.sv
rtl/mirror/hsm_mirror_digest_channel.sv
rtl/mirror/hsm_mirror_digest_compare.sv
rtl/mirror/hsm_mirror_digest.sv
