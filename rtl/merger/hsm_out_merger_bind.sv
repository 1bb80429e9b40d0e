// ============================================================================
// hsm_out_merger_bind.sv : checker binds of the output merger
// ============================================================================

bind hsm_out_merger hsm_out_merger_chk #(
    .NUM_LANES(NUM_LANES)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_base_load (cfg.seq_base_load),
    .report_valid  (report_valid),
    .report_ready  (report_ready),
    .report_data   (report_out_data),
    .md_valid      (md_valid),
    .md_ready      (md_ready),
    .md_data       (md_out_data),
    .entry_load    (entry_load),
    .order_head    (load_entry),
    .entry_valid   (entry_valid),
    .entry_pending (entry_pending),
    .drain_select  (drain_select),
    .entry_finish  (entry_finish),
    .take          (take),
    .take_evt      (take_evt),
    .take_second   (take_second),
    .next_evt      (next_evt),
    .head_pop      (head_pop),
    .second_pop    (second_pop),
    .source_push   (source_push),
    .source_in     (source_in),
    .entry_seq     (entry_seq),
    .gate          (mirror.gate),
    .taken_seq     (mirror.taken_seq),
    .finished_valid(mirror.finished_valid),
    .finished_seq  (mirror.finished_seq),
    .finish_idle   (finish_idle)
);

bind hsm_out_merger_fifo hsm_out_merger_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_first  (push_first),
    .push_second (push_second),
    .valid_first (valid_first),
    .valid_second(valid_second),
    .pop_first   (pop_first),
    .pop_second  (pop_second),
    .out_first   (out_first),
    .count       (count)
);
