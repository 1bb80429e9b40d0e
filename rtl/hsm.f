// Synthesizable design in compile order
-f rtl/hsm_lib.f
-f rtl/ingress/ingress.f
-f rtl/sequencer/sequencer.f
-f rtl/journal/journal.f
-f rtl/router/router.f
-f rtl/lane/lane.f
-f rtl/merger/merger.f
-f rtl/mirror/mirror.f
-f rtl/csr/csr.f
rtl/top/hsm_top.sv
