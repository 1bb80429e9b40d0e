// ============================================================================
// hsm_csr_bind.sv : checker bind of the register block
// ============================================================================

bind hsm_csr hsm_csr_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (apb.psel),
    .penable      (apb.penable),
    .pwrite       (apb.pwrite),
    .pready       (apb.pready),
    .pslverr      (apb.pslverr),
    .sess_req     (u_tables.sess_req_port),
    .sess_ack     (u_tables.sess_ack),
    .sess_write   (u_tables.sess_write_q),
    .sess_index   (sess_index_q),
    .instr_req    (u_tables.instr_req_q),
    .instr_ack    (instr_table.ack),
    .instr_write  (u_tables.instr_write_q),
    .instr_index  (instr_index_q),
    .kill_req     (kill_req_q),
    .kill_ack     (cfg.kill_ack),
    .seq_base_load(seq_base_load_q),
    .jrn_retry    (jrn_retry_q),
    .run          (run_q),
    .stopped      (stopped),
    .mir_mode     (mirror_mode_q),
    .mir_quiet    (mirror_quiet_q),
    .mir_interval (mirror_interval_q),
    .mir_idle     (mirror_idle_q),
    .mir_detach   (mirror_detach_q),
    .mir_failover (mirror_failover_q),
    .mir_started  (cfg.mir_started),
    .mir_in_flight(cfg.mir_in_flight)
);
