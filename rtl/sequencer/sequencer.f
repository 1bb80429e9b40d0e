rtl/sequencer/hsm_seq_horizon.sv
rtl/sequencer/hsm_sequencer.sv
