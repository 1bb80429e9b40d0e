// ============================================================================
// tb_merger_pkg.sv : merger reference and message generator
// ============================================================================

package tb_merger_pkg;

  import hsm_pkg::*;

  localparam int NUM_LANES = 4;
  localparam int NUM_SOURCES = NUM_LANES + 1;
  localparam int WRAP_LEAD = 400;

  // ==========================================================================
  // Reference of the event to beat mapping
  // ==========================================================================

  class merger_reference;

    exec_report_t             reports        [$];
    logic                     counted        [$];
    md_update_t               updates        [$];
    logic         [SEQ_W-1:0] report_channel;
    logic         [SEQ_W-1:0] md_channel;
    int                       errors;

    function new();
      errors = 0;
      clear();
    endfunction

    function void clear();
      reports.delete();
      counted.delete();
      updates.delete();
      report_channel = '0;
      md_channel     = '0;
    endfunction

    function void expect_report(event_t evt, logic [SEQ_W-1:0] seq, logic late, logic resting);
      exec_report_t beat;
      beat             = '0;
      beat.channel_seq = report_channel;
      beat.global_seq  = seq;
      beat.late        = late;
      beat.session     = evt.session;
      case (evt.kind)
        EVT_ACK, EVT_REJECT, EVT_CANCELLED, EVT_REPLACED: begin
          beat.rpt_type = (evt.kind == EVT_ACK) ? RPT_ACK :
                          (evt.kind == EVT_REJECT) ? RPT_REJECT :
                          (evt.kind == EVT_CANCELLED) ? RPT_CANCELLED : RPT_REPLACED;
          beat.instrument = evt.instrument;
          beat.side = evt.side;
          beat.order_id = evt.order_id;
          beat.quantity = evt.quantity[15:0];
          beat.tail.client.client_id = evt.client_id;
          if (evt.kind inside {EVT_REJECT, EVT_CANCELLED}) beat.reason = evt.reason;
        end
        EVT_FILL: begin
          beat.rpt_type = RPT_FILL;
          beat.instrument = evt.instrument;
          beat.quantity = evt.quantity[15:0];
          beat.tail.fill.price = evt.price;
          // An uncross fill reports the bid, then the offer, both passive
          if (!resting) begin
            beat.aggressor = !evt.auction;
            beat.side = evt.side;
            beat.order_id = evt.order_id;
            beat.tail.fill.leaves = evt.leaves;
          end else begin
            beat.session = evt.contra_session;
            beat.side = !evt.side;
            beat.order_id = evt.contra_order_id;
            beat.tail.fill.leaves = evt.contra_leaves;
          end
        end
        EVT_IMPLIED: begin
          beat.rpt_type = RPT_FILL;
          beat.aggressor = evt.aggressor;
          beat.side = evt.side;
          beat.instrument = evt.instrument;
          beat.order_id = evt.order_id;
          beat.quantity = evt.quantity[15:0];
          beat.tail.fill.price = evt.price;
          beat.tail.fill.leaves = evt.leaves;
          beat.tail.fill.implied = 1'b1;
        end
        EVT_CONTROL_ACK: begin
          beat.rpt_type = RPT_CONTROL_ACK;
          beat.instrument = evt.instrument;
          beat.tail.client.client_id = evt.client_id;
        end
        EVT_MASS_ACK: begin
          beat.rpt_type = RPT_MASS_ACK;
          beat.tail.client.client_id = evt.client_id;
        end
        default: $fatal(1, "reference asked for a report of kind %0d", evt.kind);
      endcase
      reports.push_back(beat);
      counted.push_back(
          ((evt.kind == EVT_FILL) && !resting) || ((evt.kind == EVT_IMPLIED) && evt.aggressor));
      report_channel++;
    endfunction

    function void expect_update(event_t evt, logic [SEQ_W-1:0] seq, logic late);
      md_update_t  beat;
      md_implied_t top;
      beat             = '0;
      beat.channel_seq = md_channel;
      beat.global_seq  = seq;
      beat.late        = late;
      beat.instrument  = evt.instrument;
      case (evt.kind)
        EVT_FILL, EVT_LEVEL: begin
          beat.md_type = (evt.kind == EVT_FILL) ? MD_TRADE : MD_LEVEL;
          beat.side = evt.side;
          beat.price = evt.price;
          beat.quantity = evt.quantity;
          if (evt.kind == EVT_FILL) beat.auction = evt.auction;
        end
        EVT_AUCTION: begin
          beat.md_type = MD_AUCTION;
          beat.side = evt.side;
          beat.price = evt.price;
          beat.quantity = evt.quantity;
          beat.imbalance = evt.client_id[31:0];
        end
        EVT_PHASE: begin
          beat.md_type = MD_PHASE;
          beat.phase   = evt.phase;
        end
        EVT_REFERENCE: begin
          beat.md_type = MD_REFERENCE;
          beat.price   = evt.price;
        end
        // A source order's trade carries the opposite of its own side
        EVT_IMPLIED: begin
          beat.md_type  = MD_TRADE;
          beat.side     = evt.aggressor ? evt.side : !evt.side;
          beat.price    = evt.price;
          beat.quantity = evt.quantity;
          beat.implied  = 1'b1;
        end
        EVT_IMPLIED_TOP: begin
          top             = '0;
          top.channel_seq = md_channel;
          top.global_seq  = seq;
          top.late        = late;
          top.md_type     = MD_IMPLIED;
          top.pair        = event_implied_pair(evt);
          beat            = md_update_t'(top);
        end
        default: $fatal(1, "reference asked for an update of kind %0d", evt.kind);
      endcase
      updates.push_back(beat);
      md_channel++;
    endfunction

    function void expect_event(event_t evt, logic [SEQ_W-1:0] seq, logic late);
      case (evt.kind)
        EVT_ACK, EVT_REJECT, EVT_CANCELLED, EVT_REPLACED, EVT_CONTROL_ACK, EVT_MASS_ACK:
        expect_report(evt, seq, late, 1'b0);
        EVT_FILL: begin
          expect_report(evt, seq, late, 1'b0);
          expect_report(evt, seq, late, 1'b1);
          expect_update(evt, seq, late);
        end
        EVT_IMPLIED: begin
          expect_report(evt, seq, late, 1'b0);
          expect_update(evt, seq, late);
        end
        EVT_LEVEL, EVT_AUCTION, EVT_PHASE, EVT_REFERENCE, EVT_IMPLIED_TOP:
        expect_update(evt, seq, late);
        default: ;
      endcase
    endfunction

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------

    function void mismatch(string text, int cycle);
      errors++;
      if (errors < 20) $display("MISMATCH %s at cycle %0d", text, cycle);
    endfunction

    function void check_field(string channel, string field, logic [63:0] got, logic [63:0] want,
                              int cycle);
      if (got !== want) begin
        mismatch($sformatf("%s %s got 0x%0h expected 0x%0h", channel, field, got, want), cycle);
      end
    endfunction

    // Returns whether the fill counter must count this beat
    function logic check_report(exec_report_t got, int cycle);
      exec_report_t want;
      logic         fill;
      if (reports.size() == 0) begin
        mismatch("report beat with none expected", cycle);
        return 1'b0;
      end
      want = reports.pop_front();
      fill = counted.pop_front();
      check_field("report", "channel_seq", got.channel_seq, want.channel_seq, cycle);
      check_field("report", "global_seq", got.global_seq, want.global_seq, cycle);
      check_field("report", "rpt_type", 64'(got.rpt_type), 64'(want.rpt_type), cycle);
      check_field("report", "reason", 64'(got.reason), 64'(want.reason), cycle);
      check_field("report", "late", 64'(got.late), 64'(want.late), cycle);
      check_field("report", "side", 64'(got.side), 64'(want.side), cycle);
      check_field("report", "aggressor", 64'(got.aggressor), 64'(want.aggressor), cycle);
      check_field("report", "session", 64'(got.session), 64'(want.session), cycle);
      check_field("report", "instrument", 64'(got.instrument), 64'(want.instrument), cycle);
      check_field("report", "order_id", 64'(got.order_id), 64'(want.order_id), cycle);
      check_field("report", "quantity", 64'(got.quantity), 64'(want.quantity), cycle);
      check_field("report", "tail", 64'(got.tail.client.client_id), 64'(want.tail.client.client_id),
                  cycle);
      check_field("report", "reserved", 64'(got.tail.client.reserved),
                  64'(want.tail.client.reserved), cycle);
      return fill;
    endfunction

    function void check_update(md_update_t got, int cycle);
      md_update_t want;
      if (updates.size() == 0) begin
        mismatch("market-data beat with none expected", cycle);
        return;
      end
      want = updates.pop_front();
      check_field("md", "channel_seq", got.channel_seq, want.channel_seq, cycle);
      check_field("md", "global_seq", got.global_seq, want.global_seq, cycle);
      check_field("md", "md_type", 64'(got.md_type), 64'(want.md_type), cycle);
      check_field("md", "late", 64'(got.late), 64'(want.late), cycle);
      check_field("md", "side", 64'(got.side), 64'(want.side), cycle);
      check_field("md", "instrument", 64'(got.instrument), 64'(want.instrument), cycle);
      check_field("md", "price", 64'(got.price), 64'(want.price), cycle);
      check_field("md", "quantity", 64'(got.quantity), 64'(want.quantity), cycle);
      check_field("md", "phase", 64'(got.phase), 64'(want.phase), cycle);
      check_field("md", "imbalance", 64'(got.imbalance), 64'(want.imbalance), cycle);
      check_field("md", "auction", 64'(got.auction), 64'(want.auction), cycle);
      check_field("md", "implied", 64'(got.implied), 64'(want.implied), cycle);
      check_field("md", "reserved", 64'(got.reserved), 64'(want.reserved), cycle);
      if (want.md_type == MD_IMPLIED) check_top(md_implied_t'(got), md_implied_t'(want), cycle);
    endfunction

    // The same bits again, named as the implied top layout names them
    function void check_top(md_implied_t got, md_implied_t want, int cycle);
      check_field("top", "first", 64'(got.pair.first), 64'(want.pair.first), cycle);
      check_field("top", "two", 64'(got.pair.two), 64'(want.pair.two), cycle);
      check_field("top", "second", 64'(got.pair.second), 64'(want.pair.second), cycle);
      check_field("top", "reserved", 64'(got.reserved), 64'(want.reserved), cycle);
    endfunction

  endclass

  // ==========================================================================
  // Message generator
  // ==========================================================================

  // Source 0 is the direct path, source l + 1 is lane l
  class merger_stimulus;

    event_t                      source_queue  [NUM_SOURCES] [$];
    order_entry_t                order_queue   [          $];
    logic            [SEQ_W-1:0] next_seq;
    logic            [SEQ_W-1:0] base_seq;
    int                          messages_made;
    merger_reference             reference;
    logic                        implied;
    logic                        wrap;

    function new(merger_reference reference);
      this.reference = reference;
      messages_made  = 0;
      next_seq       = '0;
      base_seq       = '0;
      implied        = 1'b0;
      wrap           = 1'b0;
    endfunction

    // With wrap set, every segment starts a few hundred numbers short of
    // 2^64, so its numbers step from 2^64 - 1 to 0 in mid-traffic
    function void clear();
      for (int s = 0; s < NUM_SOURCES; s++) source_queue[s].delete();
      order_queue.delete();
      next_seq = wrap ? -SEQ_W'($urandom_range(WRAP_LEAD, 8)) : SEQ_W'({$urandom, $urandom});
      base_seq = next_seq;
    endfunction

    // Every field holds random bits, so a field the merger must clear shows
    function event_t random_event(logic [3:0] kind, logic last);
      event_t evt;
      evt = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      evt.kind = kind;
      evt.last = last;
      return evt;
    endfunction

    function logic [3:0] random_kind(int source);
      if (source == 0) begin
        case ($urandom_range(
            4
        ))
          0: return EVT_REJECT;
          1: return EVT_CONTROL_ACK;
          2: return EVT_MASS_ACK;
          3: return EVT_PHASE;
          default: return EVT_REFERENCE;
        endcase
      end
      if (implied && ($urandom_range(3) == 0)) begin
        return ($urandom_range(2) == 0) ? EVT_IMPLIED_TOP : EVT_IMPLIED;
      end
      case ($urandom_range(
          9
      ))
        0: return EVT_ACK;
        1: return EVT_REJECT;
        2, 3: return EVT_FILL;
        4: return EVT_CANCELLED;
        5: return EVT_REPLACED;
        6, 7: return EVT_LEVEL;
        8: return EVT_AUCTION;
        default: return EVT_NONE;
      endcase
    endfunction

    // Adds one message: its order entry, its events on each named source and
    // the beats the reference expects, in drain order. Source long_source
    // gets long_events events.
    // Most implied fills come as the lane gives them, the aggressor and its
    // two sources. The rest are lone events with a random aggressor bit.
    function void add_events(ref event_t events[$], input logic [3:0] kind);
      event_t evt;
      if ((kind == EVT_IMPLIED) && ($urandom_range(3) != 0)) begin
        for (int k = 0; k < 3; k++) begin
          evt           = random_event(kind, 1'b0);
          evt.aggressor = k == 0;
          events.push_back(evt);
        end
      end else begin
        events.push_back(random_event(kind, 1'b0));
      end
    endfunction

    function void add_message(logic direct, logic [NUM_LANES-1:0] lanes, int max_events,
                              int long_source, int long_events);
      order_entry_t entry;
      logic [NUM_SOURCES-1:0] sources;
      int count;
      event_t events[$];

      entry        = '0;
      entry.seq    = next_seq;
      entry.late   = $urandom_range(7) == 0;
      entry.direct = direct;
      entry.lanes  = lanes;
      order_queue.push_back(entry);
      sources = {lanes, direct};

      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (sources[s]) begin
          count = (s == long_source) ? long_events : 1 + $urandom_range(max_events - 1);

          // A source with nothing to say gives a lone end mark
          if ((s != long_source) && ($urandom_range(9) == 0)) begin
            count = 0;
          end
          if (count == 0) begin
            source_queue[s].push_back(random_event(EVT_NONE, 1'b1));
          end

          events.delete();
          for (int i = 0; i < count; i++) begin
            add_events(events, random_kind(s));
          end
          if (events.size() != 0) begin
            events[$].last = 1'b1;
          end
          foreach (events[i]) begin
            source_queue[s].push_back(events[i]);
            reference.expect_event(events[i], entry.seq, entry.late);
          end
        end
      end

      next_seq = next_seq + 1 + (($urandom_range(15) == 0) ? $urandom_range(5) : 0);
      messages_made++;
    endfunction

    function void add_random_message(int max_events);
      logic direct;
      logic [NUM_LANES-1:0] lanes;
      do begin
        direct = $urandom_range(2) == 0;
        case ($urandom_range(
            3
        ))
          0: lanes = '0;
          1, 2: lanes = NUM_LANES'(1 << $urandom_range(NUM_LANES - 1));
          default: lanes = NUM_LANES'($urandom);
        endcase
      end while (!direct && (lanes == '0));
      add_message(direct, lanes, max_events, -1, 0);
    endfunction

  endclass

endpackage
