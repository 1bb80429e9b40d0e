// ============================================================================
// hsm_out_merger_formal.sv : drain order proof harness of the output merger
// ============================================================================

module hsm_out_merger_formal
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = FULL_LANES,
    parameter int EVENT_FIFO_DEPTH = 2,
    parameter int ORDER_DEPTH      = 2,
    parameter int FINISH_DEPTH     = 2,
    parameter int NUM_SOURCES      = NUM_LANES + 1,
    parameter bit CHECK_ORDER      = 1'b1,
    parameter bit CHECK_TYPES      = 1'b1,
    parameter bit CHECK_PROGRESS   = 1'b1
) (
    input logic                                clk,
    input logic                                reset_n,
    input logic                                order_valid,
    input logic [            1:0]              order_mark,
    input logic                                order_late,
    input logic                                order_direct,
    input logic [  MAX_LANES-1:0]              order_lanes,
    input logic [NUM_SOURCES-1:0]              source_valid,
    input logic [NUM_SOURCES-1:0][EVENT_W-1:0] source_evt,
    input logic                                report_ready,
    input logic                                md_ready
);

  // Every trace starts in reset
  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started && reset_n;

  // ==========================================================================
  // Merger under proof
  // ==========================================================================

  hsm_order_if order ();
  hsm_event_if direct ();
  hsm_event_if lanes[NUM_LANES] ();
  hsm_axis_if report ();
  hsm_axis_if md ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  // Mirror off
  hsm_mirror_if mirror_off ();
  assign mirror_off.gate      = 1'b0;
  assign mirror_off.taken_seq = '0;

  hsm_out_merger #(
      .NUM_LANES       (NUM_LANES),
      .EVENT_FIFO_DEPTH(EVENT_FIFO_DEPTH),
      .ORDER_DEPTH     (ORDER_DEPTH),
      .FINISH_DEPTH    (FINISH_DEPTH)
  ) u_merger (
      .clk   (clk),
      .rst_n (rst_n),
      .order (order),
      .direct(direct),
      .lanes (lanes),
      .report(report),
      .md    (md),
      .mirror(mirror_off),
      .cfg   (cfg),
      .stat  (stat)
  );

  logic [NUM_SOURCES-1:0] source_ready;

  assign order.valid        = order_valid;
  assign order.entry.seq    = SEQ_W'(order_mark);
  assign order.entry.late   = order_late;
  assign order.entry.direct = order_direct;
  assign order.entry.lanes  = order_lanes;

  assign direct.valid       = source_valid[0];
  assign direct.evt         = source_evt[0];
  assign source_ready[0]    = direct.ready;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign lanes[l].valid    = source_valid[l+1];
    assign lanes[l].evt      = source_evt[l+1];
    assign source_ready[l+1] = lanes[l].ready;
  end

  assign report.tready     = report_ready;
  assign md.tready         = md_ready;
  assign cfg.run           = 1'b1;
  assign cfg.seq_base_load = 1'b0;

  // ==========================================================================
  // Marks
  // ==========================================================================

  // The merger copies sequence numbers and instruments and never compares
  // them, so two bits of each carry marks. Bit i of an instrument marks
  // watched event i, and bit i of a sequence number marks watched entry i.
  // Each mark is used at most once after reset. The beat of an implied
  // top carries bits 10:1 of its pair where other updates carry the
  // instrument, so a top event repeats its mark in bits 2:1 of the
  // instrument of each of its tops.
  logic [            1:0] event_marked;
  logic [            1:0] entry_marked;
  logic [NUM_SOURCES-1:0] push;
  logic                   order_push;
  logic [            1:0] pushed_now;

  assign order_push = order.valid && order.ready;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_push
    assign push[s] = source_valid[s] && source_ready[s];
  end

  always_comb begin
    pushed_now = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      event_t evt;
      evt = source_evt[s];
      pushed_now = pushed_now | (push[s] ? evt.instrument[1:0] : 2'b00);
    end
  end

  // ==========================================================================
  // Drain point
  // ==========================================================================

  // Each taken event leaves with its entry's sequence number
  event_t       take_evt;
  event_t       next_evt;
  logic         take;
  logic         take_second;
  logic   [1:0] entry_seq;
  logic   [1:0] taken_now;
  logic   [1:0] taken;
  logic   [1:0] taken_seq        [2];
  logic   [1:0] report_due       [2];
  logic   [1:0] report_seen      [2];
  logic         md_due           [2];
  logic         md_seen          [2];
  logic         zero_taken_first;

  assign take        = u_merger.take;
  assign take_second = u_merger.take_second;
  assign take_evt    = u_merger.take_evt;
  assign next_evt    = u_merger.next_evt;
  assign entry_seq   = u_merger.entry_seq[1:0];

  for (genvar i = 0; i < 2; i++) begin : g_taken
    assign taken_now[i] = (take && take_evt.instrument[i]) ||
                          (take_second && next_evt.instrument[i]);
  end

  function automatic logic [1:0] report_beats(logic [3:0] kind);
    case (kind)
      EVT_FILL: return 2'd2;
      EVT_ACK, EVT_REJECT, EVT_CANCELLED, EVT_REPLACED, EVT_CONTROL_ACK, EVT_IMPLIED: return 2'd1;
      default: return 2'd0;
    endcase
  endfunction

  function automatic logic md_beats(logic [3:0] kind);
    return kind inside {EVT_FILL, EVT_LEVEL, EVT_AUCTION, EVT_PHASE, EVT_REFERENCE, EVT_IMPLIED,
                        EVT_IMPLIED_TOP};
  endfunction

  // Beat types by event kind
  function automatic logic [3:0] report_kind(logic [3:0] kind);
    case (kind)
      EVT_ACK:         return RPT_ACK;
      EVT_REJECT:      return RPT_REJECT;
      EVT_FILL:        return RPT_FILL;
      EVT_IMPLIED:     return RPT_FILL;
      EVT_CANCELLED:   return RPT_CANCELLED;
      EVT_REPLACED:    return RPT_REPLACED;
      EVT_CONTROL_ACK: return RPT_CONTROL_ACK;
      default:         return 4'd0;
    endcase
  endfunction

  function automatic logic [3:0] md_kind(logic [3:0] kind);
    case (kind)
      EVT_FILL:        return MD_TRADE;
      EVT_IMPLIED:     return MD_TRADE;
      EVT_LEVEL:       return MD_LEVEL;
      EVT_AUCTION:     return MD_AUCTION;
      EVT_PHASE:       return MD_PHASE;
      EVT_REFERENCE:   return MD_REFERENCE;
      EVT_IMPLIED_TOP: return MD_IMPLIED;
      default:         return 4'd0;
    endcase
  endfunction

  // Output beats
  exec_report_t       report_beat;
  md_update_t         md_beat;
  md_implied_t        md_top;
  logic         [1:0] report_hit;
  logic         [1:0] md_hit;

  assign report_beat = report.tdata;
  assign md_beat     = md.tdata;
  assign md_top      = md.tdata;

  for (genvar i = 0; i < 2; i++) begin : g_hits
    assign report_hit[i] = report.tvalid && report_ready && report_beat.instrument[i];
    assign md_hit[i]     = md.tvalid && md_ready && md_beat.instrument[i];
  end

  // ==========================================================================
  // Source and order FIFO pairs
  // ==========================================================================

  // Watched events 0 and 1, and watched entries 0 and 1
  logic [1:0] event_in;
  logic [2:0] event_source      [2];
  logic       same_source;
  logic       zero_pushed_first;
  logic [1:0] entry_in;
  logic [1:0] entry_loaded;
  logic       zero_entry_first;
  logic [1:0] loaded_now;

  for (genvar i = 0; i < 2; i++) begin : g_loaded
    assign loaded_now[i] = u_merger.entry_load && u_merger.order_head.seq[i];
  end

  // ==========================================================================
  // Reference state
  // ==========================================================================

  assign same_source = event_source[0] == event_source[1];

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_marked      <= '0;
      entry_marked      <= '0;
      taken             <= '0;
      zero_taken_first  <= 1'b0;
      event_in          <= '0;
      zero_pushed_first <= 1'b0;
      entry_in          <= '0;
      entry_loaded      <= '0;
      zero_entry_first  <= 1'b0;
      for (int i = 0; i < 2; i++) begin
        taken_seq[i]    <= '0;
        event_source[i] <= '0;
        report_due[i]   <= '0;
        report_seen[i]  <= '0;
        md_due[i]       <= 1'b0;
        md_seen[i]      <= 1'b0;
      end
    end else begin
      event_marked <= event_marked | pushed_now;
      if (order_push) begin
        entry_marked <= entry_marked | order_mark;
      end

      // Event 0 goes first when the pair is taken in one cycle
      if (taken_now[0] && !taken[1] && !(take && take_evt.instrument[1])) begin
        zero_taken_first <= 1'b1;
      end
      if (pushed_now[0] && !event_in[1]) begin
        zero_pushed_first <= 1'b1;
      end
      if (order_push && order_mark[0] && !entry_in[1]) begin
        zero_entry_first <= 1'b1;
      end

      for (int i = 0; i < 2; i++) begin
        if (taken_now[i]) begin
          taken[i] <= 1'b1;
          taken_seq[i] <= entry_seq;
          report_due[i] <= report_beats(
              (take && take_evt.instrument[i]) ? take_evt.kind : next_evt.kind
          );
          md_due[i] <= md_beats((take && take_evt.instrument[i]) ? take_evt.kind : next_evt.kind);
        end
        if (pushed_now[i]) begin
          event_in[i] <= 1'b1;
        end
        for (int s = 0; s < NUM_SOURCES; s++) begin
          event_t evt;
          evt = source_evt[s];
          if (push[s] && evt.instrument[i]) begin
            event_source[i] <= 3'(s);
          end
        end
        if (order_push && order_mark[i]) begin
          entry_in[i] <= 1'b1;
        end
        if (loaded_now[i]) begin
          entry_loaded[i] <= 1'b1;
        end
        if (report_hit[i]) begin
          report_seen[i] <= report_seen[i] + 1'b1;
        end
        if (md_hit[i]) begin
          md_seen[i] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Legal upstream
  // ==========================================================================

  // Entries name built sources only and events have defined kinds. Each
  // mark is carried once, and a marked event is never a mass
  // acknowledgement, whose report drops the instrument. An implied top
  // carries its mark in both of its tops, so that both ends of the pair
  // are watched. For the type checks a marked event also repeats its kind
  // in bits 5:2 of its instrument.
  always_comb begin
    if (order_valid) begin
      assume ((order_mark & entry_marked) == '0);
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      event_t        evt;
      implied_pair_t pair;
      evt  = source_evt[s];
      pair = event_implied_pair(evt);
      if (source_valid[s]) begin
        assume (evt.kind <= EVT_IMPLIED_TOP);
        if (evt.instrument[1:0] != '0) begin
          assume (evt.kind != EVT_MASS_ACK);
          assume ((evt.instrument[1:0] & event_marked) == '0);
          assume (evt.instrument[1:0] != 2'b11);
        end
        if (evt.kind == EVT_IMPLIED_TOP) begin
          assume (pair.first.instrument[2:1] == evt.instrument[1:0]);
          assume (pair.second.instrument[2:1] == evt.instrument[1:0]);
        end
        if (CHECK_TYPES && (evt.instrument[1:0] != '0)) begin
          assume (evt.instrument[5:2] == evt.kind);
          if (evt.kind == EVT_IMPLIED_TOP) begin
            assume (pair.first.instrument[6:3] == evt.kind);
          end
        end
      end
      for (int t = 0; t < s; t++) begin
        event_t other;
        other = source_evt[t];
        if (source_valid[s] && source_valid[t]) begin
          assume ((evt.instrument[1:0] & other.instrument[1:0]) == '0);
        end
      end
    end
  end

  if (NUM_LANES < MAX_LANES) begin : g_lane_mask
    always_comb begin
      assume (order_lanes[MAX_LANES-1:NUM_LANES] == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Cycles in a row that the next event of the drained source waits while
  // both ports are ready
  localparam logic [1:0] STALL_LIMIT = 2'd3;

  logic       stalled;
  logic [1:0] stall_run;

  assign stalled = u_merger.entry_valid && u_merger.take_valid && !take && report_ready && md_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !stalled) begin
      stall_run <= '0;
    end else if (stall_run != STALL_LIMIT) begin
      stall_run <= stall_run + 1'b1;
    end
  end

  // Sources named by the loaded entry, and those whose end mark has been
  // taken since it was loaded
  logic [NUM_SOURCES-1:0] named;
  logic [NUM_SOURCES-1:0] closed;
  logic [NUM_SOURCES-1:0] closing;
  logic [NUM_SOURCES-1:0] open_lower;

  always_comb begin
    closing = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      closing[s] = u_merger.head_pop[s] && (take_evt.last || (take_second && next_evt.last));
    end
    open_lower = '0;
    for (int s = 1; s < NUM_SOURCES; s++) begin
      open_lower[s] = open_lower[s-1] || (named[s-1] && !closed[s-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      named  <= '0;
      closed <= '0;
    end else if (u_merger.entry_load) begin
      named  <= u_merger.head_sources;
      closed <= '0;
    end else begin
      closed <= closed | closing;
    end
  end

  if (CHECK_ORDER) begin : g_check_order
    always_comb begin
      if (started && rst_n) begin
        // Drain rule: a source is read only under an entry that names it, up
        // to its end mark, after every lower source of the entry has closed,
        // and the entry finishes once all of them have closed
        for (int s = 0; s < NUM_SOURCES; s++) begin
          if (u_merger.head_pop[s]) begin
            assert (u_merger.entry_valid && named[s] && !closed[s] && !open_lower[s]);
          end
        end
        if (take_second) begin
          assert (!take_evt.last);
        end
        if (u_merger.entry_load) begin
          assert (!u_merger.entry_valid || u_merger.entry_finish);
        end
        if (u_merger.entry_valid) begin
          assert (u_merger.entry_finish == ((closed | closing) == named));
        end

        // Source order: of two events of one source, the later one waits
        if (taken_now[1] && same_source && event_in[0] && zero_pushed_first) begin
          assert (taken[0] || (take && take_evt.instrument[0] && take_second));
        end
        if (taken_now[0] && same_source && event_in[1] && !zero_pushed_first) begin
          assert (taken[1] || (take && take_evt.instrument[1] && take_second));
        end
        for (int i = 0; i < 2; i++) begin
          if (taken_now[i]) begin
            assert (event_in[i] && !taken[i]);
          end
        end

        // Order FIFO: entries load once, in the order they came
        for (int i = 0; i < 2; i++) begin
          if (loaded_now[i]) begin
            assert (entry_in[i] && !entry_loaded[i]);
          end
        end
        if (loaded_now[1] && zero_entry_first) begin
          assert (entry_loaded[0] || loaded_now[0]);
        end
        if (loaded_now[0] && !zero_entry_first && entry_in[1]) begin
          assert (entry_loaded[1] || loaded_now[1]);
        end

        // Beats: each beat of a taken event once, with its entry's sequence
        // number, and nothing of an event taken later before them
        for (int i = 0; i < 2; i++) begin
          if (report_hit[i]) begin
            assert (taken[i]);
            assert (report_beat.global_seq[1:0] == taken_seq[i]);
            assert (report_seen[i] < report_due[i]);
          end
          if (md_hit[i]) begin
            assert (taken[i]);
            assert (md_beat.global_seq[1:0] == taken_seq[i]);
            assert (!md_seen[i] && md_due[i]);
          end
        end

        if (report_hit[1] && zero_taken_first) begin
          assert (report_seen[0] == report_due[0]);
        end
        if (report_hit[0] && !zero_taken_first && taken[1]) begin
          assert (report_seen[1] == report_due[1]);
        end
        if (md_hit[1] && zero_taken_first) begin
          assert (md_seen[0] == md_due[0]);
        end
        if (md_hit[0] && !zero_taken_first && taken[1]) begin
          assert (md_seen[1] == md_due[1]);
        end
      end
    end
  end

  if (CHECK_TYPES) begin : g_check_types
    always_comb begin
      if (started && rst_n) begin
        // Beat types: every beat has the type of its event kind, a fill
        // report or trade carries the implied flag exactly when its event is
        // implied, and an implied top leaves with both of its tops. A marked
        // event repeats its kind in bits 5:2 of the instrument that its
        // beats carry.
        for (int i = 0; i < 2; i++) begin
          if (report_hit[i]) begin
            assert (report_beat.rpt_type == report_kind(report_beat.instrument[5:2]));
            assert (report_beat.tail.fill.implied == (report_beat.instrument[5:2] == EVT_IMPLIED));
          end
          if (md_hit[i]) begin
            assert (md_beat.md_type == md_kind(md_beat.instrument[5:2]));
            assert (md_beat.implied == (md_beat.instrument[5:2] == EVT_IMPLIED));
          end
          if (md_hit[i] && (md_beat.md_type == MD_IMPLIED)) begin
            assert (md_top.pair.second.instrument[2:1] == md_top.pair.first.instrument[2:1]);
          end
        end
      end
    end
  end

  if (CHECK_PROGRESS) begin : g_check_progress
    always_comb begin
      if (started && rst_n) begin
        // Progress: while both ports take beats, the next event of the
        // drained source waits at most STALL_LIMIT cycles
        assert (!(stalled && (stall_run == STALL_LIMIT)));
      end
    end
  end

endmodule
