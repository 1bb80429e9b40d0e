// ============================================================================
// hsm_lib_bind.sv : checker binds of RAM and FIFO wrappers
// ============================================================================

bind hsm_ram_sp hsm_ram_sp_chk #(
    .SLICES(SLICES)
) u_chk (
    .clk(clk),
    .ce (ce),
    .we (we)
);

bind hsm_ram_1r1w hsm_ram_1r1w_chk #(
    .ADDR_W(ADDR_W)
) u_chk (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);

bind hsm_fifo_flop hsm_fifo_chk #(
    .WIDTH   (WIDTH),
    .CAPACITY(DEPTH),
    .COUNT_W (COUNT_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind hsm_fifo_ram hsm_fifo_chk #(
    .WIDTH   (WIDTH),
    .CAPACITY(DEPTH + 2),
    .COUNT_W (COUNT_W)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
