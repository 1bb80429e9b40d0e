rtl/ingress/hsm_ingress.sv
