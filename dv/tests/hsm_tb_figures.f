-f dv/tests/hsm_tb.f
dv/tb/hsm_tb_lane_probe.sv
