// ============================================================================
// hsm_router.sv : instrument table, checks and lane routing
// ============================================================================

module hsm_router
  import hsm_pkg::*;
#(
    parameter int NUM_LANES        = FULL_LANES,
    parameter int LANE_INSTRUMENTS = FULL_LANE_INSTR
) (
    input logic                  clk,
    input logic                  rst_n,
          hsm_seq_if.router      in,
          hsm_lane_cmd_if.router lanes      [NUM_LANES],
          hsm_order_if.router    order,
          hsm_event_if.source    direct,
          hsm_table_if.unit      instr_table,
          hsm_cfg_if.router      cfg
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int INPUT_DEPTH = 2;
  localparam int INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);

  // Each lane gets a command queue of its own, so a message for a busy lane
  // does not hold messages for the others while it waits.
  localparam int LANE_QUEUE_DEPTH = 8;
  localparam logic [MAX_LANES-1:0] LANES_PRESENT = MAX_LANES'((1 << NUM_LANES) - 1);

  if (NUM_LANES < 1 || NUM_LANES > MAX_LANES || LANE_INSTRUMENTS > MAX_LANE_INSTR) begin : g_bad_size
    $error("hsm_router: unsupported NUM_LANES or LANE_INSTRUMENTS");
  end

  // The phase lives in flops, so the RAM word holds the rest of the entry
  typedef struct packed {
    logic [1:0]               link_valid;
    logic [INSTR_W-1:0]       link1;
    logic [INSTR_W-1:0]       link0;
    logic                     kind;
    logic [PRICE_W-1:0]       ref_price;
    logic [PRICE_W-1:0]       base;
    logic [LOCAL_INSTR_W-1:0] local_index;
    logic [LANE_W-1:0]        lane;
  } table_word_t;

  localparam int WORD_W = $bits(table_word_t);

  typedef logic [LANE_W-1:0] lane_index_t;


  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Input FIFO
  seq_msg_t                                 head;
  logic                                     head_valid;
  logic                                     head_pop;
  logic                                     head_read;
  logic                                     head_serial;
  logic          [  INPUT_COUNT_W-1:0]      input_count;

  // Table storage
  logic          [NUM_INSTRUMENTS-1:0]      configured;
  logic          [NUM_INSTRUMENTS-1:0][1:0] phase;
  lane_index_t   [NUM_INSTRUMENTS-1:0]      lane_of;
  logic          [NUM_INSTRUMENTS-1:0]      usable;
  logic          [NUM_INSTRUMENTS-1:0]      related;
  logic                                     ram_ce;
  logic                                     ram_we;
  logic          [        INSTR_W-1:0]      ram_addr;
  table_word_t                              ram_wdata;
  table_word_t                              ram_rdata;
  instr_entry_t                             ram_entry;
  table_word_t                              ram_word;
  table_word_t                              word_q;
  logic                                     word_wait;
  logic                                     word_held;

  // Register window
  logic          [        INSTR_W-1:0]      table_addr;
  logic                                     table_grant;
  logic                                     table_ack;
  logic                                     table_read_ack;
  logic                                     table_configured;
  logic          [                1:0]      table_phase;
  logic                                     wdata_configured;
  instr_entry_t                             wdata_entry;
  logic                                     table_ram_access;
  logic                                     table_ram_write;
  logic          [        INSTR_W-1:0]      table_ram_addr;
  instr_entry_t                             table_ram_wdata;
  logic                                     flag_write;
  logic          [        INSTR_W-1:0]      flag_addr;
  logic                                     flag_configured;
  logic          [                1:0]      flag_phase;
  logic          [         LANE_W-1:0]      flag_lane;
  logic                                     flag_related;
  logic                                     copy_write;
  logic          [         LANE_W-1:0]      copy_lane;
  logic          [  LOCAL_INSTR_W-1:0]      copy_local;
  logic          [        PRICE_W-1:0]      copy_base;
  logic                                     relation_write;
  logic          [         LANE_W-1:0]      relation_lane;
  relation_cfg_t                            relation;

  // Read stage
  logic                                     read_valid;
  logic                                     read_advance;
  logic                                     read_used_ram;
  logic                                     read_serial;
  seq_msg_t                                 read_msg;

  // Band stage
  logic                                     band_valid;
  logic                                     band_advance;
  logic                                     band_free;
  logic                                     band_serial;
  seq_msg_t                                 band_msg;
  logic                                     band_configured;
  logic          [                1:0]      band_phase;
  table_word_t                              band_word;
  logic          [        LEVEL_W-1:0]      band_level;
  logic                                     band_in;
  logic          [         LANE_W-1:0]      band_order_lane;

  // Issue stage
  logic                                     issue_valid;
  logic                                     issue_serial;
  seq_msg_t                                 issue_msg;
  logic                                     issue_configured;
  logic          [                1:0]      issue_phase;
  table_word_t                              issue_word;
  logic          [        LEVEL_W-1:0]      issue_level;
  logic                                     issue_in_band;
  logic                                     issue_done;
  logic          [                1:0]      sent_direct;
  logic          [      MAX_LANES-1:0]      sent_lanes;
  logic                                     sent_order;
  logic                                     update_done;

  // Plan of the message in the issue stage
  msg_t                                     msg;
  logic          [      MAX_LANES-1:0]      lanes_on;
  logic                                     table_lane_on;
  logic                                     order_lane_on;
  logic          [                1:0]      plan_direct_count;
  event_t                                   plan_event        [        2];
  logic          [      MAX_LANES-1:0]      plan_lanes;
  lane_cmd_t                                plan_cmd;
  logic                                     plan_special;
  logic          [         LANE_W-1:0]      plan_special_lane;
  lane_cmd_t                                plan_special_cmd;
  logic                                     plan_walk;
  logic                                     plan_phase_update;
  logic                                     plan_ref_update;

  // Issue sequencing
  logic                                     direct_left;
  logic          [      MAX_LANES-1:0]      lanes_left;
  logic          [         LANE_W-1:0]      next_lane;
  logic                                     all_free;
  logic                                     direct_free;
  logic          [      MAX_LANES-1:0]      lane_free;
  logic                                     order_free;
  logic                                     load_order;
  logic                                     load_direct;
  logic                                     load_lane;
  logic          [         LANE_W-1:0]      load_lane_index;
  event_t                                   next_event;
  lane_cmd_t                                next_cmd;
  logic                                     update_now;
  logic                                     phase_update;
  logic                                     ref_write;
  order_entry_t                             order_next;

  // Walk
  logic          [        INSTR_W-1:0]      walk_index;
  logic          [         LANE_W-1:0]      walk_lane;
  logic                                     walk_active;
  logic                                     walk_read;
  logic                                     walk_wait;
  logic                                     walk_advance;
  logic                                     walk_restart;
  logic          [        INSTR_W-1:0]      walk_ahead;
  logic                                     look_usable;
  logic          [                1:0]      look_phase;
  logic                                     look_related;
  logic                                     look_valid;
  logic                                     walk_commit;
  event_t                                   walk_event;
  lane_cmd_t                                walk_cmd;
  logic                                     walk_load_direct;
  logic                                     walk_load_lane;

  // Outputs
  logic                                     order_valid_q;
  order_entry_t                             order_entry_q;
  logic                                     direct_valid_q;
  event_t                                   direct_event_q;
  logic          [      NUM_LANES-1:0]      lane_valid_q;
  lane_cmd_t     [      NUM_LANES-1:0]      lane_cmd_q;
  logic          [      NUM_LANES-1:0]      lane_ready;
  logic          [      NUM_LANES-1:0]      lane_room;
  logic          [      NUM_LANES-1:0]      cfg_write_q;
  logic          [  LOCAL_INSTR_W-1:0]      cfg_local_q       [NUM_LANES];
  logic          [        INSTR_W-1:0]      cfg_instrument_q  [NUM_LANES];
  logic          [        PRICE_W-1:0]      cfg_base_q        [NUM_LANES];
  logic          [      NUM_LANES-1:0]      cfg_relation_q;
  relation_cfg_t                            cfg_rel_q         [NUM_LANES];

  // ==========================================================================
  // Input FIFO
  // ==========================================================================

  hsm_fifo_flop #(
      .WIDTH(SEQ_MSG_W),
      .DEPTH(INPUT_DEPTH)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in.fire),
      .in_ready (in.router_ready),
      .in_data  (in.data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (input_count)
  );

  // Messages that read the table
  always_comb begin
    head_read   = 1'b0;
    head_serial = 1'b0;
    if (head.msg.verdict == '0) begin
      case (head.msg.msg_type)
        MSG_ADD, MSG_REPLACE: head_read = 1'b1;
        MSG_CONTROL: begin
          head_serial = (head.msg.action == CTL_SET_PHASE) || (head.msg.action == CTL_SET_REFERENCE);
          head_read = (head.msg.action == CTL_SET_REFERENCE) ||
              ((head.msg.action == CTL_SET_PHASE) && !head.msg.scope);
        end
        default: ;
      endcase
    end
  end

  // A phase or reference change holds later messages until the table is
  // updated, so they read it in sequence order.
  assign head_pop = head_valid && (!read_valid || read_advance) &&
      !((read_valid && read_serial) || (band_valid && band_serial) ||
        (issue_valid && issue_serial)) && !(head_read && table_grant);

  // ==========================================================================
  // Instrument table
  // ==========================================================================

  assign table_addr = instr_table.addr;
  assign wdata_configured = instr_table.wdata[INSTR_ENTRY_W];
  assign wdata_entry = instr_table.wdata[INSTR_ENTRY_W-1:0];

  // Window writes and the relation rules. The window takes the RAM at once
  // and a stalled user keeps a copy of its word, so a window read never
  // waits on output backpressure. The other accesses of a write sequence
  // come only while the engine is stopped, so messages and the walk give
  // way to the grant alone.
  hsm_router_table u_table_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .req             (instr_table.req),
      .write           (instr_table.write),
      .addr            (table_addr),
      .wdata_configured(wdata_configured),
      .wdata_entry     (wdata_entry),
      .grant           (table_grant),
      .ack             (table_ack),
      .read_ack        (table_read_ack),
      .status          (cfg.instr_status),
      .shown_configured(table_configured),
      .shown_phase     (table_phase),
      .configured      (configured),
      .phase           (phase),
      .related         (related),
      .ram_access      (table_ram_access),
      .ram_write       (table_ram_write),
      .ram_addr        (table_ram_addr),
      .ram_wdata       (table_ram_wdata),
      .ram_rdata       (ram_entry),
      .flag_write      (flag_write),
      .flag_addr       (flag_addr),
      .flag_configured (flag_configured),
      .flag_phase      (flag_phase),
      .flag_lane       (flag_lane),
      .flag_related    (flag_related),
      .copy_write      (copy_write),
      .copy_lane       (copy_lane),
      .copy_local      (copy_local),
      .copy_base       (copy_base),
      .relation_write  (relation_write),
      .relation_lane   (relation_lane),
      .relation        (relation)
  );

  assign ram_ce = table_ram_access || (head_pop && head_read) || walk_read || ref_write;
  assign ram_we = table_ram_write || ref_write;

  always_comb begin
    ram_addr  = head.msg.instrument;
    ram_wdata = issue_word;
    if (table_ram_access) begin
      ram_addr = table_ram_addr;
      ram_wdata = '{
          link_valid: table_ram_wdata.link_valid,
          link1: table_ram_wdata.link1,
          link0: table_ram_wdata.link0,
          kind: table_ram_wdata.kind,
          ref_price: table_ram_wdata.ref_price,
          base: table_ram_wdata.base,
          local_index: table_ram_wdata.local_index,
          lane: table_ram_wdata.lane
      };
    end else if (walk_read) begin
      ram_addr = walk_index;
    end else if (ref_write) begin
      ram_addr            = msg.instrument;
      ram_wdata.ref_price = msg.price;
    end
  end

  hsm_ram_sp #(
      .DEPTH  (NUM_INSTRUMENTS),
      .SLICE_W(WORD_W),
      .SLICES (1)
  ) u_table (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ram_entry = '{
          link_valid: ram_rdata.link_valid,
          link1: ram_rdata.link1,
          link0: ram_rdata.link0,
          kind: ram_rdata.kind,
          phase: PHASE_CLOSED,
          ref_price: ram_rdata.ref_price,
          base: ram_rdata.base,
          local_index: ram_rdata.local_index,
          lane: ram_rdata.lane
      };

  // Configured flags, lanes, relation flags and phases
  // They load by rows of TABLE_ROW entries, one enable a row, so that a row
  // shares one clock gate. An entry of a loading row that is not written
  // takes its own value. The lane is kept here as well as in the RAM because
  // the walk and its commit need every entry's lane enable at once.
  localparam int TABLE_ROW = 32;
  localparam int ROW_W = $clog2(TABLE_ROW);

  for (genvar r = 0; r < NUM_INSTRUMENTS / TABLE_ROW; r++) begin : g_row

    logic row_write;
    logic row_phase;

    assign row_write = flag_write && (flag_addr[INSTR_W-1:ROW_W] == (INSTR_W - ROW_W)'(r));
    assign row_phase = row_write || walk_commit ||
        (phase_update && (msg.instrument[INSTR_W-1:ROW_W] == (INSTR_W - ROW_W)'(r)));

    for (genvar k = 0; k < TABLE_ROW; k++) begin : g_entry

      localparam int I = r * TABLE_ROW + k;

      logic write_here;
      logic phase_here;

      assign write_here = flag_write && (flag_addr == INSTR_W'(I));
      assign usable[I] = configured[I] && lanes_on[lane_of[I]];
      assign phase_here = write_here || (phase_update && (msg.instrument == INSTR_W'(I))) ||
          (walk_commit && usable[I]);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          configured[I] <= 1'b0;
          lane_of[I]    <= '0;
          related[I]    <= 1'b0;
        end else if (row_write) begin
          configured[I] <= write_here ? flag_configured : configured[I];
          lane_of[I]    <= write_here ? flag_lane : lane_of[I];
          related[I]    <= write_here ? flag_related : related[I];
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          phase[I] <= PHASE_CLOSED;
        end else if (row_phase) begin
          phase[I] <= !phase_here ? phase[I] : write_here ? flag_phase : msg.phase;
        end
      end

    end
  end

  // Read data of the window
  // The RAM output also serves message lookups, so the read data is shown
  // live in its acknowledge cycle and held from a copy after it.
  logic [INSTR_ENTRY_W:0] table_rdata_live;
  logic [INSTR_ENTRY_W:0] table_rdata_q;

  assign table_rdata_live = {
    table_configured,
    ram_rdata.link_valid,
    ram_rdata.link1,
    ram_rdata.link0,
    ram_rdata.kind,
    table_phase,
    ram_rdata.ref_price,
    ram_rdata.base,
    ram_rdata.local_index,
    ram_rdata.lane
  };

  always_ff @(posedge clk) begin
    if (table_read_ack) begin
      table_rdata_q <= table_rdata_live;
    end
  end

  assign instr_table.ack   = table_ack;
  assign instr_table.rdata = table_read_ack ? table_rdata_live : table_rdata_q;

  // Lane copies of the table and of the relations
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_write_q    <= '0;
      cfg_relation_q <= '0;
    end else if (copy_write || relation_write || (cfg_write_q != '0) ||
                 (cfg_relation_q != '0)) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        cfg_write_q[l]    <= copy_write && (copy_lane == LANE_W'(l));
        cfg_relation_q[l] <= relation_write && (relation_lane == LANE_W'(l));
      end
    end
  end

  // A copy per lane, so the fields of a lane hold while others are written
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_cfg
    always_ff @(posedge clk) begin
      if (copy_write && (copy_lane == LANE_W'(l))) begin
        cfg_local_q[l]      <= copy_local;
        cfg_instrument_q[l] <= table_addr;
        cfg_base_q[l]       <= copy_base;
      end
    end

    always_ff @(posedge clk) begin
      if (relation_write && (relation_lane == LANE_W'(l))) begin
        cfg_rel_q[l] <= relation;
      end
    end
  end

  // RAM word copy
  // The read stage and the walk share one copy. They never wait on the RAM
  // at the same time, because no message leaves the input FIFO while the
  // walk message is in the pipeline.
  assign word_wait = (read_valid && read_used_ram && !read_advance) || walk_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_held <= 1'b0;
    end else if (word_wait || word_held) begin
      word_held <= word_wait;
    end
  end

  always_ff @(posedge clk) begin
    if (word_wait && !word_held) begin
      word_q <= ram_rdata;
    end
  end

  assign ram_word = word_held ? word_q : ram_rdata;

  // ==========================================================================
  // Read stage
  // ==========================================================================

  assign read_advance = read_valid && (!band_valid || band_advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (head_pop || read_advance) begin
      read_valid <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      read_msg      <= head;
      read_used_ram <= head_read;
      read_serial   <= head_serial;
    end
  end

  // ==========================================================================
  // Band stage
  // ==========================================================================

  // The configured flag and phase are read here from the registered
  // instrument, not at the pop, to keep the 1,024-way selection off the
  // input FIFO path. Neither changes while a message that uses them waits in
  // the read stage, because serial messages hold the pop and the register
  // block refuses window writes unless the engine is stopped.

  assign band_advance = band_valid && !issue_valid;
  assign band_free    = !band_valid || !issue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_valid <= 1'b0;
    end else if (read_advance || band_advance) begin
      band_valid <= read_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (read_advance) begin
      band_msg    <= read_msg;
      band_serial <= read_serial;
    end
  end

  // The flags load whenever the stage is free, not on read_advance, so the
  // wide fan-out of read_advance stays out of the 1,024-way selection. With
  // the read stage empty they take a value that nothing uses.
  always_ff @(posedge clk) begin
    if (band_free) begin
      band_configured <= configured[read_msg.msg.instrument];
      band_phase      <= phase[read_msg.msg.instrument];
    end
  end

  always_ff @(posedge clk) begin
    if (read_advance && read_used_ram) begin
      band_word <= ram_word;
    end
  end

  // Level and band of the price
  hsm_router_band u_band (
      .price  (band_msg.msg.price),
      .base   (band_word.base),
      .level  (band_level),
      .in_band(band_in)
  );

  // ==========================================================================
  // Issue stage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (band_advance || issue_done) begin
      issue_valid <= band_advance;
    end
  end

  // The lane enables of the message are looked up a stage early, which
  // keeps the LANE_ENABLE selection off the plan and the lane queue writes.
  // LANE_ENABLE changes only while the engine is stopped.
  assign band_order_lane = band_msg.msg.order_id[SLOT_W+GEN_W+:LANE_W];

  always_ff @(posedge clk) begin
    if (band_advance) begin
      issue_msg        <= band_msg;
      issue_serial     <= band_serial;
      issue_configured <= band_configured;
      issue_phase      <= band_phase;
      issue_word       <= band_word;
      issue_level      <= band_level;
      issue_in_band    <= band_in;
      table_lane_on    <= lanes_on[band_word.lane];
      order_lane_on    <= lanes_on[band_order_lane];
    end
  end

  // --------------------------------------------------------------------------
  // Checks and plan
  // --------------------------------------------------------------------------

  assign msg = issue_msg.msg;

  // LANE_ENABLE is taken through a register of its own, so the plan starts
  // from a flop and not from the register block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lanes_on <= '0;
    end else if ((cfg.lane_enable & LANES_PRESENT) != lanes_on) begin
      lanes_on <= cfg.lane_enable & LANES_PRESENT;
    end
  end

  hsm_router_plan u_plan (
      .msg              (msg),
      .firm             (issue_msg.firm),
      .priv_firm        (issue_msg.priv_firm),
      .issue_configured (issue_configured),
      .issue_phase      (issue_phase),
      .word_lane        (issue_word.lane),
      .word_local       (issue_word.local_index),
      .word_base        (issue_word.base),
      .word_ref         (issue_word.ref_price),
      .word_related     (issue_word.link_valid != '0),
      .issue_level      (issue_level),
      .issue_in_band    (issue_in_band),
      .table_lane_on    (table_lane_on),
      .order_lane_on    (order_lane_on),
      .lanes_on         (lanes_on),
      .plan_direct_count(plan_direct_count),
      .plan_event       (plan_event),
      .plan_lanes       (plan_lanes),
      .plan_cmd         (plan_cmd),
      .plan_special     (plan_special),
      .plan_special_lane(plan_special_lane),
      .plan_special_cmd (plan_special_cmd),
      .plan_walk        (plan_walk),
      .plan_phase_update(plan_phase_update),
      .plan_ref_update  (plan_ref_update)
  );

  // --------------------------------------------------------------------------
  // Issue sequencing
  // --------------------------------------------------------------------------

  // Items leave in the merger's drain order, each source closed by its end
  // mark before the next one starts, and the issue stage waits only on the
  // register of the item it holds. Interleaved sources deadlock against the
  // merger. Items follow their order entry, never lead it.
  assign order_free  = !order_valid_q || order.ready;
  assign direct_free = !direct_valid_q || direct.ready;

  always_comb begin
    lane_free = '1;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_free[l] = lane_room[l];
    end
  end

  assign all_free    = direct_free && (&lane_free);
  assign direct_left = sent_direct != plan_direct_count;
  assign lanes_left  = plan_lanes & ~sent_lanes;

  always_comb begin
    next_lane = '0;
    for (int l = MAX_LANES - 1; l >= 0; l--) begin
      if (lanes_left[l]) begin
        next_lane = LANE_W'(l);
      end
    end
  end

  assign order_next = '{
          seq: issue_msg.seq,
          late: msg.late,
          direct: plan_walk || (plan_direct_count != 2'd0),
          lanes: plan_lanes
      };

  assign load_order = issue_valid && !sent_order && order_free;

  assign update_now = issue_valid && !update_done && (plan_phase_update || plan_ref_update) &&
      !(plan_ref_update && table_grant);
  assign phase_update = update_now && plan_phase_update;
  assign ref_write = update_now && plan_ref_update;

  always_comb begin
    load_direct     = 1'b0;
    load_lane       = 1'b0;
    load_lane_index = next_lane;
    next_event      = plan_event[sent_direct[0]];
    next_cmd        = plan_cmd;
    issue_done      = 1'b0;

    if (issue_valid && !plan_walk) begin
      if (direct_left) begin
        load_direct = direct_free && (sent_order || load_order);
      end else if (lanes_left != '0) begin
        load_lane = lane_free[next_lane] && (sent_order || load_order);
        if (plan_special && (next_lane == plan_special_lane)) begin
          next_cmd = plan_special_cmd;
        end
      end
      issue_done = (sent_order || load_order) &&
          (update_done || update_now || !(plan_phase_update || plan_ref_update)) &&
          ((!direct_left && (lanes_left == '0)) ||
           (!direct_left && load_lane && ((lanes_left & ~(MAX_LANES'(1) << next_lane)) == '0)) ||
           (load_direct && (sent_direct + 2'd1 == plan_direct_count) && (plan_lanes == '0)));
    end else if (issue_valid) begin
      load_direct     = walk_load_direct;
      load_lane       = walk_load_lane;
      load_lane_index = walk_lane;
      next_event      = walk_event;
      next_cmd        = walk_cmd;
      issue_done      = walk_commit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_direct <= '0;
      sent_lanes  <= '0;
      sent_order  <= 1'b0;
      update_done <= 1'b0;
    end else if (band_advance || issue_done) begin
      sent_direct <= '0;
      sent_lanes  <= '0;
      sent_order  <= 1'b0;
      update_done <= 1'b0;
    end else if (issue_valid) begin
      if (load_direct && !plan_walk) begin
        sent_direct <= sent_direct + 2'd1;
      end
      if (load_lane && !plan_walk) begin
        sent_lanes[next_lane] <= 1'b1;
      end
      if (load_order) begin
        sent_order <= 1'b1;
      end
      if (update_now) begin
        update_done <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // All-instruments phase walk
  // ==========================================================================

  hsm_router_look u_look (
      .clk         (clk),
      .rst_n       (rst_n),
      .usable      (usable),
      .phase       (phase),
      .index       (walk_index),
      .index_ahead (walk_ahead),
      .advance     (walk_advance),
      .restart     (walk_restart),
      .related     (related),
      .flag_write  (flag_write),
      .look_usable (look_usable),
      .look_phase  (look_phase),
      .look_related(look_related),
      .look_valid  (look_valid)
  );

  assign walk_active = issue_valid && plan_walk && (sent_order || load_order) && look_valid;

  // An instrument on a lane that is not usable counts as unconfigured for
  // the walk, so it keeps its phase and gets no phase update.
  hsm_router_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (band_advance),
      .active          (walk_active),
      .new_phase       (msg.phase),
      .session         (msg.session),
      .instrument      (msg.instrument),
      .client_id       (msg.client_id),
      .lanes_on        (lanes_on),
      .all_free        (all_free),
      .table_grant     (table_grant),
      .index           (walk_index),
      .index_ahead     (walk_ahead),
      .index_advance   (walk_advance),
      .index_restart   (walk_restart),
      .index_configured(look_usable),
      .index_phase     (look_phase),
      .index_related   (look_related),
      .read            (walk_read),
      .wait_word       (walk_wait),
      .rdata_lane      (ram_word.lane),
      .rdata_local     (ram_word.local_index),
      .rdata_base      (ram_word.base),
      .rdata_ref       (ram_word.ref_price),
      .load_direct     (walk_load_direct),
      .load_lane       (walk_load_lane),
      .lane            (walk_lane),
      .evt             (walk_event),
      .cmd             (walk_cmd),
      .commit          (walk_commit)
  );

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_valid_q <= 1'b0;
    end else if (load_order || order.ready) begin
      order_valid_q <= load_order;
    end
  end

  always_ff @(posedge clk) begin
    if (load_order) begin
      order_entry_q <= order_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else if (load_direct || direct.ready) begin
      direct_valid_q <= load_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (load_direct) begin
      direct_event_q <= next_event;
    end
  end

  assign order.valid  = order_valid_q;
  assign order.entry  = order_entry_q;
  assign direct.valid = direct_valid_q;
  assign direct.evt   = direct_event_q;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane

    logic load_here;

    assign load_here     = load_lane && (load_lane_index == LANE_W'(l));
    assign lane_ready[l] = lanes[l].ready;

    /* verilator lint_off PINCONNECTEMPTY */
    hsm_fifo_flop #(
        .WIDTH(LANE_CMD_W),
        .DEPTH(LANE_QUEUE_DEPTH)
    ) u_lane_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (load_here),
        .in_ready (lane_room[l]),
        .in_data  (next_cmd),
        .out_valid(lane_valid_q[l]),
        .out_ready(lane_ready[l]),
        .out_data (lane_cmd_q[l]),
        .count    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign lanes[l].valid          = lane_valid_q[l];
    assign lanes[l].cmd            = lane_cmd_q[l];
    assign lanes[l].cfg_write      = cfg_write_q[l];
    assign lanes[l].cfg_local      = cfg_local_q[l];
    assign lanes[l].cfg_instrument = cfg_instrument_q[l];
    assign lanes[l].cfg_base       = cfg_base_q[l];
    assign lanes[l].cfg_relation   = cfg_relation_q[l];
    assign lanes[l].cfg_rel        = cfg_rel_q[l];

  end

  // ==========================================================================
  // Status
  // ==========================================================================

  assign cfg.router_idle = (input_count == '0) && !read_valid && !band_valid && !issue_valid &&
      !order_valid_q && !direct_valid_q && (lane_valid_q == '0);

  logic unused_fields;
  assign unused_fields = ^{cfg.run, issue_msg.port, issue_msg.injected, table_ram_wdata.phase};

endmodule
