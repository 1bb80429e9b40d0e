-f rtl/hsm_lib.f
-f rtl/merger/merger.f
dv/unit/merger/tb_merger_count.sv
