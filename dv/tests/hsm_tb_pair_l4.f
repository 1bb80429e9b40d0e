-f dv/tests/hsm_tb_pair.f
-G NUM_LANES=4
