rtl/lib/hsm_ram_stats_pkg.sv
rtl/lib/hsm_ram_sp_chk.sv
rtl/lib/hsm_ram_1r1w_chk.sv
rtl/lib/hsm_fifo_chk.sv
rtl/lib/hsm_lib_bind.sv
