-f dv/tests/hsm_tb.f
--two-state=random:7
--two-state-module hsm_top
