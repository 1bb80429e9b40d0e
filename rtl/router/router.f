rtl/router/hsm_router_walk.sv
rtl/router/hsm_router_plan.sv
rtl/router/hsm_router_band.sv
rtl/router/hsm_router_look.sv
rtl/router/hsm_router_table.sv
rtl/router/hsm_router.sv
