-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
rtl/lane/hsm_lane_pkg.sv
rtl/lane/hsm_store_if.sv
rtl/lane/hsm_ladder_if.sv
rtl/lane/hsm_sweep_if.sv
rtl/lane/hsm_implied_if.sv
rtl/lane/hsm_lane_find.sv
rtl/lane/hsm_lane_bank.sv
rtl/lane/hsm_free_queue.sv
rtl/lane/hsm_order_store.sv
rtl/lane/hsm_price_ladder.sv
rtl/lane/hsm_sweep_fok.sv
rtl/lane/hsm_sweep_fok_check.sv
rtl/lane/hsm_sweep_implied_port.sv
rtl/lane/hsm_sweep_implied_held.sv
rtl/lane/hsm_sweep_implied_heads.sv
rtl/lane/hsm_sweep_implied.sv
rtl/lane/hsm_sweep_hand_off.sv
rtl/lane/hsm_sweep.sv
rtl/lane/hsm_lane_bank_chk.sv
rtl/lane/hsm_free_queue_chk.sv
rtl/lane/hsm_order_store_chk.sv
rtl/lane/hsm_sweep_chk.sv
+incdir+dv/unit/sweep
rtl/lane/hsm_order_store_bind.sv
rtl/lane/hsm_sweep_bind.sv
dv/unit/sweep/tb_sweep_implied.sv
