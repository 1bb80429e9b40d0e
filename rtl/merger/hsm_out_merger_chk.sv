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
    input logic                       head_pop      [NUM_LANES+1],
    input logic                       second_pop    [NUM_LANES+1],
    input logic                       source_push   [NUM_LANES+1],
    input event_t                     source_in     [NUM_LANES+1],
    input logic         [  SEQ_W-1:0] entry_seq,
    input logic                       gate,
    input logic         [  SEQ_W-1:0] taken_seq,
    input logic                       finished_valid,
    input logic         [  SEQ_W-1:0] finished_seq,
    input logic                       finish_idle
);

  localparam int NUM_SOURCES = NUM_LANES + 1;

  exec_report_t                   report_beat;
  md_update_t                     md_beat;
  md_implied_t                    md_top;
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
  assign md_top      = md_data;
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
      entry_load && seen_entry |-> seq_before(last_entry_seq, order_head.seq))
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

  for (genvar s = 1; s < NUM_SOURCES; s++) begin : g_lowest
    a_lowest_source :
    assert property (@(posedge clk) disable iff (!rst_n) pops[s] |-> entry_pending[s-1:0] == '0)
    else $error("event taken while a lower source is still pending");
  end

  a_known_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      (take |-> take_evt.kind <= EVT_IMPLIED_TOP) and
      (take_second |-> next_evt.kind <= EVT_IMPLIED_TOP))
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

  // ==========================================================================
  // Events to beats, also proved
  // ==========================================================================

  // Each source's events are queued as they arrive. A taken event must be
  // the oldest of its source, and the beats it is due (interface
  // specification, beats per event) must leave in the order of the takes
  // with the sequence number of their entry. The checks are made at the
  // clock edge and asserted one cycle later, because a combinational
  // process over the queues slowed the top-level simulation by a third.
  // An implied top update has no instrument field, so the bits of its pair
  // that lie in that field are expected there, and the whole pair is
  // compared too. implied is bit 252 of a report and bit 243 of an update.
  // A beat of an implied fill also carries the aggressor flag and side of
  // its order, and its trade the side rule of the implied specification.
  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [3:0]         beat_type;
    logic [INSTR_W-1:0] instrument;
    logic               implied;
    logic               aggressor;
    logic               side;
    implied_pair_t      pair;
  } beat_expect_t;

  event_t       arrived      [NUM_SOURCES] [$];
  beat_expect_t report_expect[          $];
  beat_expect_t md_expect    [          $];
  logic         take_oldest;
  logic         report_due;
  logic         md_due;

  function automatic int report_count(event_t evt);
    case (evt.kind)
      EVT_FILL: return 2;
      EVT_IMPLIED: return 1;
      EVT_ACK, EVT_REJECT, EVT_CANCELLED, EVT_REPLACED, EVT_CONTROL_ACK, EVT_MASS_ACK: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic beat_expect_t report_of(event_t evt, logic [SEQ_W-1:0] seq);
    beat_expect_t beat;
    beat.seq        = seq;
    beat.instrument = (evt.kind == EVT_MASS_ACK) ? '0 : evt.instrument;
    beat.implied    = evt.kind == EVT_IMPLIED;
    beat.aggressor  = evt.aggressor;
    beat.side       = evt.side;
    beat.pair       = '0;
    case (evt.kind)
      EVT_ACK:         beat.beat_type = RPT_ACK;
      EVT_REJECT:      beat.beat_type = RPT_REJECT;
      EVT_FILL:        beat.beat_type = RPT_FILL;
      EVT_IMPLIED:     beat.beat_type = RPT_FILL;
      EVT_CANCELLED:   beat.beat_type = RPT_CANCELLED;
      EVT_REPLACED:    beat.beat_type = RPT_REPLACED;
      EVT_CONTROL_ACK: beat.beat_type = RPT_CONTROL_ACK;
      default:         beat.beat_type = RPT_MASS_ACK;
    endcase
    return beat;
  endfunction

  function automatic int md_count(event_t evt);
    return (evt.kind inside {EVT_FILL, EVT_LEVEL, EVT_AUCTION, EVT_PHASE, EVT_REFERENCE,
                             EVT_IMPLIED, EVT_IMPLIED_TOP}) ? 1 : 0;
  endfunction

  function automatic beat_expect_t md_of(event_t evt, logic [SEQ_W-1:0] seq);
    beat_expect_t beat;
    md_implied_t  top;
    md_update_t   top_view;
    top             = '0;
    top.pair        = event_implied_pair(evt);
    top_view        = md_update_t'(top);
    beat.seq        = seq;
    beat.implied    = evt.kind == EVT_IMPLIED;
    beat.instrument = (evt.kind == EVT_IMPLIED_TOP) ? top_view.instrument : evt.instrument;
    beat.aggressor  = evt.aggressor;
    beat.side       = evt.aggressor ? evt.side : !evt.side;
    beat.pair       = top.pair;
    case (evt.kind)
      EVT_FILL:        beat.beat_type = MD_TRADE;
      EVT_IMPLIED:     beat.beat_type = MD_TRADE;
      EVT_LEVEL:       beat.beat_type = MD_LEVEL;
      EVT_AUCTION:     beat.beat_type = MD_AUCTION;
      EVT_PHASE:       beat.beat_type = MD_PHASE;
      EVT_IMPLIED_TOP: beat.beat_type = MD_IMPLIED;
      default:         beat.beat_type = MD_REFERENCE;
    endcase
    return beat;
  endfunction

  // Sources with an event waiting, for the progress check
  logic [NUM_SOURCES-1:0] source_loaded;

  always_ff @(posedge clk) begin
    logic take_checked;
    logic report_checked;
    logic md_checked;
    if (!rst_n) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        arrived[s].delete();
      end
      report_expect.delete();
      md_expect.delete();
      for (int s = 0; s < NUM_SOURCES; s++) begin
        source_loaded[s] <= 1'b0;
      end
      take_oldest <= 1'b1;
      report_due  <= 1'b1;
      md_due      <= 1'b1;
    end else begin
      take_checked = 1'b1;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (head_pop[s]) begin
          take_checked = take_checked && (arrived[s].size() != 0) && (arrived[s][0] == take_evt);
        end
        if (second_pop[s]) begin
          take_checked = take_checked && (arrived[s].size() > 1) && (arrived[s][1] == next_evt);
        end
      end
      report_checked = !(report_valid && report_ready) ||
          ((report_expect.size() != 0) &&
           (report_beat.global_seq == report_expect[0].seq) &&
           (report_beat.rpt_type == report_expect[0].beat_type) &&
           (report_beat.instrument == report_expect[0].instrument) &&
           (report_beat.tail.fill.implied == report_expect[0].implied) &&
           (!report_expect[0].implied ||
            ((report_beat.aggressor == report_expect[0].aggressor) &&
             (report_beat.side == report_expect[0].side))));
      md_checked = !(md_valid && md_ready) ||
          ((md_expect.size() != 0) &&
           (md_beat.global_seq == md_expect[0].seq) &&
           (md_beat.md_type == md_expect[0].beat_type) &&
           (md_beat.instrument == md_expect[0].instrument) &&
           (md_beat.implied == md_expect[0].implied) &&
           (!md_expect[0].implied || (md_beat.side == md_expect[0].side)) &&
           ((md_beat.md_type != MD_IMPLIED) || (md_top.pair == md_expect[0].pair)));
      take_oldest <= take_checked;
      report_due  <= report_checked;
      md_due      <= md_checked;

      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (head_pop[s] && (arrived[s].size() != 0)) begin
          void'(arrived[s].pop_front());
        end
        if (second_pop[s] && (arrived[s].size() != 0)) begin
          void'(arrived[s].pop_front());
        end
        if (source_push[s]) begin
          arrived[s].push_back(source_in[s]);
        end
        source_loaded[s] <= arrived[s].size() != 0;
      end
      if (take) begin
        for (int k = 0; k < report_count(take_evt); k++) begin
          report_expect.push_back(report_of(take_evt, entry_seq));
        end
        for (int k = 0; k < md_count(take_evt); k++) begin
          md_expect.push_back(md_of(take_evt, entry_seq));
        end
      end
      if (take_second) begin
        for (int k = 0; k < report_count(next_evt); k++) begin
          report_expect.push_back(report_of(next_evt, entry_seq));
        end
        for (int k = 0; k < md_count(next_evt); k++) begin
          md_expect.push_back(md_of(next_evt, entry_seq));
        end
      end
      if (report_valid && report_ready && (report_expect.size() != 0)) begin
        void'(report_expect.pop_front());
      end
      if (md_valid && md_ready && (md_expect.size() != 0)) begin
        void'(md_expect.pop_front());
      end
    end
  end

  // ==========================================================================
  // Progress, also proved
  // ==========================================================================

  // While both ports take beats, the next event of the drained source waits
  // at most three cycles for room in the channel queues
  localparam logic [1:0] STALL_LIMIT = 2'd3;

  logic       stalled;
  logic [1:0] stall_run;

  assign stalled = entry_valid && ((drain_select & source_loaded) != '0) && !take &&
      report_ready && md_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !stalled) begin
      stall_run <= '0;
    end else if (stall_run != STALL_LIMIT) begin
      stall_run <= stall_run + 1'b1;
    end
  end

  a_take_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !(stalled && (stall_run == STALL_LIMIT)))
  else $error("event of the drained source stalled with both ports ready");

  a_take_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) take_oldest)
  else $error("event taken ahead of an older one of its source");

  a_report_due :
  assert property (@(posedge clk) disable iff (!rst_n) report_due)
  else $error("report beat lost, repeated, out of sequence order or with wrong fields");

  a_md_due :
  assert property (@(posedge clk) disable iff (!rst_n) md_due)
  else $error("market-data beat lost, repeated, out of sequence order or with wrong fields");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {report_ready, md_ready, entry_load, take, take_second, finished_valid}
  ))
  else $error("merger handshake unknown");

  // ==========================================================================
  // Record-taken gate
  // ==========================================================================

  // The mirror raises the gate only while the engine is stopped and empty,
  // and taken_seq never falls while it is set. Sequence numbers are
  // ordered across the wrap from 2^64 - 1 to 0.
  a_gate_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_load && gate |-> seq_before(order_head.seq, taken_seq))
  else $error("entry loaded before mirror out took its record");

  a_gate_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && gate |-> seq_before(entry_seq, taken_seq))
  else $error("message drained before mirror out took its record");

  a_taken_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) gate && $past(
      gate
  ) && !$past(
      seq_base_load
  ) && !$past(
      seq_base_load, 2
  ) |-> !seq_before(
      taken_seq, $past(taken_seq)
  ))
  else $error("taken sequence number fell while the gate was set");

  // ==========================================================================
  // Finished strobes
  // ==========================================================================

  // Entries finish in load order. A strobe must name the oldest finished
  // entry not yet reported, and none of its beats may still be due at the
  // ports.
  logic [SEQ_W-1:0] finish_expect       [$];
  logic             finish_in_order;
  logic             finish_after_beats;
  logic             finish_all_reported;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_expect.delete();
      finish_in_order     <= 1'b1;
      finish_after_beats  <= 1'b1;
      finish_all_reported <= 1'b1;
    end else begin
      finish_in_order <= !finished_valid ||
          ((finish_expect.size() != 0) && (finish_expect[0] == finished_seq));
      finish_after_beats <= !finished_valid ||
          (((report_expect.size() == 0) || seq_before(finished_seq, report_expect[0].seq)) &&
           ((md_expect.size() == 0) || seq_before(finished_seq, md_expect[0].seq)));
      finish_all_reported <= !finish_idle || (finish_expect.size() == (finished_valid ? 1 : 0));
      if (finished_valid && (finish_expect.size() != 0)) begin
        void'(finish_expect.pop_front());
      end
      if (entry_finish) begin
        finish_expect.push_back(entry_seq);
      end
    end
  end

  a_finish_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) finish_in_order)
  else $error("finished strobe out of order, repeated or for an unfinished entry");

  a_finish_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) finish_after_beats)
  else $error("finished strobe while a beat of the message is still due");

  a_finish_all_reported :
  assert property (@(posedge clk) disable iff (!rst_n) finish_all_reported)
  else $error("merger finish logic idle with a strobe still owed");

  a_finish_single :
  assert property (@(posedge clk) disable iff (!rst_n) finished_valid && $past(
      finished_valid
  ) |-> finished_seq != $past(
      finished_seq
  ))
  else $error("finished strobe repeated");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
