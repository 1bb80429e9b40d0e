// ============================================================================
// hsm_mirror.sv : mirror link, record source and interval close
// ============================================================================

module hsm_mirror
  import hsm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          hsm_seq_if.mirror           released,
          hsm_seq_if.sequencer        sequenced,
          hsm_mirror_if.mirror        engine,
          hsm_mirror_digest_if.mirror link,
          hsm_mirror_stream_if.source out,
          hsm_mirror_stream_if.sink   in,
          hsm_cfg_if.mirror           cfg,
          hsm_stat_if.mirror          stat
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int IN_DEPTH = 2;
  localparam int IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int REMAIN_W = 16;
  localparam int SEQ_PIECE = 16;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    mir_user_t         user;
  } mir_beat_t;

  localparam int MIR_BEAT_W = $bits(mir_beat_t);

  // Decrement without a carry chain, each bit turning over when all bits
  // below it are zero
  function automatic logic [SEQ_W-1:0] decrement(logic [SEQ_W-1:0] value);
    logic [SEQ_W-1:0] result;
    for (int i = 0; i < SEQ_W; i++) begin
      result[i] = value[i] ^ !(|(value & ((SEQ_W'(1) << i) - SEQ_W'(1))));
    end
    return result;
  endfunction

  // ==========================================================================
  // Mode
  // ==========================================================================

  logic primary;
  logic standby;

  assign primary = cfg.mir_mode == MIR_PRIMARY;
  assign standby = cfg.mir_mode == MIR_STANDBY;

  // ==========================================================================
  // Shared state
  // ==========================================================================

  logic                              inflight_valid_q;
  seq_msg_t                          inflight_q;
  logic     [              TS_W-1:0] inflight_ts_q;
  logic                              standby_fire;
  logic                              release_fire;
  logic                              record_push;
  logic     [             SEQ_W-1:0] last_released_q;
  logic     [MIR_INTERVAL_NUM_W-1:0] interval_q;
  logic                              standby_boundary_push;

  assign release_fire = released.fire;
  assign record_push  = primary && release_fire;
  assign standby_fire = sequenced.fire && inflight_valid_q;

  // Sequence number of the last record released to journal and router, one
  // below the base until the first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_released_q <= '1;
    end else if (cfg.seq_base_load) begin
      last_released_q <= decrement(cfg.seq_base);
    end else if (sequenced.fire && (primary || standby)) begin
      last_released_q <= sequenced.data.seq;
    end
  end

  // ==========================================================================
  // Interval count and idle close (PRIMARY)
  // ==========================================================================

  logic          [   REMAIN_W-1:0] interval_mask;
  logic          [   REMAIN_W-1:0] remaining_q;
  logic                            last_q;
  logic                            empty_q;
  logic          [ MIR_IDLE_W-1:0] idle_q;
  logic          [ MIR_IDLE_W-1:0] idle_next;
  logic                            ripe_q;
  logic                            ripe_next;
  logic                            close_pending_q;
  mir_boundary_t                   boundary_q;
  logic                            close_decide;
  logic                            count_close;
  logic                            close_now;
  logic                            primary_boundary_valid;
  logic                            boundary_push;
  logic          [OUT_COUNT_W-1:0] out_count;

  // Records of an interval less one
  for (genvar i = 0; i < REMAIN_W; i++) begin : g_mask
    assign interval_mask[i] = MIR_INTERVAL_LOG2_W'(i) < cfg.mir_interval;
  end

  // An idle close is decided only while no release is offered, so it never
  // withdraws one
  assign close_decide = primary && !empty_q && !close_pending_q && !released.valid && ripe_q;
  assign count_close = record_push && last_q;
  assign close_now = count_close || close_decide;

  assign primary_boundary_valid = primary && close_pending_q && (out_count < OUT_COUNT_W'(OUT_DEPTH));
  assign boundary_push = primary_boundary_valid && link.boundary_ready;

  always_comb begin
    idle_next = idle_q;
    if (record_push || close_now || empty_q) begin
      idle_next = '0;
    end else if (idle_q != '1) begin
      idle_next = idle_q + 1'b1;
    end
  end

  assign ripe_next = primary && !close_now && !empty_q && !record_push && (idle_next >= cfg.mir_idle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q     <= '0;
      last_q          <= 1'b0;
      empty_q         <= 1'b1;
      idle_q          <= '0;
      ripe_q          <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      if (close_now || (empty_q && (remaining_q != interval_mask))) begin
        remaining_q <= interval_mask;
        last_q      <= interval_mask == '0;
      end else if (record_push) begin
        remaining_q <= remaining_q - 1'b1;
        last_q      <= remaining_q == REMAIN_W'(1);
      end

      if (!primary || close_now) begin
        if (!empty_q) begin
          empty_q <= 1'b1;
        end
      end else if (record_push) begin
        empty_q <= 1'b0;
      end

      if (idle_next != idle_q) begin
        idle_q <= idle_next;
      end
      if (ripe_next != ripe_q) begin
        ripe_q <= ripe_next;
      end

      if (!primary) begin
        if (close_pending_q) begin
          close_pending_q <= 1'b0;
        end
      end else if (close_now) begin
        close_pending_q <= 1'b1;
      end else if (boundary_push) begin
        close_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      boundary_q.interval <= interval_q;
      boundary_q.last_seq <= count_close ? released.data.seq : last_released_q;
    end
  end

  // Next boundary number, shared by both roles, so a primary after failover
  // numbers on from the last boundary it received
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_q <= '0;
    end else if (boundary_push || standby_boundary_push) begin
      interval_q <= interval_q + 1'b1;
    end
  end

  // ==========================================================================
  // Release gate (PRIMARY)
  // ==========================================================================

  // A release needs room for its record, for the boundary it closes and for
  // a boundary still waiting to be queued. The same test gates the pop in
  // the sequencer, which pops only into an empty output register, so a
  // message it shows always passes.
  logic [OUT_COUNT_W:0] release_need;
  logic                 release_room;
  logic                 pass;

  assign release_need = (OUT_COUNT_W + 1)'(1) + (OUT_COUNT_W + 1)'(close_pending_q)
      + (OUT_COUNT_W + 1)'(last_q);
  assign release_room = ({1'b0, out_count} + release_need) <= (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign pass = !standby && !inflight_valid_q && (!primary ||
      ((!close_pending_q || boundary_push) && !(close_pending_q && last_q) && release_room &&
       (!last_q || link.boundary_ready) && !close_decide));

  assign released.journal_ready = sequenced.journal_ready && pass;
  assign released.router_ready = sequenced.router_ready && pass;

  // ==========================================================================
  // Mirror-out queue (PRIMARY)
  // ==========================================================================

  logic                        own_room;
  logic                        own_push;
  logic                        out_push;
  mir_beat_t                   out_in;
  mir_beat_t                   out_head;
  logic                        out_valid;
  logic                        out_pop;
  logic                        out_space;
  logic                        waiting_q;
  mir_beat_t                   out_slot        [OUT_DEPTH];
  logic        [OUT_PTR_W-1:0] out_write_ptr;
  logic        [OUT_PTR_W-1:0] out_read_ptr;
  logic        [OUT_PTR_W-1:0] out_shown_ptr;
  logic                        out_write;
  logic                        out_read;
  logic                        out_read_step;
  logic                        out_drained;
  mir_beat_t                   record_beat;
  mir_beat_t                   boundary_beat;
  mir_beat_t                   digest_beat;
  mir_digest_t                 boundary_fields;

  // An own digest leaves room for a waiting boundary and for the release it
  // could meet. It is not held back by a waiting boundary, because the
  // digest unit frees its boundary queue only once its held digest leaves.
  assign own_room = ({1'b0, out_count} + (OUT_COUNT_W + 1)'(2) + (OUT_COUNT_W + 1)'(close_pending_q)
      + (OUT_COUNT_W + 1)'(last_q)) <= (OUT_COUNT_W + 1)'(OUT_DEPTH);
  assign link.own_ready = !primary || (!boundary_push && !(released.valid && pass) && own_room);
  assign own_push = primary && link.own_valid && link.own_ready;

  always_comb begin
    record_beat.data           = released.data.msg;
    record_beat.user.key_ts    = released.key_ts;
    record_beat.user.priv_firm = released.data.priv_firm;
    record_beat.user.firm      = released.data.firm;
    record_beat.user.port      = released.data.port;
    record_beat.user.kind      = MIR_RECORD;

    boundary_fields            = '0;
    boundary_fields.interval   = boundary_q.interval;
    boundary_fields.last_seq   = boundary_q.last_seq;
    boundary_beat.data         = boundary_fields;
    boundary_beat.user         = '0;
    boundary_beat.user.kind    = MIR_BOUNDARY;

    digest_beat.data           = link.own;
    digest_beat.user           = '0;
    digest_beat.user.kind      = MIR_DIGEST;
  end

  // Release side first; the gates above keep the three writers apart
  assign out_push = record_push || boundary_push || own_push;
  assign out_in   = record_push ? record_beat : (boundary_push ? boundary_beat : digest_beat);

  // After a detach the queue is never popped again, so the beats behind the
  // one on show are dropped without the bus changing
  assign out_pop  = out.tready && primary;

  // Written out here rather than through the FIFO wrapper, because outside
  // PRIMARY the bus must reach a slot behind the read pointer
  assign out_space = out_count < OUT_COUNT_W'(OUT_DEPTH);
  assign out_valid = out_count != '0;
  assign out_write = out_push && out_space;
  assign out_read  = out_valid && out_pop;

  // While the queue is empty the read pointer stays on the last beat taken,
  // and the first write steps past it
  assign out_read_step = out_read ? (out_count != OUT_COUNT_W'(1)) || out_write
                                  : out_write && out_drained;

  // Storage
  always_ff @(posedge clk) begin
    if (out_write) begin
      out_slot[out_write_ptr] <= out_in;
    end
  end

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_write_ptr <= '0;
      out_read_ptr  <= '0;
      out_count     <= '0;
      out_drained   <= 1'b0;
    end else begin
      if (out_write) begin
        out_write_ptr <= (out_write_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_write_ptr + 1'b1;
      end
      if (out_read_step) begin
        out_read_ptr <= (out_read_ptr == OUT_PTR_W'(OUT_DEPTH - 1)) ? '0 : out_read_ptr + 1'b1;
      end
      if (out_write || out_read) begin
        out_drained <= !out_write && (out_count == OUT_COUNT_W'(1));
      end
      if (out_write != out_read) begin
        out_count <= out_write ? out_count + 1'b1 : out_count - 1'b1;
      end
    end
  end

  // Slot on show in PRIMARY. The last PRIMARY cycle can step the read
  // pointer, by a transfer or by a write into the empty queue, so outside
  // PRIMARY the bus shows this slot instead. No write reaches it any more,
  // and it holds the beat still offered or the last one taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_shown_ptr <= '0;
    end else if (primary && out_valid && (out_shown_ptr != out_read_ptr)) begin
      out_shown_ptr <= out_read_ptr;
    end
  end

  assign out_head = out_slot[primary ? out_read_ptr : out_shown_ptr];

  // A beat on show stays on show until taken, whatever the mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (waiting_q != (out.tvalid && !out.tready)) begin
      waiting_q <= out.tvalid && !out.tready;
    end
  end

  assign out.tvalid = rst_n && out_valid && (primary || waiting_q);
  assign out.tdata  = out_head.data;
  assign out.tuser  = out_head.user;
  assign out.tlast  = 1'b1;

  // ==========================================================================
  // Record-taken gate
  // ==========================================================================

  logic [SEQ_W-1:0] taken_q;
  logic             taken_step;

  // A standby counts its own releases too, so the gate closes on the right
  // number after failover. A beat taken always sits at the read pointer,
  // outside PRIMARY too.
  assign taken_step = (out.tvalid && out.tready && (out_slot[out_read_ptr].user.kind == MIR_RECORD))
      || standby_fire;

  for (genvar k = 0; k < SEQ_W / SEQ_PIECE; k++) begin : g_taken_piece
    logic carry;

    if (k == 0) begin : g_first
      assign carry = 1'b1;
    end else begin : g_upper
      assign carry = &taken_q[SEQ_PIECE*k-1:0];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_q[SEQ_PIECE*k+:SEQ_PIECE] <= '0;
      end else if (cfg.seq_base_load) begin
        taken_q[SEQ_PIECE*k+:SEQ_PIECE] <= cfg.seq_base[SEQ_PIECE*k+:SEQ_PIECE];
      end else if (taken_step && carry) begin
        taken_q[SEQ_PIECE*k+:SEQ_PIECE] <= taken_q[SEQ_PIECE*k+:SEQ_PIECE] + 1'b1;
      end
    end
  end

  assign engine.gate      = primary;
  assign engine.taken_seq = taken_q;

  // ==========================================================================
  // Mirror-in queue and decode (STANDBY)
  // ==========================================================================

  logic                                 link_error_q;
  link_cause_e                          link_cause_q;
  logic                                 accept_in;
  logic                                 discard_in;
  logic                                 in_ready;
  logic                                 in_push;
  logic                                 in_discard;
  logic                                 in_valid;
  logic                                 in_pop;
  mir_beat_t                            in_beat;
  mir_beat_t                            in_head;
  logic                                 in_record;
  seq_msg_t                             record_in;
  mir_digest_t                          head_fields;
  logic                                 decode_on;
  logic                                 head_record;
  logic                                 head_boundary;
  logic                                 head_digest;
  logic                                 head_unknown;
  logic        [             SEQ_W-1:0] expected_last;
  logic                                 boundary_order_ok;
  logic                                 boundary_seq_ok;
  logic                                 digest_order_ok;
  logic        [MIR_INTERVAL_NUM_W-1:0] digest_expected_q;
  logic                                 record_load;
  logic                                 standby_boundary_valid;
  logic                                 received_push;
  logic                                 error_now;
  link_cause_e                          error_cause;
  logic                                 discard_pop;
  logic        [        IN_COUNT_W-1:0] in_count;
  logic        [        IN_COUNT_W-1:0] records_in_q;

  // Beats wait in the queue only in a standby without LINK_ERROR; every
  // other beat is taken and dropped once the queue has drained
  assign accept_in  = standby && !link_error_q && cfg.run;
  assign discard_in = (!standby || link_error_q) && !in_valid;
  assign in.tready  = rst_n && ((accept_in && in_ready) || discard_in);
  assign in_push    = in.tvalid && in.tready && accept_in;
  assign in_discard = in.tvalid && in.tready && !accept_in;
  assign in_beat    = {in.tdata, in.tuser};
  assign in_record  = in_beat.user.kind == MIR_RECORD;

  hsm_fifo_flop #(
      .WIDTH(MIR_BEAT_W),
      .DEPTH(IN_DEPTH)
  ) u_in_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_push),
      .in_ready (in_ready),
      .in_data  (in_beat),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data (in_head),
      .count    (in_count)
  );

  assign head_fields = in_head.data;
  assign decode_on = standby && !link_error_q && in_valid;
  assign head_record = decode_on && (in_head.user.kind == MIR_RECORD);
  assign head_boundary = decode_on && (in_head.user.kind == MIR_BOUNDARY);
  assign head_digest = decode_on && (in_head.user.kind == MIR_DIGEST);
  assign head_unknown = decode_on && (in_head.user.kind == MIR_UNKNOWN);

  // A boundary may pass while its last record is still in flight
  assign expected_last = inflight_valid_q ? inflight_q.seq : last_released_q;
  assign boundary_order_ok = head_fields.interval == interval_q;
  assign boundary_seq_ok = head_fields.last_seq == expected_last;
  assign digest_order_ok = head_fields.interval == digest_expected_q;

  assign record_load = head_record && !inflight_valid_q;
  assign standby_boundary_valid = head_boundary && boundary_order_ok && boundary_seq_ok;
  assign standby_boundary_push = standby_boundary_valid && link.boundary_ready;
  assign link.received_valid = head_digest && digest_order_ok;
  assign link.received = head_fields;
  assign received_push = link.received_valid && link.received_ready;

  // A link error waits for the record in flight, so every record ahead of
  // the faulty beat is released and none behind it
  assign error_now = !inflight_valid_q && (head_unknown ||
      (head_boundary && !(boundary_order_ok && boundary_seq_ok)) ||
      (head_digest && !digest_order_ok));

  always_comb begin
    if (head_unknown) begin
      error_cause = LINK_UNKNOWN_KIND;
    end else if (head_digest) begin
      error_cause = LINK_DIGEST_ORDER;
    end else if (!boundary_order_ok) begin
      error_cause = LINK_BOUNDARY_ORDER;
    end else begin
      error_cause = LINK_BOUNDARY_SEQ;
    end
  end

  assign discard_pop = in_valid && (!standby || link_error_q);
  assign in_pop = record_load || standby_boundary_push || received_push || error_now || discard_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_error_q      <= 1'b0;
      link_cause_q      <= LINK_NONE;
      digest_expected_q <= '0;
      records_in_q      <= '0;
    end else begin
      if (error_now) begin
        link_error_q <= 1'b1;
        link_cause_q <= error_cause;
      end
      if (received_push) begin
        digest_expected_q <= digest_expected_q + 1'b1;
      end
      if ((in_push && in_record) != (in_pop && (in_head.user.kind == MIR_RECORD))) begin
        records_in_q <= (in_push && in_record) ? records_in_q + 1'b1 : records_in_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Record in flight (STANDBY)
  // ==========================================================================

  // A record loads only into an empty register, one cycle after the last
  // one left, so it takes the number that record left behind and records
  // leave at most every second cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_valid_q <= 1'b0;
    end else if (record_load || standby_fire) begin
      inflight_valid_q <= record_load;
    end
  end

  always_comb begin
    record_in.seq       = engine.next_seq;
    record_in.port      = in_head.user.port;
    record_in.priv_firm = in_head.user.priv_firm;
    record_in.firm      = in_head.user.firm;
    record_in.msg       = in_head.data;
    record_in.injected  = record_in.msg.injected;
  end

  always_ff @(posedge clk) begin
    if (record_load) begin
      inflight_q    <= record_in;
      inflight_ts_q <= in_head.user.key_ts;
    end
  end

  // Journal and router see the record in flight until a release follows,
  // so the bus changes only with a new message
  logic shown_inflight_q;
  logic show_inflight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_inflight_q <= 1'b0;
    end else if (record_load) begin
      shown_inflight_q <= 1'b1;
    end else if (released.valid && shown_inflight_q) begin
      shown_inflight_q <= 1'b0;
    end
  end

  assign show_inflight    = shown_inflight_q && !released.valid;
  assign sequenced.valid  = inflight_valid_q || (released.valid && pass);
  assign sequenced.data   = show_inflight ? inflight_q : released.data;
  assign sequenced.key_ts = show_inflight ? inflight_ts_q : released.key_ts;

  // Session replay to the ingress units
  port_entry_t replay_entry;

  always_comb begin
    replay_entry.key_ts    = inflight_ts_q;
    replay_entry.injected  = inflight_q.injected;
    replay_entry.priv_firm = inflight_q.priv_firm;
    replay_entry.firm      = inflight_q.firm;
    replay_entry.msg       = inflight_q.msg;
  end

  assign engine.standby      = standby;
  assign engine.replay_valid = standby_fire;
  assign engine.replay_port  = inflight_q.port;
  assign engine.replay       = replay_entry;
  assign engine.failover     = cfg.mir_failover;

  // ==========================================================================
  // Boundaries to the digest unit
  // ==========================================================================

  mir_boundary_t head_boundary_fields;

  assign head_boundary_fields.interval = head_fields.interval;
  assign head_boundary_fields.last_seq = head_fields.last_seq;
  assign link.boundary_valid           = primary_boundary_valid || standby_boundary_valid;
  assign link.boundary                 = primary ? boundary_q : head_boundary_fields;

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  logic started_q;
  logic in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (!started_q && (sequenced.fire || (in_push && in_record))) begin
      started_q <= 1'b1;
    end
  end

  assign in_flight = inflight_valid_q || (records_in_q != '0);

  assign cfg.mir_started = started_q;
  assign cfg.mir_in_flight = in_flight;
  assign cfg.mir_idle_state = !in_flight && !in_valid
      && (!primary || (!out_valid && !close_pending_q && empty_q));
  assign cfg.mir_link_error = link_error_q;
  assign cfg.mir_link_cause = link_cause_q;

  assign stat.mir_record = record_push || standby_fire;
  assign stat.mir_discard = in_discard || discard_pop;

endmodule
