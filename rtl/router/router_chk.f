rtl/router/hsm_router_chk.sv
rtl/router/hsm_router_bind.sv
