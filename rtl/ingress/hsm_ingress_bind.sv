// ============================================================================
// hsm_ingress_bind.sv : checker bind of the ingress unit
// ============================================================================

bind hsm_ingress hsm_ingress_chk #(
    .PORT        (PORT),
    .FIFO_COUNT_W(FIFO_COUNT_W),
    .ACCEPT_LIMIT(ACCEPT_LIMIT),
    .CSR_ACK_MAX (CSR_WAIT_LIMIT + 4)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .tvalid        (tvalid),
    .tready        (tready),
    .fifo_count    (fifo_count),
    .fifo_in_ready (fifo_in_ready),
    .decode_valid  (decode_valid),
    .decode_raise  (decode_raise),
    .decode_type   (decode_msg.msg_type),
    .push_valid    (push_valid),
    .push_entry    (fifo_entry),
    .watermark     (watermark),
    .watermark_out (watermark_out),
    .head_valid    (head_valid),
    .head_key      (head.key_ts),
    .pop           (pop),
    .idle          (idle),
    .ram_ce        (ram_ce),
    .entry_read    (entry_read),
    .csr_grant     (csr_grant),
    .table_req     (table_req),
    .table_write   (table_write),
    .table_ack     (table_ack),
    .read_done     (window_read_done),
    .kill_req      (kill_request),
    .inject        (inject),
    .kill_ack      (kill_ack),
    .queued        (queued_accepted || queued_rejected || queued_throttled),
    .standby       (mirror.standby),
    .failover      (mirror.failover),
    .replay_valid  (mirror.replay_valid),
    .replay_port   (mirror.replay_port),
    .replay_key    (mirror.replay.key_ts),
    .replay_pending(replay_pending),
    .lift          (lift),
    .frontier_ts   (port.frontier_ts)
);
