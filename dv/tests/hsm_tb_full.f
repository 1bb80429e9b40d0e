-G NUM_LANES=4
-G LANE_INSTRUMENTS=256
-G LANE_SLOTS=32768
-f dv/tests/hsm_tb.f
