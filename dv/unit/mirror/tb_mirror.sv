// ============================================================================
// tb_mirror.sv : mirror unit against the link rules, directed and random
// ============================================================================

module tb_mirror;

  import hsm_pkg::*;

  localparam int MAX_CYCLES = 200000;
  // SEQ_BASE below a 32-bit carry, or as +BASE gives it
  logic [SEQ_W-1:0] base = 64'h0000_0001_FFFF_FFF0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  hsm_seq_if released ();
  hsm_seq_if sequenced ();
  hsm_mirror_if engine ();
  hsm_mirror_digest_if link ();
  hsm_mirror_stream_if out_if ();
  hsm_mirror_stream_if in_if ();
  hsm_cfg_if cfg ();
  hsm_stat_if stat ();

  hsm_mirror u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .released (released),
      .sequenced(sequenced),
      .engine   (engine),
      .link     (link),
      .out      (out_if),
      .in       (in_if),
      .cfg      (cfg),
      .stat     (stat)
  );

  // Settings
  logic        run = 1'b0;
  logic [ 1:0] mode = MIR_OFF;
  logic [ 4:0] interval_log2 = 5'd2;
  logic [15:0] idle_cycles = 16'd3;
  logic        seq_base_load = 1'b0;
  logic        detach = 1'b0;
  logic        failover = 1'b0;

  assign cfg.run           = run;
  assign cfg.seq_base      = base;
  assign cfg.seq_base_load = seq_base_load;
  assign cfg.mir_mode      = mode;
  assign cfg.mir_quiet     = 1'b0;
  assign cfg.mir_interval  = interval_log2;
  assign cfg.mir_idle      = idle_cycles;
  assign cfg.mir_detach    = detach;
  assign cfg.mir_failover  = failover;

  // Rates in percent
  int release_rate = 100;
  int sink_rate = 100;
  int out_rate = 100;
  int in_rate = 100;
  int boundary_rate = 100;
  int received_rate = 100;
  int own_rate = 0;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic fail(string text);
    errors++;
    $error("%0t: %s", $time, text);
  endtask

  // ==========================================================================
  // Sequencer model: pops into an empty register with both readies high
  // ==========================================================================

  logic     [SEQ_W-1:0] next_seq;
  logic                 want_q;
  logic                 pop;
  int                   to_release = 0;
  logic                 out_valid_q;
  seq_msg_t             out_data_q;
  logic     [ TS_W-1:0] out_ts_q;

  assign pop = rst_n && run && !engine.standby && !out_valid_q && want_q && (to_release > 0)
      && released.journal_ready && released.router_ready;

  function automatic seq_msg_t random_message(logic [SEQ_W-1:0] seq);
    seq_msg_t data;
    for (int w = 0; w < MSG_W / 32; w++) begin
      data.msg[32*w+:32] = $urandom;
    end
    data.seq       = seq;
    data.port      = PORT_W'($urandom);
    data.priv_firm = 1'($urandom);
    data.firm      = FIRM_W'($urandom);
    data.injected  = data.msg.injected;
    return data;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      next_seq    <= '0;
      want_q      <= 1'b0;
    end else begin
      want_q <= $urandom_range(99) < release_rate;
      if (seq_base_load) begin
        next_seq <= base;
      end else if (pop || engine.replay_valid) begin
        next_seq <= next_seq + 1'b1;
      end
      if (pop) begin
        out_valid_q <= 1'b1;
        out_data_q  <= random_message(next_seq);
        out_ts_q    <= {$urandom, $urandom};
        to_release--;
      end else if (released.fire) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign released.valid  = out_valid_q && rst_n;
  assign released.data   = out_data_q;
  assign released.key_ts = out_ts_q;
  assign engine.next_seq = next_seq;

  // Journal and router
  logic journal_ready_q;
  logic router_ready_q;

  always @(posedge clk) begin
    journal_ready_q <= rst_n && ($urandom_range(99) < sink_rate);
    router_ready_q  <= rst_n && ($urandom_range(99) < sink_rate);
  end

  assign sequenced.journal_ready = journal_ready_q;
  assign sequenced.router_ready  = router_ready_q;

  // ==========================================================================
  // Digest unit model
  // ==========================================================================

  logic        boundary_ready_q;
  logic        received_ready_q;
  logic        own_valid_q;
  mir_digest_t own_q;

  // The boundary queue holds four and loses room only to the mirror. In the
  // coupled model, as in the digest unit, an interval leaves the queue only
  // into a free held digest, which then waits for the mirror-out queue.
  int          boundary_count;
  bit          coupled = 1'b0;
  logic        boundary_pop;
  logic        own_free;
  logic        pop_chance_q;

  always @(posedge clk) begin
    pop_chance_q <= $urandom_range(99) < boundary_rate;
  end

  assign own_free = !own_valid_q || link.own_ready;
  assign boundary_pop = (boundary_count != 0) && pop_chance_q && (!coupled || own_free);

  always @(posedge clk) begin
    if (!rst_n) begin
      boundary_count <= 0;
    end else begin
      boundary_count <= boundary_count + int'(link.boundary_valid && link.boundary_ready)
          - int'(boundary_pop);
    end
  end

  assign boundary_ready_q = rst_n && (boundary_count < 4);

  always @(posedge clk) begin
    received_ready_q <= rst_n && ($urandom_range(99) < received_rate);
    if (!rst_n) begin
      own_valid_q <= 1'b0;
    end else if (own_free) begin
      own_valid_q <= (mode == MIR_PRIMARY) && (coupled ? boundary_pop : ($urandom_range(
          999
      ) < own_rate));
      own_q <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    end
  end

  assign link.boundary_ready = boundary_ready_q;
  assign link.received_ready = received_ready_q;
  assign link.own_valid      = own_valid_q;
  assign link.own            = own_q;

  // Mirror out sink
  logic out_ready_q;

  always @(posedge clk) begin
    out_ready_q <= $urandom_range(99) < out_rate;
  end

  assign out_if.tready = out_ready_q;

  // ==========================================================================
  // Mirror-in source
  // ==========================================================================

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    mir_user_t         user;
  } beat_t;

  beat_t in_queue[$];
  logic  in_valid_q;
  beat_t in_beat_q;
  int    in_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sent    <= 0;
    end else begin
      if (in_if.tvalid && in_if.tready) begin
        in_sent++;
      end
      if (!in_valid_q || in_if.tready) begin
        if ((in_queue.size() != 0) && ($urandom_range(99) < in_rate)) begin
          in_valid_q <= 1'b1;
          in_beat_q  <= in_queue.pop_front();
        end else begin
          in_valid_q <= 1'b0;
        end
      end
    end
  end

  assign in_if.tvalid = in_valid_q;
  assign in_if.tdata  = in_beat_q.data;
  assign in_if.tuser  = in_beat_q.user;
  assign in_if.tlast  = 1'b1;

  // ==========================================================================
  // Monitors
  // ==========================================================================

  typedef struct {
    seq_msg_t        data;
    logic [TS_W-1:0] key_ts;
    int              fire_cycle;
    logic            could_close;
    logic            primary;
  } fired_t;

  fired_t        fired             [$];
  beat_t         out_beats         [$];
  mir_digest_t   own_sent          [$];
  mir_boundary_t link_bounds       [$];
  mir_digest_t   link_digests      [$];
  int            standby_fires;
  int            last_standby_fire;
  int            record_strobes;
  int            discard_strobes;
  int            failover_strobes;
  int            since_fire;
  logic          could_close;
  logic          shown_q;
  beat_t         shown_beat_q;
  logic          taken_any_q;
  beat_t         taken_beat_q;
  logic          took_q;
  logic          wrote_q;
  int            queued_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_fire  <= 0;
      could_close <= 1'b0;
      shown_q     <= 1'b0;
      taken_any_q <= 1'b0;
    end else begin
      // Same-cycle pass in OFF and PRIMARY
      if (released.fire != (sequenced.fire && (mode != MIR_STANDBY))) begin
        fail("sequencer release and journal take differ");
      end
      if (released.fire && (sequenced.data != released.data || sequenced.key_ts != released.key_ts)) begin
        fail("release not passed unchanged");
      end
      if (released.fire) begin
        fired.push_back('{released.data, released.key_ts, cycle, could_close, mode == MIR_PRIMARY});
        since_fire  <= 0;
        could_close <= 1'b0;
      end else begin
        since_fire <= since_fire + 1;
        if (!released.valid && since_fire >= idle_cycles) begin
          could_close <= 1'b1;
        end
      end

      // Mirror out
      if (shown_q && (!out_if.tvalid || ({out_if.tdata, out_if.tuser} != shown_beat_q))) begin
        fail("mirror-out beat withdrawn or changed before TREADY");
      end
      shown_q      <= out_if.tvalid && !out_if.tready;
      shown_beat_q <= {out_if.tdata, out_if.tuser};
      if (out_if.tvalid && out_if.tready) begin
        out_beats.push_back({out_if.tdata, out_if.tuser});
        taken_any_q  <= 1'b1;
        taken_beat_q <= {out_if.tdata, out_if.tuser};
      end
      if (!out_if.tvalid && taken_any_q && ({out_if.tdata, out_if.tuser} != taken_beat_q)) begin
        fail("mirror-out bus differs from the last transfer while TVALID is low");
      end
      took_q   <= out_if.tvalid && out_if.tready;
      wrote_q  <= u_dut.out_push;
      queued_q <= int'(u_dut.out_count);
      if (link.own_valid && link.own_ready && (mode == MIR_PRIMARY)) begin
        own_sent.push_back(link.own);
      end
      if (link.boundary_valid && link.boundary_ready) begin
        link_bounds.push_back(link.boundary);
      end
      if (link.received_valid && link.received_ready) begin
        link_digests.push_back(link.received);
      end

      // Standby releases
      if (sequenced.fire && (mode == MIR_STANDBY)) begin
        if (standby_fires != 0 && cycle - last_standby_fire < 2) begin
          fail("standby records closer than two cycles");
        end
        standby_fires++;
        last_standby_fire = cycle;
      end
      if (engine.replay_valid != (sequenced.fire && (mode == MIR_STANDBY))) begin
        fail("replay strobe differs from the standby release");
      end
      if (stat.mir_record) begin
        record_strobes++;
      end
      if (stat.mir_discard) begin
        discard_strobes++;
      end
      if (engine.failover) begin
        failover_strobes++;
      end
      if (engine.gate != (mode == MIR_PRIMARY)) begin
        fail("gate not closed exactly in PRIMARY");
      end
      if (engine.standby != (mode == MIR_STANDBY)) begin
        fail("standby flag differs from the mode");
      end
    end
  end

  // Reset closes mirror in and mirror out
  always @(posedge clk) begin
    if (!rst_n && (in_if.tready || out_if.tvalid)) begin
      fail("mirror port open during reset");
    end
  end

  // Standby expectation, filled by the stream builder
  typedef struct {
    seq_msg_t        data;
    logic [TS_W-1:0] key_ts;
  } record_t;

  record_t expect_records[$];
  int      expect_index;

  always @(posedge clk) begin
    if (rst_n && sequenced.fire && (mode == MIR_STANDBY)) begin
      if (expect_index >= expect_records.size()) begin
        fail("standby released a record it should not have");
      end else begin
        record_t want;
        want = expect_records[expect_index];
        if (sequenced.data != want.data || sequenced.key_ts != want.key_ts) begin
          fail($sformatf(
               "standby record %0d differs: seq %h want %h",
               expect_index,
               sequenced.data.seq,
               want.data.seq
               ));
        end
        if (engine.replay_port != want.data.port || engine.replay.msg != want.data.msg ||
            engine.replay.key_ts != want.key_ts || engine.replay.firm != want.data.firm ||
            engine.replay.priv_firm != want.data.priv_firm ||
            engine.replay.injected != want.data.msg.injected) begin
          fail("session replay fields differ from the record");
        end
      end
      expect_index++;
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(4);
    fired.delete();
    out_beats.delete();
    own_sent.delete();
    link_bounds.delete();
    link_digests.delete();
    in_queue.delete();
    expect_records.delete();
    expect_index      = 0;
    standby_fires     = 0;
    record_strobes    = 0;
    discard_strobes   = 0;
    failover_strobes  = 0;
    last_standby_fire = 0;
    to_release        = 0;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    seq_base_load = 1'b1;
    @(negedge clk);
    seq_base_load = 1'b0;
  endtask

  task automatic wait_until_quiet(int limit);
    int quiet;
    quiet = 0;
    for (int c = 0; c < limit && quiet < 200; c++) begin
      @(posedge clk);
      if (released.valid || out_if.tvalid || in_if.tvalid || sequenced.valid ||
          link.own_valid || (to_release > 0) || (in_queue.size() != 0) || (boundary_count != 0)) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  function automatic beat_t record_beat(seq_msg_t data, logic [TS_W-1:0] key_ts);
    beat_t beat;
    beat.data           = data.msg;
    beat.user.key_ts    = key_ts;
    beat.user.priv_firm = data.priv_firm;
    beat.user.firm      = data.firm;
    beat.user.port      = data.port;
    beat.user.kind      = MIR_RECORD;
    return beat;
  endfunction

  function automatic beat_t boundary_beat(int interval, logic [SEQ_W-1:0] last_seq);
    mir_digest_t fields;
    beat_t       beat;
    fields          = '0;
    fields.interval = interval;
    fields.last_seq = last_seq;
    beat.data       = fields;
    beat.user       = '0;
    beat.user.kind  = MIR_BOUNDARY;
    return beat;
  endfunction

  function automatic beat_t digest_beat(int interval);
    mir_digest_t fields;
    beat_t       beat;
    fields = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    fields.interval = interval;
    beat.data = fields;
    beat.user = '0;
    beat.user.kind = MIR_DIGEST;
    return beat;
  endfunction

  // ==========================================================================
  // Primary stream check
  // ==========================================================================

  // Records in release order, each exactly once; boundaries numbered from
  // first_interval, each after the last record of its interval, which holds
  // 2^INTERVAL records or ended on an idle gap; own digests in order
  task automatic check_primary_stream(int first_interval);
    int          record_index;
    int          digest_index;
    int          bound_index;
    int          in_interval;
    int          size;
    int          next_interval;
    logic        closed_by_count;
    mir_digest_t fields;
    size            = 1 << interval_log2;
    record_index    = 0;
    digest_index    = 0;
    bound_index     = 0;
    in_interval     = 0;
    next_interval   = first_interval;
    closed_by_count = 1'b0;
    foreach (out_beats[i]) begin
      fields = out_beats[i].data;
      case (out_beats[i].user.kind)
        MIR_RECORD: begin
          if (record_index >= fired.size()) begin
            fail("record on mirror out that was never released");
          end else begin
            if (out_beats[i] != record_beat(
                    fired[record_index].data, fired[record_index].key_ts
                )) begin
              fail($sformatf("record %0d on mirror out differs", record_index));
            end
            // The gap before this record allowed an idle close exactly when
            // a boundary came before it
            if (record_index > 0 && in_interval > 0 && fired[record_index].could_close) begin
              fail($sformatf("no idle close before record %0d", record_index));
            end
          end
          in_interval++;
          if (in_interval > size) begin
            fail("interval longer than 2^INTERVAL records");
          end
          record_index++;
        end
        MIR_BOUNDARY: begin
          if (in_interval == 0) begin
            fail("boundary of an empty interval");
          end
          if (fields.interval != next_interval) begin
            fail($sformatf("boundary %0d carries interval %0d", next_interval, fields.interval));
          end
          if (record_index == 0 || fields.last_seq != fired[record_index-1].data.seq) begin
            fail("boundary last_seq is not its last record");
          end
          if (fields != boundary_beat(
                  fields.interval, fields.last_seq
              ).data || out_beats[i].user != boundary_beat(
                  0, 0
              ).user) begin
            fail("boundary beat carries other fields");
          end
          if (in_interval < size && record_index < fired.size() &&
              !fired[record_index].could_close) begin
            fail($sformatf("short interval %0d closed without an idle gap", next_interval));
          end
          if (bound_index >= link_bounds.size() || link_bounds[bound_index].interval != fields.interval
              || link_bounds[bound_index].last_seq != fields.last_seq) begin
            fail("boundary to the digest unit differs from the beat");
          end
          bound_index++;
          next_interval++;
          in_interval = 0;
        end
        MIR_DIGEST: begin
          if (digest_index >= own_sent.size() || fields != own_sent[digest_index]) begin
            fail($sformatf("digest %0d on mirror out differs", digest_index));
          end
          if (out_beats[i].user != digest_beat(0).user) begin
            fail("digest beat carries a TUSER field");
          end
          digest_index++;
        end
        default: fail("beat of unknown kind on mirror out");
      endcase
    end
    if (record_index != fired.size()) begin
      fail($sformatf("%0d records released, %0d on mirror out", fired.size(), record_index));
    end
    if (digest_index != own_sent.size()) begin
      fail("own digest missing on mirror out");
    end
    if (in_interval != 0) begin
      fail("last interval never closed");
    end
    if (bound_index != link_bounds.size()) begin
      fail("boundary to the digest unit without a beat");
    end
    if (engine.taken_seq != base + fired.size()) begin
      fail($sformatf("taken_seq %h, want %h", engine.taken_seq, base + fired.size()));
    end
    if (record_strobes != fired.size()) begin
      fail("record count strobes differ from the records sent");
    end
    $display("primary: %0d records, %0d boundaries, %0d digests", record_index, bound_index,
             digest_index);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_primary(int messages, int close_rate = 70);
    mode          = MIR_PRIMARY;
    interval_log2 = 5'($urandom_range(2, 3));
    idle_cycles   = 16'($urandom_range(3, 6));
    release_rate  = 60;
    sink_rate     = 85;
    out_rate      = 50;
    boundary_rate = close_rate;
    own_rate      = 40;
    run           = 1'b1;
    to_release    = messages;
    wait_until_quiet(MAX_CYCLES);
    own_rate = 0;
    wait_until_quiet(MAX_CYCLES);
    check_primary_stream(0);
    if (!cfg.mir_idle_state || !cfg.mir_started) begin
      fail("PRIMARY not idle or not started after the stream");
    end
  endtask

  // Full rate at INTERVAL 2 and MIRROR_IDLE 3 with one digest per interval:
  // one release every second cycle
  task automatic test_rate();
    int start_cycle;
    int start_fired;
    int rate_bounds;
    mode          = MIR_PRIMARY;
    interval_log2 = 5'd2;
    idle_cycles   = 16'd3;
    run           = 1'b1;
    to_release    = 4000;
    wait_cycles(100);
    start_cycle = cycle;
    start_fired = fired.size();
    rate_bounds = link_bounds.size();
    fork
      begin
        int seen;
        seen = link_bounds.size();
        while (to_release > 0) begin
          @(posedge clk);
          if (link_bounds.size() != seen) begin
            seen = link_bounds.size();
            fork
              begin
                wait_cycles(6);
                own_rate = 1000;
                @(posedge clk iff (link.own_valid && link.own_ready));
                own_rate = 0;
              end
            join_none
          end
        end
      end
    join_none
    wait_cycles(4000);
    if (fired.size() - start_fired < 1998) begin
      fail($sformatf("%0d releases in 4000 cycles at full rate", fired.size() - start_fired));
    end
    if (link_bounds.size() - rate_bounds < 490) begin
      fail("intervals not closed by count at full rate");
    end
    $display("rate: %0d releases, %0d intervals in 4000 cycles", fired.size() - start_fired,
             link_bounds.size() - rate_bounds);
    to_release = 0;
    wait_until_quiet(MAX_CYCLES);
    disable fork;
    own_rate = 0;
    wait_until_quiet(MAX_CYCLES);
    check_primary_stream(0);
  endtask

  // Standby stream: records numbered from the base, boundaries after each
  // interval and digests of closed intervals at random places
  task automatic build_standby(int records, int fault_kind, int fault_at, output int records_before,
                               output int beats_after);
    int                  interval;
    int                  in_interval;
    int                  size;
    int                  digests_due;
    int                  digest_next;
    int                  beat_count;
    seq_msg_t            data;
    logic     [TS_W-1:0] key_ts;
    beat_t               beat;
    logic                faulted;
    size           = 1 << interval_log2;
    interval       = 0;
    in_interval    = 0;
    digests_due    = 0;
    digest_next    = 0;
    beat_count     = 0;
    faulted        = 1'b0;
    records_before = 0;
    beats_after    = 0;
    for (int r = 0; r < records; r++) begin
      data   = random_message(base + r);
      key_ts = {$urandom, $urandom};
      beat   = record_beat(data, key_ts);
      if (!faulted && fault_at >= 0 && beat_count >= fault_at) begin
        faulted = 1'b1;
        case (fault_kind)
          1: beat.user.kind = MIR_UNKNOWN;
          2: beat = boundary_beat(interval + 1, base + r - 1);
          3: beat = boundary_beat(interval, base + r + 5);
          default: beat = digest_beat(digest_next + 3);
        endcase
      end else if (faulted) begin
        beats_after++;
      end
      in_queue.push_back(beat);
      if (!faulted) begin
        expect_records.push_back('{data, key_ts});
        records_before++;
      end
      beat_count++;
      in_interval++;
      if (in_interval == size || (in_interval > 0 && $urandom_range(99) < 5)) begin
        in_queue.push_back(boundary_beat(interval, base + r));
        if (faulted) beats_after++;
        beat_count++;
        interval++;
        in_interval = 0;
        digests_due++;
      end
      if (digests_due > 0 && $urandom_range(99) < 40) begin
        in_queue.push_back(digest_beat(digest_next));
        if (faulted) beats_after++;
        beat_count++;
        digest_next++;
        digests_due--;
      end
    end
  endtask

  task automatic test_standby(int records);
    int kept;
    int dropped;
    mode          = MIR_STANDBY;
    interval_log2 = 5'd2;
    sink_rate     = 70;
    in_rate       = 80;
    boundary_rate = 60;
    received_rate = 60;
    run           = 1'b1;
    build_standby(records, 0, -1, kept, dropped);
    wait_until_quiet(MAX_CYCLES);
    if (expect_index != records) begin
      fail($sformatf("standby released %0d of %0d records", expect_index, records));
    end
    if (engine.next_seq != base + records || engine.taken_seq != base + records) begin
      fail("next_seq or taken_seq does not follow the standby records");
    end
    foreach (link_bounds[i]) begin
      if (link_bounds[i].interval != i) begin
        fail("standby boundary out of order");
      end
    end
    foreach (link_digests[i]) begin
      if (link_digests[i].interval != i) begin
        fail("received digest out of order");
      end
    end
    if (cfg.mir_link_error || cfg.mir_in_flight || !cfg.mir_idle_state) begin
      fail("standby not idle and error-free after a clean stream");
    end
    if (record_strobes != records || discard_strobes != 0) begin
      fail("standby record or discard strobes wrong");
    end
    if (out_beats.size() != 0) begin
      fail("standby sent on mirror out");
    end
    $display("standby: %0d records, %0d boundaries, %0d digests", expect_index, link_bounds.size(),
             link_digests.size());

    // Failover: the next release takes the number after the last record
    run = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    mode     = MIR_PRIMARY;
    failover = 1'b1;
    @(negedge clk);
    failover = 1'b0;
    if (failover_strobes != 1) begin
      fail("failover strobe missing");
    end
    fired.delete();
    out_beats.delete();
    own_sent.delete();
    link_bounds.delete();
    record_strobes = 0;
    run            = 1'b1;
    sink_rate      = 100;
    out_rate       = 100;
    to_release     = 50;
    wait_until_quiet(MAX_CYCLES);
    if (fired.size() != 50 || fired[0].data.seq != base + records) begin
      fail("new primary does not continue the sequence");
    end
    if (engine.taken_seq != base + records + 50) begin
      fail("taken_seq after failover does not count every record");
    end
  endtask

  task automatic test_link_error(int fault_kind);
    int kept;
    int dropped;
    int expect_cause;
    mode          = MIR_STANDBY;
    interval_log2 = 5'd2;
    sink_rate     = 70;
    in_rate       = 80;
    run           = 1'b1;
    build_standby(60, fault_kind, 25 + int'($urandom_range(10)), kept, dropped);
    // A stopped standby keeps discarding after the error
    fork
      begin
        @(posedge clk iff cfg.mir_link_error);
        run = 1'b0;
      end
    join_none
    wait_until_quiet(MAX_CYCLES);
    case (fault_kind)
      1: expect_cause = LINK_UNKNOWN_KIND;
      2: expect_cause = LINK_BOUNDARY_ORDER;
      3: expect_cause = LINK_BOUNDARY_SEQ;
      default: expect_cause = LINK_DIGEST_ORDER;
    endcase
    if (!cfg.mir_link_error || cfg.mir_link_cause != expect_cause) begin
      fail($sformatf(
           "LINK_ERROR %0d cause %0d, want cause %0d",
           cfg.mir_link_error,
           cfg.mir_link_cause,
           expect_cause
           ));
    end
    if (expect_index != kept) begin
      fail($sformatf("%0d records released around the fault, want %0d", expect_index, kept));
    end
    if (discard_strobes != dropped || in_queue.size() != 0) begin
      fail($sformatf("%0d beats discarded after the fault, want %0d", discard_strobes, dropped));
    end
    if (in_if.tvalid) begin
      fail("mirror in not drained after LINK_ERROR");
    end
    $display("link error %0d: %0d records before, %0d beats discarded", fault_kind, kept,
             discard_strobes);
  endtask

  task automatic test_off();
    mode       = MIR_OFF;
    run        = 1'b1;
    sink_rate  = 70;
    to_release = 200;
    in_rate    = 50;
    for (int b = 0; b < 30; b++) begin
      in_queue.push_back(digest_beat(b));
    end
    wait_until_quiet(MAX_CYCLES);
    if (fired.size() != 200 || out_beats.size() != 0 || discard_strobes != 30) begin
      fail("OFF must pass releases, send nothing and discard every beat");
    end
    if (record_strobes != 0 || cfg.mir_link_error || !cfg.mir_idle_state) begin
      fail("OFF counted records, raised LINK_ERROR or is not idle");
    end
  endtask

  task automatic test_detach();
    beat_t shown;
    int    count;
    mode          = MIR_PRIMARY;
    interval_log2 = 5'd4;
    run           = 1'b1;
    out_rate      = 0;
    to_release    = 100;
    wait_cycles(200);
    count = fired.size();
    if (count > 4 || count == 0) begin
      fail($sformatf("%0d releases against a stuck mirror out with 4 entries", count));
    end
    if (!out_if.tvalid) begin
      fail("mirror out shows nothing while stuck");
    end
    shown = {out_if.tdata, out_if.tuser};
    @(negedge clk);
    mode   = MIR_OFF;
    detach = 1'b1;
    @(negedge clk);
    detach = 1'b0;
    wait_until_quiet(2000);
    if (fired.size() != 100) begin
      fail("releases still wait after detach");
    end
    if (!out_if.tvalid || {out_if.tdata, out_if.tuser} != shown) begin
      fail("beat on show withdrawn at detach");
    end
    @(negedge clk);
    out_rate = 100;
    wait_cycles(20);
    if (out_if.tvalid || out_beats.size() != 1 || out_beats[0] != shown) begin
      fail("after detach mirror out must send only the beat on show");
    end
    if ({out_if.tdata, out_if.tuser} != shown) begin
      fail("mirror-out bus changed after the last beat");
    end
    if (engine.gate || !cfg.mir_idle_state) begin
      fail("gate closed or unit busy after detach");
    end
  endtask

  // Detach at a random cycle of a busy primary, many times over. The last
  // PRIMARY cycle can take the head with more beats queued behind it, or
  // write a beat into the empty queue. The bus monitor checks the data in
  // every cycle that follows.
  task automatic test_detach_hold(int rounds);
    int stepped;
    int written;
    int sent;
    stepped = 0;
    written = 0;
    for (int round = 0; round < rounds; round++) begin
      if (round != 0) begin
        do_reset();
      end
      mode          = MIR_PRIMARY;
      interval_log2 = 5'($urandom_range(2, 5));
      idle_cycles   = 16'($urandom_range(3, 42));
      release_rate  = 30 + $urandom_range(70);
      sink_rate     = 70 + $urandom_range(30);
      out_rate      = 20 + $urandom_range(80);
      boundary_rate = 50 + $urandom_range(50);
      own_rate      = $urandom_range(300);
      run           = 1'b1;
      to_release    = 100;
      wait_cycles(20 + $urandom_range(150));
      @(negedge clk);
      if (took_q && (queued_q > 1)) begin
        stepped++;
      end
      if (wrote_q && ((queued_q == 0) || (took_q && (queued_q == 1)))) begin
        written++;
      end
      sent   = out_beats.size();
      mode   = MIR_OFF;
      detach = 1'b1;
      @(negedge clk);
      detach = 1'b0;
      wait_until_quiet(5000);
      if (to_release != 0) begin
        fail("releases still wait after detach");
      end
      if (out_beats.size() - sent > 1) begin
        fail($sformatf("%0d beats sent after detach", out_beats.size() - sent));
      end
    end
    if ((stepped == 0) || (written == 0)) begin
      fail($sformatf("detach after a head step %0d times, after a write into an empty queue %0d times",
                     stepped, written));
    end
    $display("detach hold: %0d rounds, %0d after a head step, %0d after a write into an empty queue",
             rounds, stepped, written);
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "primary";
    end
    void'($value$plusargs("BASE=%h", base));
    do_reset();
    case (test)
      "primary":             test_primary(3000);
      "primary_coupled": begin
        // Slow interval closes fill the boundary queue behind a held digest
        coupled = 1'b1;
        test_primary(3000, 5);
      end
      "rate":                test_rate();
      "standby":             test_standby(600);
      "link_unknown":        test_link_error(1);
      "link_boundary_order": test_link_error(2);
      "link_boundary_seq":   test_link_error(3);
      "link_digest_order":   test_link_error(4);
      "standby_reset": begin
        int kept;
        int dropped;
        mode      = MIR_STANDBY;
        run       = 1'b1;
        in_rate   = 90;
        sink_rate = 60;
        build_standby(300, 0, -1, kept, dropped);
        wait_cycles(100 + int'($urandom_range(200)));
        do_reset();
        test_standby(300);
      end
      "off":                 test_off();
      "detach":              test_detach();
      "detach_hold":         test_detach_hold(80);
      "reset": begin
        // Reset in mid-traffic, then a clean stream from the first cycle
        mode         = MIR_PRIMARY;
        run          = 1'b1;
        out_rate     = 60;
        release_rate = 80;
        own_rate     = 100;
        to_release   = 400;
        wait_cycles(150 + int'($urandom_range(200)));
        do_reset();
        test_primary(500);
      end
      default:               fail($sformatf("unknown test %s", test));
    endcase
    wait_cycles(10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait_cycles(MAX_CYCLES * 4);
    $fatal(1, "time limit");
  end

endmodule
