# ============================================================================
# merger_types.sby : output merger beat types and implied flags
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top hsm_out_merger_formal -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 hsm_pkg.sv hsm_order_if.sv hsm_event_if.sv hsm_axis_if.sv hsm_cfg_if.sv hsm_stat_if.sv hsm_mirror_if.sv hsm_ram_1r1w.sv hsm_fifo_flop.sv hsm_fifo_ram.sv hsm_clock_gate.sv hsm_count64.sv hsm_out_merger_fifo.sv hsm_out_merger_gate.sv hsm_out_merger_finish.sv hsm_out_merger.sv hsm_out_merger_formal.sv
prep -top hsm_out_merger_formal
# The channel counters and the order FIFO pointers take the engine clock in
# place of their gated clocks, because the engines take one clock. Every
# flop behind those gates has an enable of its own that the gate enable
# covers, and no property reads the counts.
delete w:*count_clk w:*control_clk %u %ci1:+[Y] c:* %i
connect -set u_merger.u_report_count.count_clk clk
connect -set u_merger.u_md_count.count_clk clk
connect -set u_merger.u_order_fifo.control_clk clk
opt_clean
# Split words into bits so that the bits no property reads are removed
memory_map
opt -fast
splitcells
splitnets
opt_clean

[files]
rtl/pkg/hsm_pkg.sv
rtl/if/hsm_order_if.sv
rtl/if/hsm_event_if.sv
rtl/if/hsm_axis_if.sv
rtl/if/hsm_cfg_if.sv
rtl/if/hsm_stat_if.sv
rtl/if/hsm_mirror_if.sv
rtl/lib/hsm_ram_1r1w.sv
rtl/lib/hsm_fifo_flop.sv
rtl/lib/hsm_fifo_ram.sv
rtl/lib/hsm_clock_gate.sv
rtl/lib/hsm_count64.sv
rtl/merger/hsm_out_merger_fifo.sv
rtl/merger/hsm_out_merger_gate.sv
rtl/merger/hsm_out_merger_finish.sv
rtl/merger/hsm_out_merger.sv
dv/formal/merger/hsm_out_merger_formal.sv
