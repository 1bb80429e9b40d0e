// ============================================================================
// hsm_mirror_chk.sv : mirror link order, gate and standby checks
// ============================================================================

// A checker reads only the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hsm_mirror_chk
  import hsm_pkg::*;
#(
    parameter int OUT_DEPTH = 4,
    parameter int IN_DEPTH  = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic          [                    1:0] mode,
    input logic          [MIR_INTERVAL_LOG2_W-1:0] interval_log2,
    input logic                                    run,
    input logic                                    seq_base_load,
    input logic          [              SEQ_W-1:0] seq_base,
    input logic                                    detach,
    input logic                                    failover,
    input logic                                    released_valid,
    input logic                                    released_fire,
    input seq_msg_t                                released_data,
    input logic          [               TS_W-1:0] released_key_ts,
    input logic                                    sequenced_valid,
    input logic                                    sequenced_fire,
    input seq_msg_t                                sequenced_data,
    input logic          [               TS_W-1:0] sequenced_key_ts,
    input logic                                    out_tvalid,
    input logic                                    out_tready,
    input logic          [             BEAT_W-1:0] out_tdata,
    input logic          [         MIR_USER_W-1:0] out_tuser,
    input logic                                    out_push,
    input logic                                    out_space,
    input logic                                    in_tvalid,
    input logic                                    in_tready,
    input logic          [             BEAT_W-1:0] in_tdata,
    input logic          [         MIR_USER_W-1:0] in_tuser,
    input logic          [ $clog2(IN_DEPTH+1)-1:0] in_count,
    input logic                                    standby,
    input logic                                    replay_valid,
    input logic          [             PORT_W-1:0] replay_port,
    input port_entry_t                             replay,
    input logic          [              SEQ_W-1:0] next_seq,
    input logic                                    gate,
    input logic          [              SEQ_W-1:0] taken_seq,
    input logic                                    boundary_valid,
    input logic                                    boundary_ready,
    input mir_boundary_t                           boundary,
    input logic                                    own_valid,
    input logic                                    own_ready,
    input mir_digest_t                             own,
    input logic                                    received_valid,
    input logic                                    received_ready,
    input mir_digest_t                             received,
    input logic                                    started,
    input logic                                    in_flight,
    input logic                                    link_error,
    input logic          [                    2:0] link_cause,
    input logic                                    stat_record,
    input logic                                    stat_discard,
    input logic                                    close_pending,
    input logic                                    last
);

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    mir_user_t         user;
  } beat_t;

  logic      primary;
  logic      standby_mode;
  mir_user_t out_user;
  mir_user_t in_user;
  logic      out_take;
  logic      in_take;
  logic      standby_release;

  assign primary         = mode == MIR_PRIMARY;
  assign standby_mode    = mode == MIR_STANDBY;
  assign out_user        = out_tuser;
  assign in_user         = in_tuser;
  assign out_take        = out_tvalid && out_tready;
  assign in_take         = in_tvalid && in_tready;
  assign standby_release = sequenced_fire && standby_mode;

  // ==========================================================================
  // Reference state
  // ==========================================================================

  beat_t                   release_expect   [$];
  mir_digest_t             digest_expect    [$];
  beat_t                   arrival          [$];
  logic                    out_shown_q;
  logic                    out_taken_any;
  beat_t                   out_taken_beat;
  logic                    out_order_ok;
  logic                    standby_ok;
  logic        [SEQ_W-1:0] released_next;
  logic        [SEQ_W-1:0] taken_count;
  logic        [SEQ_W-1:0] last_seq;
  logic        [     31:0] boundaries;
  logic        [     31:0] digests_received;
  logic        [     16:0] interval_records;
  logic        [     16:0] interval_size;
  logic                    scoreboard_small;

  assign interval_size = 17'(1) << interval_log2;

  function automatic beat_t record_of(seq_msg_t data, logic [TS_W-1:0] key_ts);
    beat_t beat;
    beat.data           = data.msg;
    beat.user.key_ts    = key_ts;
    beat.user.priv_firm = data.priv_firm;
    beat.user.firm      = data.firm;
    beat.user.port      = data.port;
    beat.user.kind      = MIR_RECORD;
    return beat;
  endfunction

  function automatic beat_t boundary_of(mir_boundary_t value);
    mir_digest_t fields;
    beat_t       beat;
    fields          = '0;
    fields.interval = value.interval;
    fields.last_seq = value.last_seq;
    beat.data       = fields;
    beat.user       = '0;
    beat.user.kind  = MIR_BOUNDARY;
    return beat;
  endfunction

  always_ff @(posedge clk) begin
    logic  order_ok;
    logic  arrival_ok;
    beat_t shown;
    beat_t came;
    if (!rst_n) begin
      release_expect.delete();
      digest_expect.delete();
      arrival.delete();
      out_shown_q      <= 1'b0;
      out_taken_any    <= 1'b0;
      out_order_ok     <= 1'b1;
      standby_ok       <= 1'b1;
      released_next    <= '0;
      taken_count      <= '0;
      last_seq         <= '1;
      boundaries       <= '0;
      digests_received <= '0;
      interval_records <= '0;
      scoreboard_small <= 1'b1;
    end else begin
      out_shown_q <= out_tvalid && !out_tready;
      if (out_take) begin
        out_taken_any  <= 1'b1;
        out_taken_beat <= {out_tdata, out_tuser};
      end

      // Mirror out against the release side and the own digests
      order_ok = 1'b1;
      shown    = {out_tdata, out_tuser};
      if (out_take && primary) begin
        if (out_user.kind == MIR_DIGEST) begin
          order_ok = (digest_expect.size() != 0) && (shown.data == digest_expect[0]);
          if (digest_expect.size() != 0) begin
            void'(digest_expect.pop_front());
          end
        end else begin
          order_ok = (release_expect.size() != 0) && (shown == release_expect[0]);
          if (release_expect.size() != 0) begin
            void'(release_expect.pop_front());
          end
        end
      end
      out_order_ok <= order_ok;
      if (sequenced_fire && primary) begin
        release_expect.push_back(record_of(released_data, released_key_ts));
      end
      if (boundary_valid && boundary_ready && primary) begin
        release_expect.push_back(boundary_of(boundary));
      end
      if (own_valid && own_ready && primary) begin
        digest_expect.push_back(own);
      end
      if (detach || !primary) begin
        release_expect.delete();
        digest_expect.delete();
      end
      scoreboard_small <= (release_expect.size() + digest_expect.size()) <= OUT_DEPTH;

      // Standby records in arrival order
      arrival_ok = 1'b1;
      if (standby_release) begin
        came = (arrival.size() != 0) ? arrival[0] : '0;
        arrival_ok = (arrival.size() != 0) && (sequenced_data.msg == came.data)
            && (sequenced_data.port == came.user.port) && (sequenced_data.firm == came.user.firm)
            && (sequenced_data.priv_firm == came.user.priv_firm)
            && (sequenced_data.injected == sequenced_data.msg.injected)
            && (sequenced_key_ts == came.user.key_ts) && (sequenced_data.seq == next_seq);
        if (arrival.size() != 0) begin
          void'(arrival.pop_front());
        end
      end
      standby_ok <= arrival_ok;
      if (in_take && standby_mode && !link_error && (in_user.kind == MIR_RECORD)) begin
        arrival.push_back({in_tdata, in_tuser});
      end
      if (link_error || !standby_mode) begin
        arrival.delete();
      end

      // Numbers
      if (seq_base_load) begin
        released_next <= seq_base;
        taken_count   <= seq_base;
        last_seq      <= seq_base - 1'b1;
      end else begin
        if (sequenced_fire) begin
          released_next <= released_next + 1'b1;
          last_seq      <= sequenced_data.seq;
        end
        if ((out_take && (out_user.kind == MIR_RECORD)) || standby_release) begin
          taken_count <= taken_count + 1'b1;
        end
      end
      if (boundary_valid && boundary_ready) begin
        boundaries <= boundaries + 1'b1;
      end
      if (received_valid && received_ready) begin
        digests_received <= digests_received + 1'b1;
      end
      if (!primary || (boundary_valid && boundary_ready)) begin
        interval_records <= (sequenced_fire && primary) ? 17'd1 : 17'd0;
      end else if (sequenced_fire) begin
        interval_records <= interval_records + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Mirror out
  // ==========================================================================

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_tvalid && !out_tready |=> out_tvalid && $stable(
      out_tdata
  ) && $stable(
      out_tuser
  ))
  else $error("mirror-out beat changed or withdrawn before TREADY");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_tvalid && out_taken_any |-> {out_tdata, out_tuser} == out_taken_beat)
  else $error("mirror-out bus differs from its last transfer while TVALID is low");

  a_out_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !out_tvalid)
  else $error("mirror out valid during reset");

  a_out_new_only_primary :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid && !out_shown_q |-> primary)
  else $error("mirror out shows a new beat outside PRIMARY");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_order_ok)
  else $error("mirror-out beat lost, repeated or out of release order");

  a_out_nothing_lost :
  assert property (@(posedge clk) disable iff (!rst_n) scoreboard_small)
  else $error("more beats owed on mirror out than the queue holds");

  a_out_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_space)
  else $error("mirror-out queue written while full");

  a_record_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_tvalid |-> !$isunknown(out_user.kind))
  else $error("mirror-out beat of unknown kind");

  // ==========================================================================
  // Release path
  // ==========================================================================

  a_sequenced_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sequenced_valid && !sequenced_fire |=> sequenced_valid && $stable(
      sequenced_data
  ) && $stable(
      sequenced_key_ts
  ))
  else $error("message to journal and router changed or withdrawn before it was taken");

  a_release_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (released_fire |-> sequenced_fire && !standby_mode) and
      (sequenced_fire && !standby_mode |-> released_fire))
  else $error("sequencer release and journal and router take disagree");

  a_no_release_in_standby :
  assert property (@(posedge clk) disable iff (!rst_n) standby |-> !released_valid)
  else $error("sequencer releases in STANDBY");

  a_interval_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      primary |-> interval_log2 >= 2 && interval_log2 <= 16)
  else $error("INTERVAL outside 2 to 16 in PRIMARY");

  a_interval_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      sequenced_fire && primary |-> interval_records < interval_size)
  else $error("release past the interval size without a boundary");

  a_count_close :
  assert property (@(posedge clk) disable iff (!rst_n || detach)
      sequenced_fire && primary && (interval_records + 1'b1 == interval_size)
      |=> boundary_valid && boundary_ready)
  else $error("boundary of a full interval not queued the cycle after its last record");

  a_boundary_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid && boundary_ready && primary |-> interval_records != 0)
  else $error("boundary of an interval without records");

  a_boundary_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid && boundary_ready |-> boundary.interval == boundaries &&
      boundary.last_seq == ((standby_mode && sequenced_valid) ? sequenced_data.seq : last_seq))
  else $error("boundary with a wrong interval number or last sequence number");

  a_pending_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) close_pending |-> !last)
  else $error("boundary pending while the next record would close again");

  a_shown_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) released_valid && primary |-> !close_pending)
  else $error("release shown while a boundary waits to be queued");

  // ==========================================================================
  // Record-taken gate
  // ==========================================================================

  a_gate_primary :
  assert property (@(posedge clk) disable iff (!rst_n) gate == primary)
  else $error("record-taken gate closed outside PRIMARY");

  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) taken_seq == taken_count)
  else $error("taken sequence number does not count the records taken");

  a_taken_released :
  assert property (@(posedge clk) disable iff (!rst_n) gate |-> !seq_before(released_next, taken_seq))
  else $error("taken sequence number ahead of the messages released");

  // ==========================================================================
  // Mirror in and standby
  // ==========================================================================

  a_in_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_tready)
  else $error("mirror in ready during reset");

  a_in_needs_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && standby_mode && !link_error |-> run)
  else $error("mirror-in beat taken by a stopped standby");

  a_standby_order :
  assert property (@(posedge clk) disable iff (!rst_n) standby_ok)
  else $error("standby record lost, repeated, out of arrival order or misnumbered");

  a_standby_rate :
  assert property (@(posedge clk) disable iff (!rst_n) standby_release |=> !sequenced_fire)
  else $error("standby records released in consecutive cycles");

  a_replay_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid == standby_release)
  else $error("session replay not one strobe per standby record");

  a_replay_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_valid |-> replay_port == sequenced_data.port && replay.msg == sequenced_data.msg &&
      replay.firm == sequenced_data.firm && replay.priv_firm == sequenced_data.priv_firm &&
      replay.injected == sequenced_data.injected && replay.key_ts == sequenced_key_ts)
  else $error("session replay differs from the record released");

  a_standby_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      standby_mode && sequenced_valid |-> in_flight)
  else $error("standby record shown while IN_FLIGHT is clear");

  a_received_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      received_valid && received_ready |-> received.interval == digests_received)
  else $error("received digest out of interval order");

  a_link_error_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) link_error |=> link_error && $stable(
      link_cause
  ))
  else $error("LINK_ERROR or its cause changed before reset");

  a_link_error_cause :
  assert property (@(posedge clk) disable iff (!rst_n) link_error == (link_cause != LINK_NONE))
  else $error("LINK_ERROR and its cause disagree");

  a_error_releases_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) link_error |-> !standby_release)
  else $error("record released after LINK_ERROR");

  a_discard_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && (!standby_mode || link_error) |-> stat_discard)
  else $error("discarded mirror-in beat not counted");

  a_record_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_record == (sequenced_fire && (primary || standby_mode)))
  else $error("record count strobe differs from the records sent or released");

  a_started_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      (started |=> started) and (sequenced_fire |=> started))
  else $error("STARTED cleared or missed a release");

  // ==========================================================================
  // Link handshakes
  // ==========================================================================

  a_boundary_stable :
  assert property (@(posedge clk) disable iff (!rst_n || detach || failover)
      boundary_valid && !boundary_ready |=> boundary_valid && $stable(
      boundary
  ))
  else $error("boundary changed or withdrawn before it was taken");

  a_received_stable :
  assert property (@(posedge clk) disable iff (!rst_n || failover)
      received_valid && !received_ready |=> received_valid && $stable(
      received
  ))
  else $error("received digest changed or withdrawn before it was taken");

  a_own_stable :
  assert property (@(posedge clk) disable iff (!rst_n || detach || failover)
      own_valid && !own_ready |=> own_valid && $stable(
      own
  ))
  else $error("own digest changed or withdrawn before it was taken");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
