// ============================================================================
// hsm_sweep_implied_port.sv : book requests of the implied fill engine
// ============================================================================

module hsm_sweep_implied_port
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              go,
    input  logic                              fetching,
    input  logic                 [       1:0] level_fetch,
    input  logic                 [       1:0] level_due,
    input  logic                 [       1:0] level_ok,
    input  logic                 [       1:0] record_due,
    input  logic                 [       1:0] record_ok,
    input  implied_source_t                   source            [2],
    input  level_t                            level             [2],
    input  logic                 [SLOT_W-1:0] head              [2],
    input  logic                 [SLOT_W-1:0] old_slot          [2],
    input  logic                 [ GEN_W-1:0] old_gen           [2],
    input  logic                 [SLOT_W-1:0] old_tail          [2],
    input  logic                 [ QTY_W-1:0] new_open          [2],
    input  logic                 [ QTY_W-1:0] new_visible       [2],
    input  logic                 [       1:0] job_tail_set,
    input  logic                 [       1:0] job_head_set,
    input  logic                 [       1:0] job_link_set,
    input  logic                 [       1:0] job_qty_set,
    input  logic                 [       1:0] job_free_set,
    input  logic                 [       1:0] job_level_set,
    input  logic                 [       1:0] job_clear_set,
    input  logic                 [       1:0] level_hold,
    input  logic                              early_read,
    input  logic                              early_source,
    input  logic                 [SLOT_W-1:0] early_slot,
    input  logic                              early_clear,
    input  logic                              early_clear_source,
    input  logic                              clear_due,
    output logic                 [       1:0] level_issue,
    output logic                 [       1:0] record_issue,
    output logic                 [       1:0] best_issue,
    output logic                              jobs_idle,
    output logic                              records_idle,
    output logic                              records_idle_on_go,
           hsm_store_if.matcher               store,
           hsm_ladder_if.matcher              ladder
);

  localparam int A = 0;
  localparam int B = 1;

  // ==========================================================================
  // Left-over jobs
  // ==========================================================================

  logic [1:0] job_tail, job_tail_n;
  logic [1:0] job_head, job_head_n;
  logic [1:0] job_link, job_link_n;
  logic [1:0] job_qty, job_qty_n;
  logic [1:0] job_free, job_free_n;
  logic [1:0] job_best, job_best_n;
  logic [1:0] job_level, job_level_n;
  logic [1:0] job_clear, job_clear_n;
  logic [1:0] job_best_set;
  logic [1:0] issue_tail;
  logic [1:0] issue_head;
  logic [1:0] issue_link;
  logic [1:0] issue_qty;
  logic [1:0] issue_free;
  logic [1:0] issue_level;
  logic [1:0] issue_clear;
  logic [1:0] issue_early;
  logic [1:0] record_wait;
  logic [7:0] write_jobs;
  logic [7:0] write_first;
  logic [7:0] write_pick;
  logic [1:0] free_first;
  logic [3:0] level_jobs;
  logic [3:0] level_pick;
  logic       level_side;
  logic       row_source;

  // ==========================================================================
  // Left-over writes of this cycle
  // ==========================================================================

  always_comb begin
    // The writes that a head read must see go first: the tail link of a
    // moved iceberg, which may be the next head, and the quantities of a head
    // shown again in place. Two frees or best prices of one fill go out in
    // source order.
    write_jobs = {
      job_link[B],
      job_link[A],
      job_head[B],
      job_head[A],
      job_qty[B],
      job_qty[A],
      job_tail[B],
      job_tail[A]
    };
    write_first = write_jobs & (~write_jobs + 1'b1);
    write_pick = go ? write_first : '0;
    {issue_link[B], issue_link[A], issue_head[B], issue_head[A], issue_qty[B], issue_qty[A],
     issue_tail[B], issue_tail[A]} = write_pick;
    issue_free[A] = go && job_free[A];
    issue_free[B] = go && job_free[B] && !job_free[A];
    best_issue[A] = go && job_best[A];
    best_issue[B] = go && job_best[B] && !job_best[A];
    free_first = {job_free[B] && !job_free[A], job_free[A]};
  end

  // A head read sees the writes posted in its own cycle
  assign record_wait = (job_tail & ~issue_tail) | (job_qty & ~issue_qty);

  // The next fill may go out beside the last record write of this one
  assign records_idle = (((job_tail & ~issue_tail) | (job_head & ~issue_head) |
                          (job_link & ~issue_link) | (job_qty & ~issue_qty) |
                          (job_free & ~issue_free) | job_best) == '0);

  // The same with the picks of this cycle issued, as they are under go
  assign records_idle_on_go = ((write_jobs & ~write_first) == '0) &&
      ((job_free & ~free_first) == '0) && (job_best == '0);

  // Row of a level clear, picked as if go were asserted. A row read goes out
  // only under go, and the row address selects the bitmap row in its own
  // cycle, so go is kept off the select.
  assign row_source = clear_due ? early_clear_source : !job_clear[A];

  assign jobs_idle = ((job_tail | job_head | job_link | job_qty | job_free | job_best | job_level |
                       job_clear) == '0);

  // ==========================================================================
  // Requests
  // ==========================================================================

  always_comb begin
    level_issue             = '0;
    record_issue            = '0;
    job_best_set            = '0;

    store.read              = 1'b0;
    store.read_slot         = head[A];
    store.flag_read         = 1'b0;
    store.flag_slot         = '0;
    store.write             = 1'b0;
    store.write_slot        = old_slot[A];
    store.write_mask        = SLICE_QTY;
    store.write_record      = '0;
    store.valid_set         = 1'b0;
    store.valid_set_slot    = '0;
    store.valid_clear       = 1'b0;
    store.valid_clear_slot  = old_slot[A];
    store.alloc_take        = 1'b0;
    store.free_push         = 1'b0;
    store.free_entry        = '{slot: old_slot[A], gen: old_gen[A] + 1'b1};
    store.transient_take    = 1'b0;
    store.scan_read         = 1'b0;
    store.scan_row          = '0;
    store.quad_read         = 1'b0;
    store.quad_base         = '0;
    store.quad_mask         = '0;

    ladder.read             = 1'b0;
    ladder.read_occupied    = 1'b0;
    ladder.read_instr       = source[A].instr;
    ladder.read_side        = source[A].side;
    ladder.read_level       = source[A].level;
    ladder.write            = 1'b0;
    ladder.write_instr      = source[A].instr;
    ladder.write_side       = source[A].side;
    ladder.write_level      = source[A].level;
    ladder.write_entry      = level[A];
    ladder.quad_read        = 1'b0;
    ladder.quad_mask        = '0;
    ladder.quad_instr       = '0;
    ladder.quad_side        = 1'b0;
    ladder.quad_level       = '{default: '0};
    ladder.row_read         = 1'b0;
    ladder.row_instr        = source[row_source].instr;
    ladder.row_side         = source[row_source].side;
    ladder.row_level        = source[row_source].level;
    ladder.bit_write        = 1'b0;
    ladder.bit_value        = 1'b0;
    ladder.bit_instr        = source[A].instr;
    ladder.bit_side         = source[A].side;
    ladder.bit_level        = source[A].level;
    ladder.best_instr       = source[A].instr;
    ladder.best_write       = 1'b0;
    ladder.best_write_instr = source[A].instr;
    ladder.best_write_side  = source[A].side;
    ladder.best_write_value = '{ladder.row_found, ladder.row_found_level};
    ladder.table_read       = 1'b0;
    ladder.table_instr      = '0;

    // ------------------------------------------------------------------------
    // Reads of missing levels and head records
    // ------------------------------------------------------------------------

    // A head record is read once the writes that change its links are
    // posted, and a level's head right behind its level data
    if (early_read) begin
      store.read                 = 1'b1;
      store.read_slot            = early_slot;
      record_issue[early_source] = 1'b1;
    end else if (fetching && go) begin
      if (level_due[A]) begin
        store.read      = 1'b1;
        record_issue[A] = 1'b1;
      end else if (level_due[B]) begin
        store.read      = 1'b1;
        record_issue[B] = 1'b1;
      end else begin
        for (int s = 1; s >= 0; s--) begin
          if (level_ok[s] && !record_ok[s] && !record_due[s] && !record_wait[s]) begin
            store.read      = 1'b1;
            store.read_slot = head[s];
            record_issue    = '0;
            record_issue[s] = 1'b1;
          end
        end
      end
      if (level_fetch[A]) begin
        ladder.read    = 1'b1;
        level_issue[A] = 1'b1;
      end else if (level_fetch[B]) begin
        ladder.read       = 1'b1;
        ladder.read_instr = source[B].instr;
        ladder.read_side  = source[B].side;
        ladder.read_level = source[B].level;
        level_issue[B]    = 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Record writes, slot releases and best prices left over
    // ------------------------------------------------------------------------

    for (int s = 0; s < 2; s++) begin
      if (issue_tail[s] || issue_head[s] || issue_link[s] || issue_qty[s]) begin
        store.write              = 1'b1;
        store.write_record.instr = source[s].instr;
        store.write_record.side  = source[s].side;
        store.write_record.level = source[s].level;
      end
      if (issue_tail[s]) begin
        store.write_slot        = old_tail[s];
        store.write_mask        = SLICE_NEXT;
        store.write_record.next = old_slot[s];
      end
      if (issue_head[s]) begin
        store.write_slot           = old_slot[s];
        store.write_mask           = SLICE_QTY | SLICE_PREV | SLICE_NEXT;
        store.write_record.next    = old_slot[s];
        store.write_record.prev    = old_tail[s];
        store.write_record.open    = new_open[s];
        store.write_record.visible = new_visible[s];
      end
      if (issue_link[s]) begin
        store.write_slot        = head[s];
        store.write_mask        = SLICE_PREV;
        store.write_record.prev = head[s];
      end
      if (issue_qty[s]) begin
        store.write_slot           = old_slot[s];
        store.write_mask           = SLICE_QTY;
        store.write_record.open    = new_open[s];
        store.write_record.visible = new_visible[s];
      end
      if (issue_free[s]) begin
        store.valid_clear      = 1'b1;
        store.valid_clear_slot = old_slot[s];
        store.free_push        = 1'b1;
        store.free_entry       = '{slot: old_slot[s], gen: old_gen[s] + 1'b1};
      end
      if (best_issue[s]) begin
        ladder.best_write       = 1'b1;
        ladder.best_write_instr = source[s].instr;
        ladder.best_write_side  = source[s].side;
      end
    end

    // ------------------------------------------------------------------------
    // Level writes
    // ------------------------------------------------------------------------

    // One level job a cycle, source A first. An emptied level goes ahead of
    // the writes of kept levels, because the next candidate waits for its
    // new best. It clears its bit and reads its row beside the clear, which
    // the search leaves out.
    level_jobs = {
      job_level[B] && !level_hold[B], job_level[A] && !level_hold[A], job_clear[B], job_clear[A]
    };
    level_pick = (go && !early_clear) ? (level_jobs & (~level_jobs + 1'b1)) : '0;
    {issue_level[B], issue_level[A], issue_clear[B], issue_clear[A]} = level_pick;
    level_side = early_clear ? early_clear_source : (issue_level[B] || issue_clear[B]);

    if (early_clear || (level_pick != '0)) begin
      ladder.write       = !early_clear && issue_level[level_side];
      ladder.bit_write   = early_clear || issue_clear[level_side];
      ladder.row_read    = early_clear || issue_clear[level_side];
      ladder.write_instr = source[level_side].instr;
      ladder.write_side  = source[level_side].side;
      ladder.write_level = source[level_side].level;
      ladder.write_entry = level[level_side];
      ladder.bit_instr   = source[level_side].instr;
      ladder.bit_side    = source[level_side].side;
      ladder.bit_level   = source[level_side].level;
    end
    issue_early[A] = early_clear && !early_clear_source;
    issue_early[B] = early_clear && early_clear_source;
    job_best_set = issue_clear | issue_early;

    job_tail_n = (job_tail & ~issue_tail) | job_tail_set;
    job_head_n = (job_head & ~issue_head) | job_head_set;
    job_link_n = (job_link & ~issue_link) | job_link_set;
    job_qty_n = (job_qty & ~issue_qty) | job_qty_set;
    job_free_n = (job_free & ~issue_free) | job_free_set;
    job_best_n = (job_best & ~best_issue) | job_best_set;
    job_level_n = (job_level & ~issue_level & ~job_clear_set) | job_level_set;
    job_clear_n = (job_clear & ~issue_clear) | (job_clear_set & ~issue_early);
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_tail  <= '0;
      job_head  <= '0;
      job_link  <= '0;
      job_qty   <= '0;
      job_free  <= '0;
      job_best  <= '0;
      job_level <= '0;
      job_clear <= '0;
    end else if ({job_tail, job_head, job_link, job_qty, job_free, job_best, job_level, job_clear} !=
                 {job_tail_n, job_head_n, job_link_n, job_qty_n, job_free_n, job_best_n,
                  job_level_n, job_clear_n}) begin
      {job_tail, job_head, job_link, job_qty, job_free, job_best, job_level, job_clear} <= {
        job_tail_n,
        job_head_n,
        job_link_n,
        job_qty_n,
        job_free_n,
        job_best_n,
        job_level_n,
        job_clear_n
      };
    end
  end

endmodule
