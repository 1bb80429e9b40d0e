// Bound checkers, simulation and lint only
-f rtl/hsm_lib_chk.f
-f rtl/ingress/ingress_chk.f
-f rtl/sequencer/sequencer_chk.f
-f rtl/journal/journal_chk.f
-f rtl/router/router_chk.f
-f rtl/lane/lane_chk.f
-f rtl/merger/merger_chk.f
-f rtl/mirror/mirror_chk.f
-f rtl/csr/csr_chk.f
rtl/lib/hsm_hold_chk.sv
rtl/lib/hsm_hold_stats_pkg.sv
rtl/lib/hsm_idle_chk.sv
rtl/top/hsm_hold_bind.sv
