-f rtl/hsm_lib.f
dv/unit/lib/tb_count64.sv
