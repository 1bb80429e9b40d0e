// ============================================================================
// hsm_router_bind.sv : checker bind of the router
// ============================================================================

bind hsm_router hsm_router_chk #(
    .NUM_LANES(NUM_LANES)
) u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_fire            (in.fire),
    .in_seq             (in.data.seq),
    .order_load         (load_order),
    .order_next         (order_next),
    .order_valid        (order_valid_q),
    .order_ready        (order.ready),
    .order_entry        (order_entry_q),
    .direct_valid       (direct_valid_q),
    .direct_ready       (direct.ready),
    .direct_event       (direct_event_q),
    .lane_valid         (lane_valid_q),
    .lane_ready         (lane_ready),
    .lane_cmd           (lane_cmd_q),
    .item_load          (load_direct || load_lane),
    .item_seq           (issue_msg.seq),
    .item_source        (load_direct ? '0 : {1'b0, load_lane_index} + 1'b1),
    .item_last          (load_direct ? next_event.last : next_cmd.last),
    .walk_index         (walk_index),
    .walk_ahead         (walk_ahead),
    .table_req          (instr_table.req),
    .table_ack          (instr_table.ack),
    .table_command_write(instr_table.write),
    .table_write        ((table_ram_access && !table_grant) || flag_write),
    .relation_write     (cfg_relation_q),
    .pipeline_busy      (read_valid || band_valid || issue_valid),
    .router_idle        (cfg.router_idle)
);
