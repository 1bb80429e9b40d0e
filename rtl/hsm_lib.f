rtl/pkg/hsm_pkg.sv
rtl/if/hsm_axis_if.sv
rtl/if/hsm_axi_wr_if.sv
rtl/if/hsm_apb_if.sv
rtl/if/hsm_port_if.sv
rtl/if/hsm_seq_if.sv
rtl/if/hsm_lane_cmd_if.sv
rtl/if/hsm_order_if.sv
rtl/if/hsm_event_if.sv
rtl/if/hsm_table_if.sv
rtl/if/hsm_cfg_if.sv
rtl/if/hsm_stat_if.sv
rtl/if/hsm_mirror_if.sv
rtl/if/hsm_mirror_digest_if.sv
rtl/if/hsm_mirror_stream_if.sv
rtl/lib/hsm_ram_sp.sv
rtl/lib/hsm_ram_1r1w.sv
rtl/lib/hsm_fifo_flop.sv
rtl/lib/hsm_fifo_ram.sv
rtl/lib/hsm_count64.sv
rtl/lib/hsm_clock_gate.sv
