-f dv/tests/hsm_tb_l4.f
rtl/top/hsm_hold_open_bind.sv
