// Mirror checkers
rtl/mirror/hsm_mirror_digest_chk.sv
rtl/mirror/hsm_mirror_digest_bind.sv
rtl/mirror/hsm_mirror_chk.sv
rtl/mirror/hsm_mirror_bind.sv
