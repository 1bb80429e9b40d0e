rtl/merger/hsm_out_merger_fifo.sv
rtl/merger/hsm_out_merger.sv
