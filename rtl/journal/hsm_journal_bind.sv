// ============================================================================
// hsm_journal_bind.sv : checker bind of the journal writer
// ============================================================================

bind hsm_journal hsm_journal_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fire         (in.fire),
    .journal_ready(in.journal_ready),
    .awid         (axi.awid),
    .awaddr       (axi.awaddr),
    .awlen        (axi.awlen),
    .awsize       (axi.awsize),
    .awburst      (axi.awburst),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .wdata        (axi.wdata),
    .wstrb        (axi.wstrb),
    .wlast        (axi.wlast),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .bresp_error  (axi.bresp[1]),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .committed    (cfg.jrn_committed),
    .failed       (cfg.jrn_failed),
    .error        (cfg.jrn_error),
    .aw_new       (u_bursts.aw_load && !u_bursts.retry_any),
    .form         (form),
    .form_len     (form_len),
    .formed       (formed),
    .pending      (pending),
    .group_left   (group_left),
    .group_full   (group_full),
    .consumer     (cfg.jrn_consumer),
    .ring_records (ring_records)
);
