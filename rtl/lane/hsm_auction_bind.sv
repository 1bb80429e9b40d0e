// ============================================================================
// hsm_auction_bind.sv : checker bind of the auction search
// ============================================================================

bind hsm_auction hsm_auction_chk #(
    .QUAD_W       (QUAD_W),
    .LEVEL_TOTAL_W(LEVEL_TOTAL_W),
    .LEVEL_W      (hsm_pkg::LEVEL_W),
    .CUM_W        (CUM_W)
) u_auction_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .busy        (busy),
    .quad_valid  (quad_valid),
    .quad_side   (quad_side),
    .quad_index  (quad_index),
    .quad_total  (quad_total),
    .side_end    (side_end),
    .quad_ready  (quad_ready),
    .result_valid(result_valid),
    .crossed     (crossed),
    .price_level (price_level),
    .volume      (volume),
    .imbalance   (imbalance),
    .surplus_side(surplus_side),
    .final_step  (final_compare),
    .drained     (!(in_valid || pair_valid || part_valid || store_valid || split_valid ||
                    curve_valid || diff_valid || key_valid || u_select.pick1_valid ||
                    u_select.win1_valid || u_select.pick2_valid || u_select.win2_valid ||
                    u_select.pick3_valid || u_select.best_valid || u_select.merge_valid))
);
