// ============================================================================
// hsm_ingress_chk.sv : ingress handshake, ordering and verdict assertions
// ============================================================================

module hsm_ingress_chk
  import hsm_pkg::*;
#(
    parameter int PORT         = 0,
    parameter int FIFO_COUNT_W = 9,
    parameter int ACCEPT_LIMIT = 253,
    parameter int CSR_ACK_MAX  = 7
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           enable,
    input logic                           tvalid,
    input logic                           tready,
    input logic        [FIFO_COUNT_W-1:0] fifo_count,
    input logic                           fifo_in_ready,
    input logic                           decode_valid,
    input logic                           decode_raise,
    input logic        [             3:0] decode_type,
    input logic                           push_valid,
    input port_entry_t                    push_entry,
    input logic        [        TS_W-1:0] watermark,
    input logic        [        TS_W-1:0] watermark_out,
    input logic                           head_valid,
    input logic        [        TS_W-1:0] head_key,
    input logic                           pop,
    input logic                           idle,
    input logic                           ram_ce,
    input logic                           entry_read,
    input logic                           csr_grant,
    input logic                           table_req,
    input logic                           table_write,
    input logic                           table_ack,
    input logic                           read_done,
    input logic                           kill_req,
    input logic                           inject,
    input logic                           kill_ack,
    input logic                           queued,
    input logic                           standby,
    input logic                           failover,
    input logic                           replay_valid,
    input logic        [      PORT_W-1:0] replay_port,
    input logic        [        TS_W-1:0] replay_key,
    input logic                           replay_pending,
    input logic                           lift,
    input logic        [        TS_W-1:0] frontier_ts
);

  localparam logic [PORT_W-1:0] OWN_PORT = PORT_W'(PORT);

  // Only some fields are checked
  /* verilator lint_off UNUSEDSIGNAL */
  msg_t            pushed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TS_W-1:0] last_key;

  logic            replay;

  assign pushed = push_entry.msg;
  assign replay = replay_valid && (replay_port == OWN_PORT);

  // Key of the previous push, restarting from zero at reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_key <= '0;
    end else if (push_valid) begin
      last_key <= push_entry.key_ts;
    end
  end

  // ==========================================================================
  // AXI4-Stream handshake
  // ==========================================================================

  a_tready_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("TREADY high in reset");

  a_tready_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !tready)
  else $error("TREADY high while the port is disabled");

  a_tready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      tready |-> fifo_count < FIFO_COUNT_W'(ACCEPT_LIMIT))
  else $error("TREADY high without FIFO room");

  a_known_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({tvalid, tready, pop}))
  else $error("stream handshake unknown");

  // ==========================================================================
  // Watermark and ordering
  // ==========================================================================

  a_watermark_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 watermark >= $past(watermark))
  else $error("internal watermark decreased");

  a_watermark_out_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 watermark_out >= $past(watermark_out))
  else $error("watermark output decreased");

  a_watermark_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) watermark_out <= watermark)
  else $error("watermark output ahead of the internal watermark");

  a_head_horizon :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> watermark_out <= head_key)
  else $error("watermark output above the key of the FIFO head");

  a_key_order :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_entry.key_ts >= last_key)
  else $error("key_ts below the previous key at FIFO entry");

  a_key_bound :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_entry.key_ts <= watermark)
  else $error("key_ts above the watermark at FIFO entry");

  // ==========================================================================
  // FIFO entry
  // ==========================================================================

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> fifo_in_ready)
  else $error("push into a full port FIFO");

  a_no_heartbeat :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> pushed.msg_type != MSG_HEARTBEAT)
  else $error("heartbeat entered the port FIFO");

  a_engine_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> !pushed.late && (pushed.injected == push_entry.injected))
  else $error("late set, or the two injected bits differ, at ingress");

  a_injected_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && push_entry.injected |-> (pushed.msg_type == MSG_CONTROL)
      && (pushed.action == CTL_KILL_SESSION) && (pushed.verdict == RSN_NONE)
      && (pushed.order_id[SESSION_W-1:0] == pushed.session) && (pushed.client_id == '0)
      && (push_entry.key_ts == pushed.timestamp))
  else $error("injected kill malformed");

  a_verdict_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> pushed.verdict inside {RSN_NONE, RSN_UNKNOWN_TYPE, RSN_WRONG_PORT,
      RSN_SESSION_UNCONFIGURED, RSN_SESSION_DISABLED, RSN_SESSION_KILLED, RSN_NO_PRIVILEGE,
      RSN_BAD_FIELD, RSN_THROTTLED, RSN_TS_BEHIND, RSN_TS_AHEAD, RSN_QTY_LIMIT})
  else $error("verdict outside the ingress reasons");

  a_invalid_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (push_entry.key_ts != pushed.timestamp) |-> pushed.verdict != RSN_NONE)
  else $error("accepted message ordered by the watermark");

  a_no_session_no_firm :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict inside {RSN_WRONG_PORT, RSN_SESSION_UNCONFIGURED})
      |-> (push_entry.firm == '0) && !push_entry.priv_firm)
  else $error("firm stamped for a session without an entry");

  // What an accepted message must satisfy
  a_accepted_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE) |-> pushed.msg_type inside {MSG_ADD, MSG_CANCEL,
      MSG_REPLACE, MSG_MASS_CANCEL, MSG_CONTROL})
  else $error("accepted message of unknown type");

  a_accepted_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE) |-> pushed.session[SESSION_W-1-:PORT_W] == OWN_PORT)
  else $error("accepted message of another port's session");

  a_accepted_add :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE) && (pushed.msg_type == MSG_ADD)
      |-> (pushed.quantity != '0) && (pushed.display <= pushed.quantity) && (pushed.tif != 2'd3)
      && !(pushed.market && pushed.post_only) && ((pushed.tif == TIF_REST) || (pushed.display == '0)))
  else $error("accepted add with a bad field");

  a_accepted_order_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE)
      && (pushed.msg_type inside {MSG_CANCEL, MSG_REPLACE})
      |-> pushed.order_id[ORDER_ID_FIELD_W-1:ORDER_ID_W] == '0)
  else $error("accepted cancel or replace with a bad order ID");

  a_accepted_control :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE) && (pushed.msg_type == MSG_CONTROL)
      |-> (pushed.action != 2'd3) && ((pushed.action != CTL_KILL_SESSION)
      || (pushed.order_id[SESSION_W-1-:PORT_W] == OWN_PORT)))
  else $error("accepted control with a bad field");

  a_accepted_mass :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && (pushed.verdict == RSN_NONE) && (pushed.msg_type == MSG_MASS_CANCEL)
      |-> (pushed.scope == SCOPE_SESSION) ? (pushed.order_id[SESSION_W-1:0] == pushed.session)
      : (push_entry.priv_firm && (pushed.order_id[FIRM_W-1:0] == push_entry.firm)))
  else $error("accepted mass cancel outside its scope");

  // ==========================================================================
  // Port FIFO head and status
  // ==========================================================================

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop without a head");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !head_valid && !push_valid)
  else $error("idle with a message in the port");

  // ==========================================================================
  // Session table
  // ==========================================================================

  a_ram_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(entry_read && csr_grant))
  else $error("message read and table access in one RAM cycle");

  a_ram_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ce |-> csr_grant || (decode_valid && !decode_raise
      && (decode_type != MSG_HEARTBEAT)))
  else $error("session RAM enabled without a message or table access");

  a_no_ram_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ram_ce)
  else $error("session RAM enabled in reset");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) table_ack |-> table_req ##1 !table_ack)
  else $error("table ack without a held request");

  a_read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) table_ack && !table_write |-> $past(
      read_done
  ))
  else $error("table read acknowledged away from its token state");

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_grant && !table_write |=> !table_ack ##1 !table_ack ##1 table_ack)
  else $error("table read not acknowledged at grant + 3");

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req && !table_ack |-> ##[1:CSR_ACK_MAX] table_ack)
  else $error("table request starved");

  // ==========================================================================
  // Kill handshake
  // ==========================================================================

  a_kill_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |=> !kill_ack)
  else $error("kill_ack held");

  a_kill_ack_request :
  assert property (@(posedge clk) disable iff (!rst_n) kill_ack |-> kill_req)
  else $error("kill_ack without a request");

  a_inject_slot :
  assert property (@(posedge clk) disable iff (!rst_n) inject |-> !tready && kill_req)
  else $error("kill injected beside a beat or without a request");

  // ==========================================================================
  // Standby and session replay
  // ==========================================================================

  a_standby_hold :
  assert property (@(posedge clk) disable iff (!rst_n) standby |-> !tready)
  else $error("TREADY high in standby");

  a_standby_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) standby |-> !kill_req)
  else $error("KILL_SESSION request in standby");

  a_replay_in_standby :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> standby)
  else $error("standby record outside standby");

  a_replay_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |=> !replay_valid)
  else $error("standby records in back-to-back cycles");

  a_replay_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay_pending |-> !(tvalid && tready) && !inject)
  else $error("standby record and a beat or kill in one decode slot");

  // The record's push slot is four cycles on and its counter strobe five
  a_replay_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> ##4 !push_valid)
  else $error("standby record entered the port FIFO");

  a_replay_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> ##5 !queued)
  else $error("standby record moved a port counter");

  // Started at the record, so a reset before the check cancels it
  a_replay_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay |-> ##4 watermark >= $past(
      replay_key, 4
  ))
  else $error("watermark below the key of a standby record");

  // The port hold after failover counts on standby in the cycle before
  a_failover_from_standby :
  assert property (@(posedge clk) disable iff (!rst_n) failover |-> $past(standby))
  else $error("failover without standby");

  a_failover_lift :
  assert property (@(posedge clk) disable iff (!rst_n) failover |-> ##[1:2] lift)
  else $error("failover raise not taken");

  a_failover_watermark :
  assert property (@(posedge clk) disable iff (!rst_n)
      lift |-> ##3 watermark >= $past(
      frontier_ts, 3
  ))
  else $error("watermark below the frontier after failover");

endmodule
