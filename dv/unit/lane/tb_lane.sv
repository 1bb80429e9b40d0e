// ============================================================================
// tb_lane.sv : lane testbench against the reference book
// ============================================================================

module tb_lane_core #(
    parameter int SLOTS  = 256,
    parameter int INSTRS = 4
);

  import hsm_pkg::*;
  import tb_lane_model_pkg::*;

  localparam int LANE = 1;
  localparam int WATCHDOG = 20000;
  localparam int BASE_PRICE = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  hsm_lane_cmd_if cmd_if ();
  hsm_event_if evt_if ();

  hsm_lane #(
      .LANE            (LANE),
      .LANE_INSTRUMENTS(INSTRS),
      .LANE_SLOTS      (SLOTS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cmd   (cmd_if),
      .events(evt_if)
  );

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  lane_model model;
  lane_cmd_t pending[$];
  event_t expected[$];
  event_t observed[$];
  bit record_observed;
  int errors = 0;
  int checked = 0;
  int gap_max = 0;
  int gap_zero_percent = 100;
  int ready_percent = 100;
  int idle_cycles = 0;
  longint cycle = 0;

  // Random stream controls
  bit use_replace;
  bit use_fok;
  bit use_stp;
  bit use_iceberg;
  bit use_post_only;
  bit use_mass;
  bit use_prefill;
  bit use_uncross;
  int unsigned rng;

  // Instruments left in a call phase, where the book may cross
  bit call_phase[INSTRS];

  // Open quantity per order ID seen on the event stream
  longint unsigned tracked_open[int unsigned];

  function automatic int unsigned next_random(int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return (range == 0) ? 0 : rng % range;
  endfunction

  function automatic lane_cmd_t blank_cmd();
    lane_cmd_t c;
    c = '0;
    c.last = 1'b1;
    c.match = 1'b1;
    return c;
  endfunction

  function automatic lane_cmd_t add_cmd(
      int unsigned instr, bit side, int unsigned level, int unsigned qty, int unsigned session,
      int unsigned firm, int unsigned tif = TIF_REST, int unsigned display = 0,
      int unsigned stp = STP_NONE, bit post_only = 0, bit market = 0);
    lane_cmd_t c = blank_cmd();
    c.op = CMD_ADD;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument = INSTR_W'(100 + instr);
    c.base = PRICE_W'(BASE_PRICE * (instr + 1));
    c.side = side;
    c.market = market;
    c.level = market ? ((side == SIDE_BUY) ? 8'd255 : 8'd0) : LEVEL_W'(level);
    c.quantity = QTY_W'(qty);
    c.display = QTY_W'(display);
    c.session = SESSION_W'(session);
    c.firm = FIRM_W'(firm);
    c.tif = 2'(tif);
    c.stp = 2'(stp);
    c.post_only = post_only;
    c.client_id = CLIENT_ID_W'({next_random(32'hFFFF_FFFF), next_random(32'hFFFF_FFFF)});
    return c;
  endfunction

  function automatic lane_cmd_t cancel_cmd(order_id_t id, int unsigned session, int unsigned firm,
                                           bit priv_firm = 0);
    lane_cmd_t c = blank_cmd();
    c.op = CMD_CANCEL;
    c.order_id = id;
    c.session = SESSION_W'(session);
    c.firm = FIRM_W'(firm);
    c.priv_firm = priv_firm;
    c.instrument = INSTR_W'(next_random(1024));
    c.client_id = CLIENT_ID_W'({next_random(32'hFFFF_FFFF), next_random(32'hFFFF_FFFF)});
    return c;
  endfunction

  function automatic lane_cmd_t replace_cmd(
      order_id_t id, int unsigned instr, int unsigned level, int unsigned qty, int unsigned session,
      int unsigned firm, int unsigned stp = STP_NONE, bit post_only = 0);
    lane_cmd_t c = blank_cmd();
    c.op = CMD_REPLACE;
    c.order_id = id;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument = INSTR_W'(100 + instr);
    c.base = PRICE_W'(BASE_PRICE * (instr + 1));
    c.level = LEVEL_W'(level);
    c.quantity = QTY_W'(qty);
    c.session = SESSION_W'(session);
    c.firm = FIRM_W'(firm);
    c.stp = 2'(stp);
    c.post_only = post_only;
    c.client_id = CLIENT_ID_W'({next_random(32'hFFFF_FFFF), next_random(32'hFFFF_FFFF)});
    return c;
  endfunction

  function automatic lane_cmd_t uncross_cmd(int unsigned instr, int reference, bit last = 1);
    lane_cmd_t c = blank_cmd();
    c.op = CMD_UNCROSS;
    c.last = last;
    c.local_instr = LOCAL_INSTR_W'(instr);
    c.instrument = INSTR_W'(100 + instr);
    c.base = PRICE_W'(BASE_PRICE * (instr + 1));
    c.ref_price = PRICE_W'(reference);
    return c;
  endfunction

  function automatic order_id_t id_of(int unsigned slot, int unsigned gen);
    order_id_t id;
    id.transient = 0;
    id.lane = LANE_W'(LANE);
    id.slot = SLOT_W'(slot);
    id.gen = GEN_W'(gen);
    return id;
  endfunction

  // ==========================================================================
  // Command driver
  // ==========================================================================

  int gap = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      cmd_if.valid <= 1'b0;
      gap = 0;
    end else begin
      if (cmd_if.valid && cmd_if.ready) begin
        if ((cmd_if.cmd.op == CMD_ADD || cmd_if.cmd.op == CMD_REPLACE) && !cmd_if.cmd.match)
          call_phase[cmd_if.cmd.local_instr] = 1;
        if (cmd_if.cmd.op == CMD_UNCROSS) call_phase[cmd_if.cmd.local_instr] = 0;
        model.process(cmd_if.cmd);
        while (model.out.size() != 0) expected.push_back(model.out.pop_front());
        void'(pending.pop_front());
        gap = (gap_max == 0 || $urandom_range(99) < gap_zero_percent) ? 0 :
            $urandom_range(gap_max, 1);
      end
      if (gap > 0) begin
        gap--;
        cmd_if.valid <= 1'b0;
      end else if (pending.size() != 0) begin
        cmd_if.valid <= 1'b1;
        cmd_if.cmd   <= pending[0];
      end else begin
        cmd_if.valid <= 1'b0;
      end
    end
  end

  // Event sink with backpressure
  always @(posedge clk) begin
    evt_if.ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  // ==========================================================================
  // Event checker
  // ==========================================================================

  function automatic string show(event_t e);
    return $sformatf(
        "kind %0d last %0d reason %0d side %0d instr %0d session %0d id %h qty %0d leaves %0d price %0d client %h contra %0d/%h/%0d",
        e.kind,
        e.last,
        e.reason,
        e.side,
        e.instrument,
        e.session,
        e.order_id,
        e.quantity,
        e.leaves,
        e.price,
        e.client_id,
        e.contra_session,
        e.contra_order_id,
        e.contra_leaves
    );
  endfunction

  function automatic void track(event_t e);
    int unsigned id = int'(e.order_id);
    int unsigned contra = int'(e.contra_order_id);
    case (e.kind)
      EVT_ACK: tracked_open[id] = e.quantity;
      EVT_REPLACED: tracked_open[id] = e.quantity;
      EVT_FILL: begin
        if (!tracked_open.exists(
                id
            ) || tracked_open[id] < e.quantity || !tracked_open.exists(
                contra
            ) || tracked_open[contra] < e.quantity) begin
          $error("fill of %0d exceeds the open quantity", e.quantity);
          errors++;
        end else begin
          tracked_open[id] -= e.quantity;
          tracked_open[contra] -= e.quantity;
          if (tracked_open[id] != e.leaves || tracked_open[contra] != e.contra_leaves) begin
            $error("fill leaves %0d/%0d, conserved quantity gives %0d/%0d", e.leaves,
                   e.contra_leaves, tracked_open[id], tracked_open[contra]);
            errors++;
          end
        end
      end
      EVT_CANCELLED: begin
        if (!tracked_open.exists(id) || tracked_open[id] != e.quantity) begin
          $error("cancel of %0d differs from the open quantity %0d", e.quantity,
                 tracked_open.exists(id) ? tracked_open[id] : -1);
          errors++;
        end
        tracked_open[id] = 0;
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt_if.valid && evt_if.ready) begin
      if (record_observed) observed.push_back(evt_if.evt);
      if (expected.size() == 0) begin
        $error("unexpected event %s", show(evt_if.evt));
        errors++;
      end else begin
        // A block variable is static, so its initializer would run once only
        event_t want;
        want = expected.pop_front();
        if (evt_if.evt !== want) begin
          $error("event mismatch\n  got  %s\n  want %s", show(evt_if.evt), show(want));
          errors++;
        end
        checked++;
      end
      track(evt_if.evt);
    end
  end

  // ==========================================================================
  // Watchdog and helpers
  // ==========================================================================

  longint last_progress = 0;

  always @(posedge clk) begin
    if ((evt_if.valid && evt_if.ready) || (cmd_if.valid && cmd_if.ready) ||
        (pending.size() == 0 && expected.size() == 0)) begin
      last_progress = cycle;
    end
    if (cycle - last_progress > WATCHDOG) begin
      $error("watchdog: no progress for %0d cycles, %0d commands and %0d events outstanding",
             WATCHDOG, pending.size(), expected.size());
      $display("engine states %0d %0d %0d, event valid %0d", u_dut.u_matcher.u_command.state,
               u_dut.u_matcher.u_sweep.state, u_dut.u_matcher.u_cancel.state, evt_if.valid);
      $fatal(1, "TEST FAILED");
    end
  end

  task automatic reset_dut();
    rst_n <= 1'b0;
    cmd_if.cfg_write <= 1'b0;
    cmd_if.cfg_relation <= 1'b0;
    cmd_if.cfg_rel <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    model.reset();
    tracked_open.delete();
    foreach (call_phase[i]) call_phase[i] = 0;
    @(posedge clk);
    for (int i = 0; i < INSTRS; i++) begin
      cmd_if.cfg_write      <= 1'b1;
      cmd_if.cfg_local      <= LOCAL_INSTR_W'(i);
      cmd_if.cfg_instrument <= INSTR_W'(100 + i);
      cmd_if.cfg_base       <= PRICE_W'(BASE_PRICE * (i + 1));
      model.configure(i, 100 + i, BASE_PRICE * (i + 1));
      @(posedge clk);
    end
    cmd_if.cfg_write <= 1'b0;
    @(posedge clk);
  endtask

  task automatic drain();
    while (pending.size() != 0 || expected.size() != 0 || (u_dut.u_matcher.u_command.state != 0) || u_dut.u_matcher.post_valid)
      @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic send(lane_cmd_t c);
    pending.push_back(c);
  endtask

  task automatic run(lane_cmd_t c);
    pending.push_back(c);
    drain();
  endtask

  function automatic void check_book();
    for (int i = 0; i < INSTRS; i++) begin
      if (!call_phase[i] && model.book_crossed(i)) begin
        $error("book of instrument %0d is crossed", i);
        errors++;
      end
    end
  endfunction

  function automatic void check_conservation();
    longint unsigned model_open = 0;
    longint unsigned seen_open = 0;
    foreach (model.orders[s]) begin
      if (model.orders[s].valid) begin
        int unsigned id = int'(id_of(s, model.orders[s].gen));
        model_open += model.orders[s].open;
        if (!tracked_open.exists(id) || tracked_open[id] != model.orders[s].open) begin
          $error("slot %0d open %0d, event stream gives %0d", s, model.orders[s].open,
                 tracked_open.exists(id) ? tracked_open[id] : -1);
          errors++;
        end
      end
    end
    foreach (tracked_open[id]) seen_open += tracked_open[id];
    if (seen_open != model_open) begin
      $error("open quantity on the event stream %0d, in the book %0d", seen_open, model_open);
      errors++;
    end
    if (model.added_qty + model.replaced_up != model.filled_qty + model.cancelled_qty +
        model.replaced_down + model.open_total()) begin
      $error("quantity not conserved: in %0d, out %0d", model.added_qty + model.replaced_up,
             model.filled_qty + model.cancelled_qty + model.replaced_down + model.open_total());
      errors++;
    end
  endfunction

  `include "tb_lane_tests.svh"

endmodule

module tb_lane;
  tb_lane_core #(
      .SLOTS (256),
      .INSTRS(4)
  ) u_core ();
endmodule

module tb_lane_small;
  tb_lane_core #(
      .SLOTS (64),
      .INSTRS(4)
  ) u_core ();
endmodule

module tb_lane_layout;
  tb_lane_core #(
      .SLOTS (4096),
      .INSTRS(64)
  ) u_core ();
endmodule

module tb_lane_full;
  tb_lane_core #(
      .SLOTS (32768),
      .INSTRS(256)
  ) u_core ();
endmodule
