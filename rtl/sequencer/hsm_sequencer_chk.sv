// ============================================================================
// hsm_sequencer_chk.sv : release order and output handshake assertions
// ============================================================================

module hsm_sequencer_chk
  import hsm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        seq_base_load,
    input logic        [    SEQ_W-1:0] seq_base,
    input logic        [NUM_PORTS-1:0] head_valid,
    input port_entry_t                 head         [NUM_PORTS],
    input logic        [NUM_PORTS-1:0] pop,
    input logic                        out_valid,
    input seq_msg_t                    out_data,
    input logic                        fire
);

  localparam int KEY_W = TS_W + PORT_W;

  // ==========================================================================
  // Released key, frontier and sequence, kept here
  // ==========================================================================

  logic [    KEY_W-1:0] key             [NUM_PORTS];
  logic [    KEY_W-1:0] popped_key;
  logic                 popped_injected;
  logic [   PORT_W-1:0] popped_port;
  logic [    KEY_W-1:0] max_key;
  logic                 any_released;
  logic                 expect_late;
  logic [    SEQ_W-1:0] expect_seq;
  logic [    SEQ_W-1:0] count_seq;
  logic [NUM_PORTS-1:0] head_seen;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_key
    assign key[p] = {head[p].key_ts, PORT_W'(p) - head[p].key_ts[PORT_W-1:0]};
  end

  always_comb begin
    popped_key      = '0;
    popped_injected = 1'b0;
    popped_port     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pop[p]) begin
        popped_key      = key[p];
        popped_injected = head[p].injected;
        popped_port     = PORT_W'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      max_key      <= '0;
      any_released <= 1'b0;
      count_seq    <= '0;
      head_seen    <= '0;
    end else begin
      head_seen <= head_valid & ~pop;
      if (seq_base_load) begin
        count_seq <= seq_base;
      end else if (|pop) begin
        count_seq <= count_seq + 1'b1;
      end
      if (|pop) begin
        any_released <= 1'b1;
        if (!any_released || popped_key > max_key) begin
          max_key <= popped_key;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|pop) begin
      expect_late <= any_released && popped_key < max_key && !popped_injected;
      expect_seq  <= count_seq;
    end
  end

  // A head that was already there last cycle and is still there must not
  // be passed over by a smaller popped key
  logic skipped;

  always_comb begin
    skipped = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (|pop && !pop[q] && head_seen[q] && head_valid[q] && key[q] < popped_key) begin
        skipped = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop));

  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_valid) == '0);

  no_release_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> run);

  release_frees_output :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> !out_valid || fire);

  smallest_head :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |-> !skipped);

  pop_loads_output :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_valid && out_data.port == $past(
      popped_port
  ));

  output_from_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !$past(
      out_valid && !fire
  ) |-> $past(
      |pop
  ));

  late_is_below_frontier :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_data.msg.late == expect_late);

  in_order_unless_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      |pop && !popped_injected && any_released && popped_key < max_key |=> out_data.msg.late);

  consecutive_seq :
  assert property (@(posedge clk) disable iff (!rst_n) |pop |=> out_data.seq == expect_seq);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !fire |=> out_valid && $stable(
      out_data
  ));

endmodule
