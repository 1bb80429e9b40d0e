-f dv/tests/hsm_tb.f
-G NUM_LANES=4
