rtl/ingress/hsm_ingress_throttle.sv
rtl/ingress/hsm_ingress_replay.sv
rtl/ingress/hsm_ingress.sv
