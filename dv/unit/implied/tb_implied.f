-f rtl/hsm_lib.f
-f rtl/hsm_lib_chk.f
rtl/lane/hsm_lane_pkg.sv
rtl/lane/hsm_ladder_if.sv
rtl/lane/hsm_implied_if.sv
rtl/lane/hsm_lane_find.sv
rtl/lane/hsm_implied_config.sv
rtl/lane/hsm_implied_look.sv
rtl/lane/hsm_implied_pick.sv
rtl/lane/hsm_implied_tops.sv
rtl/lane/hsm_implied_sides.sv
rtl/lane/hsm_implied.sv
rtl/lane/hsm_implied_chk.sv
rtl/lane/hsm_implied_pick_ref.sv
rtl/lane/hsm_implied_pick_chk.sv
rtl/lane/hsm_implied_bind.sv
dv/unit/implied/tb_implied.sv
