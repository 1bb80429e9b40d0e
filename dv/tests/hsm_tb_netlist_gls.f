-f rtl/hsm_macros.f
rtl/pkg/hsm_pkg.sv
rtl/lib/hsm_ram_stats_pkg.sv
rtl/lib/hsm_hold_stats_pkg.sv
+incdir+dv/tb
dv/tb/hsm_tb_system_if.sv
dv/tb/hsm_tb_source_if.sv
dv/tb/hsm_tb_sink_if.sv
dv/tb/hsm_tb_axi_if.sv
dv/tb/hsm_tb_apb_if.sv
dv/tb/hsm_tb_pkg.sv
dv/tb/hsm_tb_top.sv
dv/tb/hsm_tb_netlist_top.sv
