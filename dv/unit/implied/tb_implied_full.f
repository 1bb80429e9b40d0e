-f dv/unit/implied/tb_implied.f
dv/unit/implied/tb_implied_full.sv
