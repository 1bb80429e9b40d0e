rtl/sequencer/hsm_sequencer_chk.sv
rtl/sequencer/hsm_sequencer_bind.sv
