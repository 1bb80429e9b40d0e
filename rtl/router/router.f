rtl/router/hsm_router_walk.sv
rtl/router/hsm_router.sv
