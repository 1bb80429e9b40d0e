rtl/merger/hsm_out_merger_fifo.sv
rtl/merger/hsm_out_merger_gate.sv
rtl/merger/hsm_out_merger_finish.sv
rtl/merger/hsm_out_merger.sv
