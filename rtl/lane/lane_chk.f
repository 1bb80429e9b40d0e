rtl/lane/hsm_lane_chk.sv
rtl/lane/hsm_uncross_chk.sv
rtl/lane/hsm_auction_chk.sv
rtl/lane/hsm_lane_bank_chk.sv
rtl/lane/hsm_free_queue_chk.sv
rtl/lane/hsm_order_store_chk.sv
rtl/lane/hsm_implied_chk.sv
rtl/lane/hsm_implied_pick_ref.sv
rtl/lane/hsm_implied_pick_chk.sv
rtl/lane/hsm_lane_bind.sv
rtl/lane/hsm_order_store_bind.sv
rtl/lane/hsm_auction_bind.sv
rtl/lane/hsm_implied_bind.sv
rtl/lane/hsm_sweep_chk.sv
rtl/lane/hsm_sweep_bind.sv
