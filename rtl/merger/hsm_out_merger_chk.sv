// ============================================================================
// hsm_out_merger_chk.sv : merger drain order and output stream checks
// ============================================================================

// A checker reads only the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hsm_out_merger_chk
  import hsm_pkg::*;
#(
    parameter int NUM_LANES = FULL_LANES
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       seq_base_load,
    input logic                       report_valid,
    input logic                       report_ready,
    input logic         [ BEAT_W-1:0] report_data,
    input logic                       md_valid,
    input logic                       md_ready,
    input logic         [ BEAT_W-1:0] md_data,
    input logic                       entry_load,
    input order_entry_t               order_head,
    input logic                       entry_valid,
    input logic         [NUM_LANES:0] entry_pending,
    input logic         [NUM_LANES:0] drain_select,
    input logic                       entry_finish,
    input logic                       take,
    input event_t                     take_evt,
    input logic                       take_second,
    input event_t                     next_evt,
    input logic                       head_pop     [NUM_LANES+1]
);

  localparam int NUM_SOURCES = NUM_LANES + 1;

  exec_report_t                   report_beat;
  md_update_t                     md_beat;
  logic         [      SEQ_W-1:0] report_expected;
  logic         [      SEQ_W-1:0] md_expected;
  logic                           seen_entry;
  logic         [      SEQ_W-1:0] last_entry_seq;
  logic         [NUM_SOURCES-1:0] entry_sources;
  logic         [NUM_SOURCES-1:0] lasts_taken;
  logic         [NUM_SOURCES-1:0] lasts_now;
  logic         [NUM_SOURCES-1:0] pops;
  logic                           take_last;

  assign report_beat = report_data;
  assign md_beat     = md_data;
  assign take_last   = take_second ? next_evt.last : take_evt.last;
  assign lasts_now   = (take && take_last) ? drain_select : '0;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_pops
    assign pops[s] = head_pop[s];
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_expected <= '0;
      md_expected     <= '0;
      seen_entry      <= 1'b0;
      last_entry_seq  <= '0;
      entry_sources   <= '0;
      lasts_taken     <= '0;
    end else begin
      if (report_valid && report_ready) begin
        report_expected <= report_expected + 1'b1;
      end
      if (md_valid && md_ready) begin
        md_expected <= md_expected + 1'b1;
      end
      // A new sequence base restarts the order check
      if (seq_base_load) begin
        seen_entry <= 1'b0;
      end
      if (entry_load) begin
        seen_entry     <= 1'b1;
        last_entry_seq <= order_head.seq;
        entry_sources  <= {order_head.lanes[NUM_LANES-1:0], order_head.direct};
        lasts_taken    <= '0;
      end else if (take && take_last) begin
        lasts_taken <= lasts_taken | lasts_now;
      end
    end
  end

  // ==========================================================================
  // Output streams
  // ==========================================================================

  a_report_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && !report_ready |=> report_valid && $stable(
      report_data
  ))
  else $error("report beat changed or withdrawn before TREADY");

  a_md_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      md_valid && !md_ready |=> md_valid && $stable(
      md_data
  ))
  else $error("market-data beat changed or withdrawn before TREADY");

  a_report_channel_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_ready |-> report_beat.channel_seq == report_expected)
  else $error("report channel sequence number skipped or repeated");

  a_md_channel_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      md_valid && md_ready |-> md_beat.channel_seq == md_expected)
  else $error("market-data channel sequence number skipped or repeated");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !report_valid && !md_valid)
  else $error("output valid during reset");

  // ==========================================================================
  // Drain order
  // ==========================================================================

  a_entry_seq_increasing :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_load && seen_entry |-> order_head.seq > last_entry_seq)
  else $error("order entries not in increasing sequence order");

  a_entry_load_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) entry_load |-> !entry_valid || entry_finish)
  else $error("order entry loaded over an unfinished one");

  if (NUM_LANES < MAX_LANES) begin : g_mask_range
    a_mask_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_load |-> order_head.lanes[MAX_LANES-1:NUM_LANES] == '0)
    else $error("order entry names a lane that is not built");
  end

  a_single_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pops))
  else $error("events taken from two sources in one cycle");

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    a_pop_drained_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        pops[s] |-> entry_valid && entry_pending[s] && drain_select[s])
    else $error("event taken from a source that is not being drained");
  end

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take |-> take_evt.kind <= EVT_REFERENCE) and
      (take_second |-> next_evt.kind <= EVT_REFERENCE))
  else $error("event of unknown kind taken");

  a_pair_in_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) take_second |-> take && !take_evt.last)
  else $error("second event taken past an end mark");

  a_one_last_per_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_last |-> (lasts_taken & drain_select) == '0)
  else $error("second end mark from one source for one entry");

  a_every_source_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_finish |-> (lasts_taken | lasts_now) == entry_sources)
  else $error("entry finished without exactly one end mark from each source");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {report_ready, md_ready, entry_load, take, take_second}
  ))
  else $error("merger handshake unknown");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
