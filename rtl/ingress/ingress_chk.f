rtl/ingress/hsm_ingress_chk.sv
rtl/ingress/hsm_ingress_bind.sv
