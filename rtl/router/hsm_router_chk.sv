// ============================================================================
// hsm_router_chk.sv : router order, end-mark and handshake checks
// ============================================================================

module hsm_router_chk
  import hsm_pkg::*;
#(
    parameter int NUM_LANES = FULL_LANES
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_fire,
    input logic         [    SEQ_W-1:0] in_seq,
    input logic                         order_load,
    input order_entry_t                 order_next,
    input logic                         order_valid,
    input logic                         order_ready,
    input order_entry_t                 order_entry,
    input logic                         direct_valid,
    input logic                         direct_ready,
    input event_t                       direct_event,
    input logic         [NUM_LANES-1:0] lane_valid,
    input logic         [NUM_LANES-1:0] lane_ready,
    input lane_cmd_t    [NUM_LANES-1:0] lane_cmd,
    input logic                         item_load,
    input logic         [    SEQ_W-1:0] item_seq,
    input logic         [     LANE_W:0] item_source,
    input logic                         item_last,
    input logic         [  INSTR_W-1:0] walk_index,
    input logic         [  INSTR_W-1:0] walk_ahead,
    input logic                         table_req,
    input logic                         table_ack,
    input logic                         table_command_write,
    input logic                         table_write,
    input logic         [NUM_LANES-1:0] relation_write,
    input logic                         pipeline_busy,
    input logic                         router_idle
);

  localparam int WRITE_ACK_MAX = 9;
  localparam int RELATION_SPACING = 8;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_order_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid && !order_ready |=> order_valid && $stable(
      order_entry
  ))
  else $error("order entry changed while not taken");

  a_direct_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      direct_valid && !direct_ready |=> direct_valid && $stable(
      direct_event
  ))
  else $error("direct event changed while not taken");

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    a_lane_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && !lane_ready[l] |=> lane_valid[l] && $stable(
        lane_cmd[l]
    ))
    else $error("lane %0d command changed while not taken", l);
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {order_valid, direct_valid, lane_valid}
  ))
  else $error("router output valid unknown");

  a_walk_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) walk_ahead == walk_index + 1'b1)
  else $error("walk lookahead index is not the index plus one");

  a_ack_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) table_ack |-> table_req)
  else $error("table acknowledge without a request");

  a_read_ack_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req && !table_ack && !table_command_write |=> table_ack)
  else $error("table read not acknowledged in the next cycle");

  a_write_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req && !table_ack && table_command_write |-> ##[1:WRITE_ACK_MAX] table_ack)
  else $error("table write not acknowledged within %0d cycles", WRITE_ACK_MAX);

  // A stage that waits on the RAM word would take a write it never read.
  // Messages give way to the window grant alone, so every other window
  // access must find the pipeline empty.
  a_write_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) table_write |-> !pipeline_busy)
  else $error("table write or leg read while a message is in the pipeline");

  // A lane takes a relation write at most every RELATION_SPACING cycles
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_relation
    a_relation_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        relation_write[l] |=> !relation_write[l] [* RELATION_SPACING - 1])
    else $error("lane %0d relation writes closer than %0d cycles", l, RELATION_SPACING);
  end

  // ==========================================================================
  // Drain order of loaded items
  // ==========================================================================

  // Sequence numbers are compared for equality only, because a new
  // sequence base may lower them without a reset.
  logic             item_seen;
  logic [SEQ_W-1:0] item_seq_q;
  logic [ LANE_W:0] item_source_q;
  logic             item_closed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_seen     <= 1'b0;
      item_closed_q <= 1'b1;
    end else if (item_load) begin
      item_seen     <= 1'b1;
      item_seq_q    <= item_seq;
      item_source_q <= item_source;
      item_closed_q <= item_last;
    end
  end

  a_source_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_load && item_seen && !item_closed_q |->
      (item_seq == item_seq_q) && (item_source == item_source_q))
  else $error("router source left open before another one started");

  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_load && item_seen && item_closed_q && (item_seq == item_seq_q) |->
      item_source > item_source_q)
  else $error("router sources of one message out of drain order");

  // ==========================================================================
  // One order entry per message, in release order
  // ==========================================================================

  int fired_count;
  int loaded_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      fired_count  <= 0;
      loaded_count <= 0;
    end else begin
      fired_count  <= fired_count + int'(in_fire);
      loaded_count <= loaded_count + int'(order_load);
    end
  end

  a_entry_follows_message :
  assert property (@(posedge clk) disable iff (!rst_n) order_load |-> loaded_count < fired_count)
  else $error("order entry without a message");

  a_entry_per_message :
  assert property (@(posedge clk) disable iff (!rst_n) router_idle |-> loaded_count == fired_count)
  else $error("router idle with a message that has no order entry");

  localparam logic [MAX_LANES-1:0] LANES_PRESENT = MAX_LANES'((1 << NUM_LANES) - 1);

  logic unused_late;
  assign unused_late = order_next.late;

  logic [SEQ_W-1:0] fired_seq[$];
  logic [SEQ_W-1:0] direct_open[$];
  logic [SEQ_W-1:0] lane_open[NUM_LANES][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fired_seq.delete();
      direct_open.delete();
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_open[l].delete();
      end
    end else begin
      if (order_load) begin
        if (fired_seq.size() == 0) begin
          $error("order entry with no message taken");
        end else begin
          if (order_next.seq != fired_seq[0]) begin
            $error("order entry seq %0d, expected %0d", order_next.seq, fired_seq[0]);
          end
          void'(fired_seq.pop_front());
        end
        if (order_next.direct) begin
          direct_open.push_back(order_next.seq);
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (order_next.lanes[l]) begin
            lane_open[l].push_back(order_next.seq);
          end
        end
        if ((order_next.lanes & ~LANES_PRESENT) != '0) begin
          $error("order entry names a lane that is not built");
        end
        if (!order_next.direct && (order_next.lanes == '0)) begin
          $error("order entry names no source");
        end
      end

      if (direct_valid && direct_ready) begin
        if (direct_open.size() == 0) begin
          $error("direct event outside the sources of any order entry");
        end else if (direct_event.last) begin
          void'(direct_open.pop_front());
        end
      end

      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_valid[l] && lane_ready[l]) begin
          if (lane_open[l].size() == 0) begin
            $error("lane %0d command outside the lanes of any order entry", l);
          end else if (lane_cmd[l].last) begin
            void'(lane_open[l].pop_front());
          end
        end
      end


      if (router_idle) begin
        if (direct_open.size() != 0) begin
          $error("router idle with the direct source not closed");
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          if (lane_open[l].size() != 0) begin
            $error("router idle with lane %0d not closed", l);
          end
        end
      end

      if (in_fire) begin
        fired_seq.push_back(in_seq);
      end
    end
  end

endmodule
