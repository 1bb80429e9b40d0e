-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/sequencer/sequencer.f
-f rtl/sequencer/sequencer_chk.f
dv/unit/sequencer/tb_sequencer.sv
