// Hot-standby mirror
rtl/mirror/hsm_mirror.sv
rtl/mirror/hsm_mirror_digest.sv
