// ============================================================================
// hsm_mirror_digest_chk.sv : digest unit handshake, queue and interval checks
// ============================================================================

// A checker reads only the fields it checks
/* verilator lint_off UNUSEDSIGNAL */
module hsm_mirror_digest_chk
  import hsm_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int PTR_W = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   primary,
    input logic                                   standby,
    input logic                                   quiet,
    input logic                                   switched,
    input logic                                   clear,
    input logic                                   rpt_in_valid,
    input logic                                   rpt_in_ready,
    input logic          [            BEAT_W-1:0] rpt_in_data,
    input logic                                   rpt_out_valid,
    input logic                                   rpt_out_ready,
    input logic          [            BEAT_W-1:0] rpt_out_data,
    input logic                                   md_in_valid,
    input logic                                   md_in_ready,
    input logic          [            BEAT_W-1:0] md_in_data,
    input logic                                   md_out_valid,
    input logic                                   md_out_ready,
    input logic          [            BEAT_W-1:0] md_out_data,
    input logic          [           2*SEQ_W-1:0] published_out,
    input logic          [           2*SEQ_W-1:0] published_in,
    input logic                                   boundary_valid,
    input logic                                   boundary_ready,
    input mir_boundary_t                          boundary,
    input logic                                   own_valid,
    input logic                                   own_ready,
    input mir_digest_t                            own,
    input logic                                   received_valid,
    input logic                                   received_ready,
    input logic                                   finished_valid,
    input logic          [             SEQ_W-1:0] finished_seq,
    input logic          [             PTR_W-1:0] head,
    input logic          [             PTR_W-1:0] tail,
    input logic          [             PTR_W-1:0] rpt_position,
    input logic          [             PTR_W-1:0] md_position,
    input logic                                   rpt_term_valid,
    input logic          [             SEQ_W-1:0] rpt_term_seq,
    input logic                                   md_term_valid,
    input logic          [             SEQ_W-1:0] md_term_seq,
    input logic                                   close,
    input mir_digest_t                            closed,
    input logic                                   finished_seen,
    input logic          [             SEQ_W-1:0] finished_last,
    input logic                                   own_push,
    input logic                                   own_room,
    input logic                                   compare,
    input logic          [MIR_INTERVAL_NUM_W-1:0] own_head_interval,
    input logic          [MIR_INTERVAL_NUM_W-1:0] received_head_interval,
    input logic          [                   1:0] mismatch,
    input logic                                   held,
    input logic                                   cfg_held,
    input logic                                   digest_idle
);

  logic             active;
  logic             rpt_leave;
  logic             md_leave;
  logic [SEQ_W-1:0] rpt_published;
  logic [SEQ_W-1:0] md_published;
  logic [PTR_W-1:0] bounded;

  assign active        = primary || standby;
  assign rpt_leave     = rpt_in_valid && rpt_in_ready;
  assign md_leave      = md_in_valid && md_in_ready;
  assign rpt_published = published_out[SEQ_W-1:0];
  assign md_published  = published_out[2*SEQ_W-1:SEQ_W];
  assign bounded       = tail - head;

  // ==========================================================================
  // Streams
  // ==========================================================================

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      !quiet |-> (rpt_out_valid == rpt_in_valid) && (rpt_in_ready == rpt_out_ready) &&
      (md_out_valid == md_in_valid) && (md_in_ready == md_out_ready) &&
      (rpt_out_data === rpt_in_data) && (md_out_data === md_in_data))
  else $error("stream not passed through outside QUIET");

  a_quiet_ports :
  assert property (@(posedge clk) disable iff (!rst_n) quiet |-> !rpt_out_valid && !md_out_valid)
  else $error("port valid under QUIET");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt_out_valid && !rpt_out_ready |=> rpt_out_valid && $stable(
      rpt_out_data
  )) and(md_out_valid && !md_out_ready |=> md_out_valid && $stable(
      md_out_data
  )))
  else $error("port beat changed or withdrawn before TREADY");

  // The gate counts on this equality
  a_channel_seq_published :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt_leave |-> rpt_in_data[SEQ_W-1:0] == rpt_published) and
      (md_leave |-> md_in_data[SEQ_W-1:0] == md_published))
  else $error("channel sequence number differs from the published count");

  a_published_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 (rpt_published == $past(
      rpt_published
  ) + SEQ_W'($past(
      rpt_leave
  ))) && (md_published == $past(
      md_published
  ) + SEQ_W'($past(
      md_leave
  ))))
  else $error("published count does not follow the beats that left");

  // The peer count reaches the compare through two registers
  a_quiet_below_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (quiet && rpt_leave |-> rpt_in_data[SEQ_W-1:0] < $past(
      published_in[SEQ_W-1:0], 3
  )) and(quiet && md_leave |-> md_in_data[SEQ_W-1:0] < $past(
      published_in[2*SEQ_W-1:SEQ_W], 3
  )))
  else $error("QUIET consumed a beat the peer has not published");

  a_held_status :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 cfg_held == $past(held))
  else $error("HELD status does not follow the held beats");

  // ==========================================================================
  // Boundary queue
  // ==========================================================================

  a_boundary_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bounded <= PTR_W'(SLOTS))
  else $error("boundary queue above its depth");

  a_boundary_ready :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_ready == (bounded < PTR_W'(SLOTS)))
  else $error("boundary ready does not follow the queue room");

  a_boundary_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid && !boundary_ready && !switched |=> switched || (boundary_valid && $stable(
      boundary
  )))
  else $error("boundary changed or withdrawn before it was taken");

  a_position_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      (PTR_W'(rpt_position - head) <= bounded) && (PTR_W'(md_position - head) <= bounded))
  else $error("channel position outside the boundary queue");

  // Boundaries, closes and finished strobes each come in order
  logic                                   boundary_seen;
  mir_boundary_t                          boundary_prev;
  logic                                   close_seen;
  logic          [MIR_INTERVAL_NUM_W-1:0] close_interval;
  logic          [             SEQ_W-1:0] close_last;
  logic                                   finished_any;
  logic          [             SEQ_W-1:0] finished_prev;
  logic          [             SEQ_W-1:0] rpt_seq_prev;
  logic          [             SEQ_W-1:0] md_seq_prev;
  logic                                   rpt_seq_any;
  logic                                   md_seq_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_seen <= 1'b0;
      close_seen    <= 1'b0;
      finished_any  <= 1'b0;
      rpt_seq_any   <= 1'b0;
      md_seq_any    <= 1'b0;
    end else begin
      if (clear) begin
        boundary_seen <= 1'b0;
      end else if (boundary_valid && boundary_ready) begin
        boundary_seen <= 1'b1;
        boundary_prev <= boundary;
      end
      if (clear) begin
        close_seen <= 1'b0;
      end else if (close) begin
        close_seen     <= 1'b1;
        close_interval <= closed.interval;
        close_last     <= closed.last_seq;
      end
      if (finished_valid && active) begin
        finished_any  <= 1'b1;
        finished_prev <= finished_seq;
      end
      if (rpt_leave && active) begin
        rpt_seq_any  <= 1'b1;
        rpt_seq_prev <= rpt_in_data[2*SEQ_W-1:SEQ_W];
      end
      if (md_leave && active) begin
        md_seq_any  <= 1'b1;
        md_seq_prev <= md_in_data[2*SEQ_W-1:SEQ_W];
      end
    end
  end

  a_boundary_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_valid && boundary_ready && !clear && boundary_seen |->
      (boundary.interval == boundary_prev.interval + 1'b1) &&
      seq_before(boundary_prev.last_seq, boundary.last_seq))
  else $error("boundary interval or last sequence number out of order");

  a_finished_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      finished_valid && active && finished_any |-> seq_before(finished_prev, finished_seq))
  else $error("finished sequence numbers out of order");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rpt_leave && active && rpt_seq_any |->
       !seq_before(rpt_in_data[2*SEQ_W-1:SEQ_W], rpt_seq_prev)) and
      (md_leave && active && md_seq_any |->
       !seq_before(md_in_data[2*SEQ_W-1:SEQ_W], md_seq_prev)))
  else $error("channel beats out of sequence order");

  // ==========================================================================
  // Interval close
  // ==========================================================================

  a_close_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      close |-> finished_seen && !seq_before(finished_last, closed.last_seq) && (bounded != '0))
  else $error("interval closed before the merger finished it");

  a_close_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      close && close_seen |-> closed.interval == close_interval + 1'b1)
  else $error("intervals closed out of order");

  // Every beat of a closed interval has left the term stage
  a_term_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_seen |-> (!rpt_term_valid || seq_before(close_last, rpt_term_seq)) &&
      (!md_term_valid || seq_before(close_last, md_term_seq)))
  else $error("beat of a closed interval still on its way into the CRC");

  a_no_crc_off :
  assert property (@(posedge clk) disable iff (!rst_n) !active && !$past(
      active
  ) |-> !rpt_term_valid && !md_term_valid)
  else $error("CRC active with the mirror off");

  // ==========================================================================
  // Digests out and compare
  // ==========================================================================

  a_own_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_valid && !own_ready && !clear |=> clear || (own_valid && $stable(
      own
  )))
  else $error("own digest changed or withdrawn before it was taken");

  a_own_primary :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid && !clear |-> primary)
  else $error("own digest offered outside PRIMARY");

  a_own_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) own_push |-> own_room && standby)
  else $error("own digest queued without room");

  a_compare_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare |-> own_head_interval == received_head_interval)
  else $error("digests of different intervals compared");

  a_mismatch_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ($past(mismatch) & ~mismatch) == '0)
  else $error("mismatch bit cleared");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 digest_idle |-> ($past(
      bounded
  ) == '0) && !$past(
      own_valid
  ))
  else $error("digest idle with a boundary or held digest");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rpt_in_ready,
        md_in_ready,
        rpt_out_valid,
        md_out_valid,
        boundary_ready,
        own_valid,
        received_ready,
        close
      }
  ))
  else $error("digest handshake unknown");

endmodule
/* verilator lint_on UNUSEDSIGNAL */
