// ============================================================================
// hsm_journal.sv : journal ring writer over AXI4
// ============================================================================

module hsm_journal
  import hsm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          hsm_seq_if.journal    in,
          hsm_axi_wr_if.manager axi,
          hsm_cfg_if.journal    cfg
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int GROUP_RECORDS = JRN_BURST_BEATS;
  localparam int GROUP_W = $clog2(GROUP_RECORDS);
  localparam int LEN_W = GROUP_W + 1;
  localparam int BUFFER_RECORDS = JRN_BUFFER_BEATS;
  localparam int BUFFER_W = $clog2(BUFFER_RECORDS);
  localparam int COUNT_W = BUFFER_W + 1;
  localparam int PAGE_W = $clog2(JRN_PAGE_BYTES);
  localparam int PAGE_RECORDS_W = $clog2(JRN_PAGE_RECORDS);
  localparam int PAGE_ADDR_W = AXI_ADDR_W - PAGE_W;
  localparam int PAGE_INDEX_W = 2 ** JRN_PAGES_LOG2_W - 1;
  localparam int HALF_W = SEQ_W / 2;
  localparam int ROOM_W = 8;
  localparam int PIECES = 4;
  localparam int PIECE_W = SEQ_W / PIECES;
  localparam int IDLE_W = 16;
  localparam int FAILED_W = 4;

  // Page address sum, split in two stages
  localparam int PAGE_LOW_W = PAGE_ADDR_W / 2;
  localparam int PAGE_HIGH_W = PAGE_ADDR_W - PAGE_LOW_W;
  localparam int INDEX_HIGH_W = PAGE_INDEX_W - PAGE_LOW_W;

  localparam logic [COUNT_W-1:0] BUFFER_FULL = COUNT_W'(BUFFER_RECORDS);
  localparam logic [LEN_W-1:0] GROUP_LEN = LEN_W'(GROUP_RECORDS);
  localparam logic [ROOM_W-1:0] ROOM_MAX = '1;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Record intake
  logic                        accept;
  logic [         COUNT_W-1:0] occupancy;
  logic [         COUNT_W-1:0] pending;
  logic [         COUNT_W-1:0] pending_step;
  logic [         COUNT_W-1:0] pending_rest;
  logic [        BUFFER_W-1:0] write_ptr;
  logic [          IDLE_W-1:0] idle_count;
  logic [          IDLE_W-1:0] idle_next;
  logic                        idle_step;
  logic                        idle_load;
  logic                        idle_reached;
  logic                        idle_reached_next;

  // Burst formation
  logic [           SEQ_W-1:0] formed;
  logic                        formed_wrap;
  logic                        formed_carry;
  logic [          HALF_W-1:0] formed_high_next;
  logic [         GROUP_W-1:0] group_offset;
  logic [           LEN_W-1:0] group_left;
  logic [           LEN_W-1:0] group_left_next;
  logic [           LEN_W-1:0] left_after_flush;
  logic                        group_full;
  logic                        group_full_next;
  logic                        group_room;
  logic                        pending_room;
  logic                        flush_due;
  logic [           LEN_W-1:0] form_len;
  logic                        form;
  logic [         GROUP_W-1:0] offset_sum;
  logic                        group_done;
  logic                        page_cross;

  // Settings and address pipeline
  logic [     PAGE_ADDR_W-1:0] base_page;
  logic [JRN_PAGES_LOG2_W-1:0] ring_log2;
  logic                        settings_stale;
  logic                        settings_load;
  logic [    PAGE_INDEX_W-1:0] page_mask;
  logic [    PAGE_INDEX_W-1:0] page_index;
  logic                        page_step1;
  logic                        page_step2;
  logic                        page_valid;
  logic [        PAGE_LOW_W:0] page_low_sum;
  logic [     PAGE_HIGH_W-1:0] page_base_high;
  logic [    INDEX_HIGH_W-1:0] page_index_high;
  logic [     PAGE_ADDR_W-1:0] page_addr;

  // Consumer limit and room
  logic [           SEQ_W-1:0] consumer;
  logic                        consumer_load;
  logic [                 2:0] refresh;
  logic                        active;
  logic                        track;
  logic [           SEQ_W-1:0] ring_records;
  logic [           PIECE_W:0] limit_piece       [PIECES];
  logic                        piece_carry;
  logic [           SEQ_W-1:0] limit_next;
  logic [           SEQ_W-1:0] limit;
  logic                        limit_step1;
  logic                        limit_valid;
  logic [           PIECE_W:0] room_piece        [PIECES];
  logic                        piece_borrow;
  logic                        negative;
  logic                        oversize;
  logic                        room_negative;
  logic                        room_oversize;
  logic [          ROOM_W-1:0] room_low;
  logic [          ROOM_W-1:0] room;
  logic                        room_step1;
  logic                        room_step2;
  logic                        room_valid;

  // Burst table and buffer read
  logic                        table_full;
  logic                        commit;
  logic [           LEN_W-1:0] commit_len;
  logic                        read_fire;
  logic [        BUFFER_W-1:0] read_addr;
  logic [           MSG_W-1:0] read_data;

  // ==========================================================================
  // Activity enable
  // ==========================================================================

  // A cleared enable stops intake at once, but the clock runs on until
  // every buffered record is committed, so no burst or retry is cut off.
  // Reset opens the gate to let the synchronous reset through.
  logic                        clock_on;
  logic                        gated_clk;

  assign clock_on = cfg.journal_enable || (occupancy != '0) || !rst_n;

  hsm_clock_gate u_clock_gate (
      .clk      (clk),
      .enable   (clock_on),
      .gated_clk(gated_clk)
  );

  // ==========================================================================
  // Record intake and buffer
  // ==========================================================================

  assign accept = in.fire;
  assign in.journal_ready = rst_n && cfg.journal_enable && (occupancy != BUFFER_FULL);

  // Records sit at their index modulo the buffer size. A record is written
  // only once the record one buffer earlier is committed, so the write
  // address never meets a read of a live record.
  hsm_ram_1r1w #(
      .DEPTH(BUFFER_RECORDS),
      .WIDTH(MSG_W)
  ) u_buffer (
      .clk  (gated_clk),
      .re   (read_fire),
      .raddr(read_addr),
      .rdata(read_data),
      .we   (accept),
      .waddr(write_ptr),
      .wdata(in.data.msg)
  );

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (accept) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else if (accept || commit) begin
      occupancy <= occupancy + COUNT_W'(accept) - (commit ? COUNT_W'(commit_len) : '0);
    end
  end

  assign cfg.jrn_idle = occupancy == '0;

  // A flush takes every pending record and a full group takes group_left,
  // so both counts after a formation are ready before form settles
  assign pending_step = pending + COUNT_W'(accept);
  assign pending_rest = pending - COUNT_W'(group_left) + COUNT_W'(accept);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (accept || form) begin
      if (!form) begin
        pending <= pending_step;
      end else if (group_full) begin
        pending <= pending_rest;
      end else begin
        pending <= COUNT_W'(accept);
      end
    end
  end

  // Idle cycles since the last accepted record
  assign idle_step = (pending != '0) && (idle_count != '1);
  assign idle_load = accept ? (idle_count != '0) : idle_step;
  assign idle_next = accept ? '0 : idle_count + 1'b1;

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if (idle_load) begin
      idle_count <= idle_next;
    end
  end

  // The flush compare is made a cycle early on the next count, so formation
  // starts from a register and keeps its cycle. A new jrn_idle_flush value
  // therefore applies one cycle after it appears. Each arm compares on its
  // own, because a compare on the register's own next value lets synthesis
  // drop the enable of idle_count.
  assign idle_reached_next = idle_load ? (idle_next >= cfg.jrn_idle_flush)
                                       : (idle_count >= cfg.jrn_idle_flush);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      idle_reached <= 1'b0;
    end else if (idle_reached != idle_reached_next) begin
      idle_reached <= idle_reached_next;
    end
  end

  // ==========================================================================
  // Burst formation
  // ==========================================================================

  // A burst runs from the first unformed record to the end of its group,
  // or to the last buffered record when the idle flush is due.
  assign group_offset = formed[GROUP_W-1:0];
  assign flush_due = (pending != '0) && idle_reached;
  assign form_len = group_full ? group_left : LEN_W'(pending);

  // Both room tests run beside the group test, which only selects one
  assign group_room = ROOM_W'(group_left) <= room;
  assign pending_room = ROOM_W'(pending) <= room;

  assign form = (group_full || flush_due)
             && !table_full
             && page_valid
             && room_valid
             && (group_full ? group_room : pending_room);

  // A full group ends exactly at the group boundary and a flush ends short
  // of it, so group_full alone tells whether a burst closes its group. That
  // keeps the offset adder off the enables of the formed pointer.
  assign offset_sum = group_offset + GROUP_W'(form_len);
  assign group_done = group_full;
  assign page_cross = group_done && (&formed[PAGE_RECORDS_W-1:GROUP_W]);

  // Group state
  // group_left is the room up to the end of the current group and
  // group_full is pending >= group_left. Both step with pending and formed,
  // so form starts from registers.
  assign left_after_flush = group_left - LEN_W'(pending);

  always_comb begin
    if (!form) begin
      group_left_next = group_left;
      group_full_next = pending_step >= COUNT_W'(group_left);
    end else if (group_full) begin
      group_left_next = GROUP_LEN;
      group_full_next = pending_rest >= COUNT_W'(GROUP_LEN);
    end else begin
      group_left_next = left_after_flush;
      group_full_next = accept && (left_after_flush == LEN_W'(1));
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      group_left <= GROUP_LEN;
    end else if (form) begin
      group_left <= group_left_next;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      group_full <= 1'b0;
    end else if (accept || form) begin
      group_full <= group_full_next;
    end
  end

  // Formed pointer
  assign formed_wrap = group_done && (&formed[HALF_W-1:GROUP_W]);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      formed <= '0;
    end else if (form) begin
      if (formed_wrap) begin
        formed <= {formed_high_next, {HALF_W{1'b0}}};
      end else if (group_done) begin
        formed[HALF_W-1:0] <= {formed[HALF_W-1:GROUP_W] + 1'b1, {GROUP_W{1'b0}}};
      end else begin
        formed[GROUP_W-1:0] <= offset_sum;
      end
    end
  end

  // The high half takes a precomputed increment, so no carry runs from the
  // low half into it. Wraps of the low half are 2^28 formations apart, which
  // leaves ample time to prepare the next value.
  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      formed_carry <= 1'b0;
    end else if (formed_carry || (form && formed_wrap)) begin
      formed_carry <= form && formed_wrap;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      formed_high_next <= HALF_W'(1);
    end else if (formed_carry) begin
      formed_high_next <= formed[SEQ_W-1:HALF_W] + 1'b1;
    end
  end

  // ==========================================================================
  // Ring settings
  // ==========================================================================

  // Base and size are taken only while the buffer is empty, so every burst
  // of one run uses one ring.
  assign settings_load = occupancy == '0
                      && (settings_stale
                          || cfg.jrn_base[AXI_ADDR_W-1:PAGE_W] != base_page
                          || cfg.jrn_pages_log2 != ring_log2);

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      settings_stale <= 1'b1;
    end else if (settings_load) begin
      settings_stale <= 1'b0;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (settings_load) begin
      base_page <= cfg.jrn_base[AXI_ADDR_W-1:PAGE_W];
      ring_log2 <= cfg.jrn_pages_log2;
    end
  end

  always_comb begin
    for (int i = 0; i < PAGE_INDEX_W; i++) begin
      page_mask[i] = i < int'(ring_log2);
    end
  end

  assign page_index = formed[PAGE_RECORDS_W+:PAGE_INDEX_W] & page_mask;

  // ==========================================================================
  // Page address
  // ==========================================================================

  // Recomputed after a settings load and after each page crossing. Pages
  // are at least 128 records apart, so formation waits two cycles once a
  // page.
  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      page_step1 <= 1'b0;
      page_step2 <= 1'b0;
      page_valid <= 1'b0;
    end else if (settings_load || (form && page_cross) || page_step1 || page_step2) begin
      page_step1 <= settings_load || (form && page_cross);
      page_step2 <= page_step1;
      page_valid <= page_step2;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (page_step1) begin
      page_low_sum    <= {1'b0, base_page[PAGE_LOW_W-1:0]} + {1'b0, page_index[PAGE_LOW_W-1:0]};
      page_base_high  <= base_page[PAGE_ADDR_W-1:PAGE_LOW_W];
      page_index_high <= page_index[PAGE_INDEX_W-1:PAGE_LOW_W];
    end
  end

  always_ff @(posedge gated_clk) begin
    if (page_step2) begin
      page_addr <= {
        page_base_high + PAGE_HIGH_W'(page_index_high) + PAGE_HIGH_W'(page_low_sum[PAGE_LOW_W]),
        page_low_sum[PAGE_LOW_W-1:0]
      };
    end
  end

  // ==========================================================================
  // Consumer limit
  // ==========================================================================

  // limit = consumer + ring records, the first record that may not be
  // written yet. A rising consumer leaves the old limit in place for two
  // cycles, which only delays formation. The pointer is taken on the load
  // flag of the register block, which is held until this clock runs. A
  // load on a changed value is no enable at all to synthesis and would
  // leave the 64 flops clocked in every cycle.
  assign consumer_load = settings_load || cfg.jrn_consumer_load;

  always_ff @(posedge gated_clk) begin
    if (consumer_load) begin
      consumer <= cfg.jrn_consumer;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      refresh <= '0;
    end else if (consumer_load) begin
      refresh <= '1;
    end else if (refresh != '0) begin
      refresh <= refresh - 1'b1;
    end
  end

  assign active = (occupancy != '0) || (refresh != '0);
  assign track = active || settings_load;
  assign ring_records = SEQ_W'(1'b1) << (PAGE_RECORDS_W + int'(ring_log2));

  // Summed in 16-bit pieces. The second stage adds each carry in as an
  // increment, with the carries resolved through all-ones tests.
  always_comb begin
    piece_carry = 1'b0;
    for (int i = 0; i < PIECES; i++) begin
      limit_next[i*PIECE_W+:PIECE_W] = limit_piece[i][PIECE_W-1:0] + PIECE_W'(piece_carry);
      piece_carry = limit_piece[i][PIECE_W] || (piece_carry && (&limit_piece[i][PIECE_W-1:0]));
    end
  end

  always_ff @(posedge gated_clk) begin
    if (refresh != '0) begin
      for (int i = 0; i < PIECES; i++) begin
        limit_piece[i] <= {1'b0, consumer[i*PIECE_W+:PIECE_W]}
            + {1'b0, ring_records[i*PIECE_W+:PIECE_W]};
      end
      limit <= limit_next;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      limit_step1 <= 1'b0;
      limit_valid <= 1'b0;
    end else if (track) begin
      limit_step1 <= !settings_load;
      limit_valid <= limit_step1 && !settings_load;
    end
  end

  // ==========================================================================
  // Room below the limit
  // ==========================================================================

  // room = limit - formed, clamped to 255. Every formation moves formed, so
  // the next formation waits three cycles for a fresh room.
  // The difference is taken in 16-bit pieces, each with its own borrow out.
  // The next stage resolves the borrows through zero tests instead of a
  // second subtract, since only the sign, a size test and the low byte are
  // needed.
  always_comb begin
    piece_borrow = 1'b0;
    oversize = room_piece[0][PIECE_W-1:ROOM_W] != '0;
    for (int i = 1; i < PIECES; i++) begin
      piece_borrow = room_piece[i-1][PIECE_W] || (piece_borrow && (room_piece[i-1][PIECE_W-1:0] == '0));
      oversize = oversize || (room_piece[i][PIECE_W-1:0] != PIECE_W'(piece_borrow));
    end
    negative = room_piece[PIECES-1][PIECE_W-1]
        ^ (piece_borrow && (room_piece[PIECES-1][PIECE_W-2:0] == '0));
  end

  // The room is recomputed while it is not valid, which covers every
  // formation, and while a new limit passes through.
  always_ff @(posedge gated_clk) begin
    if (active && (!room_valid || (refresh != '0))) begin
      for (int i = 0; i < PIECES; i++) begin
        room_piece[i] <= {1'b0, limit[i*PIECE_W+:PIECE_W]} - {1'b0, formed[i*PIECE_W+:PIECE_W]};
      end
      room_negative <= negative;
      room_oversize <= oversize;
      room_low      <= room_piece[0][ROOM_W-1:0];
      if (room_negative) begin
        room <= '0;
      end else if (room_oversize) begin
        room <= ROOM_MAX;
      end else begin
        room <= room_low;
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    if (!rst_n) begin
      room_step1 <= 1'b0;
      room_step2 <= 1'b0;
      room_valid <= 1'b0;
    end else if (track) begin
      room_step1 <= limit_valid && !form && !settings_load;
      room_step2 <= room_step1 && !form && !settings_load;
      room_valid <= room_step2 && !form && !settings_load;
    end
  end

  // ==========================================================================
  // Burst table and write channels
  // ==========================================================================

  hsm_journal_bursts #(
      .GROUP_W    (GROUP_W),
      .LEN_W      (LEN_W),
      .BUFFER_W   (BUFFER_W),
      .PAGE_ADDR_W(PAGE_ADDR_W),
      .FAILED_W   (FAILED_W)
  ) u_bursts (
      .clk       (gated_clk),
      .rst_n     (rst_n),
      .form      (form),
      .form_page (page_addr),
      .form_start(formed[BUFFER_W-1:0]),
      .form_len  (form_len),
      .table_full(table_full),
      .commit    (commit),
      .commit_len(commit_len),
      .read_fire (read_fire),
      .read_addr (read_addr),
      .read_data (read_data),
      .axi       (axi),
      .retry     (cfg.jrn_retry),
      .committed (cfg.jrn_committed),
      .error     (cfg.jrn_error),
      .failed    (cfg.jrn_failed)
  );

endmodule
