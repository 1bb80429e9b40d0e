-f rtl/hsm_macros.f
-f rtl/hsm.f
-f rtl/hsm_chk.f
+incdir+dv/tb
dv/tb/hsm_tb_system_if.sv
dv/tb/hsm_tb_source_if.sv
dv/tb/hsm_tb_sink_if.sv
dv/tb/hsm_tb_axi_if.sv
dv/tb/hsm_tb_apb_if.sv
dv/tb/hsm_tb_pair_link_if.sv
dv/tb/hsm_tb_pkg.sv
dv/tb/hsm_tb_pair_pkg.sv
dv/tb/hsm_tb_pair_top.sv
