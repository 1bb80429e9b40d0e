rtl/merger/hsm_out_merger_chk.sv
rtl/merger/hsm_out_merger_fifo_chk.sv
rtl/merger/hsm_out_merger_bind.sv
