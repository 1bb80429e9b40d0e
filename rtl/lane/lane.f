rtl/lane/hsm_lane_pkg.sv
rtl/lane/hsm_store_if.sv
rtl/lane/hsm_ladder_if.sv
rtl/lane/hsm_sweep_if.sv
rtl/lane/hsm_cancel_if.sv
rtl/lane/hsm_uncross_if.sv
rtl/lane/hsm_implied_if.sv
rtl/lane/hsm_lane_find.sv
rtl/lane/hsm_lane_bank.sv
rtl/lane/hsm_free_queue.sv
rtl/lane/hsm_order_store.sv
rtl/lane/hsm_price_ladder.sv
rtl/lane/hsm_implied_config.sv
rtl/lane/hsm_implied_look.sv
rtl/lane/hsm_implied_pick.sv
rtl/lane/hsm_implied_tops.sv
rtl/lane/hsm_implied_sides.sv
rtl/lane/hsm_implied.sv
rtl/lane/hsm_sweep_fok.sv
rtl/lane/hsm_sweep_fok_check.sv
rtl/lane/hsm_sweep_implied_port.sv
rtl/lane/hsm_sweep_implied_held.sv
rtl/lane/hsm_sweep_implied_heads.sv
rtl/lane/hsm_sweep_implied.sv
rtl/lane/hsm_sweep_hand_off.sv
rtl/lane/hsm_sweep.sv
rtl/lane/hsm_cancel.sv
rtl/lane/hsm_auction_select.sv
rtl/lane/hsm_auction.sv
rtl/lane/hsm_uncross_pkg.sv
rtl/lane/hsm_uncross_gather.sv
rtl/lane/hsm_uncross_engine.sv
rtl/lane/hsm_uncross.sv
rtl/lane/hsm_lane_book_mux.sv
rtl/lane/hsm_matcher_aggressor.sv
rtl/lane/hsm_matcher_command.sv
rtl/lane/hsm_matcher.sv
rtl/lane/hsm_lane.sv
