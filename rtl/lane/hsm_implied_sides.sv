// ============================================================================
// hsm_implied_sides.sv : own book sides and change flags of the slots
// ============================================================================

module hsm_implied_sides
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS = RELATION_SLOTS
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      best_bus,
    input  logic  [LOCAL_INSTR_W-1:0] best_bus_instr,
    input  logic                      best_bus_side,
    input  best_t                     best_bus_value,
    input  logic                      book_write,
    input  logic  [LOCAL_INSTR_W-1:0] book_write_instr,
    input  logic                      book_write_side,
    input  logic  [      LEVEL_W-1:0] book_write_level,
    input  logic  [      TOTAL_W-1:0] book_write_visible,
    input  logic  [      TOTAL_W-1:0] book_read_visible,
    input  logic                      read_pending,
    input  logic  [LOCAL_INSTR_W-1:0] read_pending_instr,
    input  logic                      read_pending_side,
    input  logic  [      LEVEL_W-1:0] read_pending_level,
    input  logic                      slot_used         [SLOTS],
    input  logic  [LOCAL_INSTR_W-1:0] slot_local        [SLOTS],
    input  logic  [        SLOTS-1:0] slot_init,
    input  logic  [        SLOTS-1:0] unknown_set,
    output best_t                     best              [SLOTS][2],
    output logic                      best_known        [SLOTS][2],
    output logic                      total_known       [SLOTS][2],
    output logic  [      TOTAL_W-1:0] total             [SLOTS][2],
    output logic                      own_change        [SLOTS],
    output logic                      best_change,
    output logic                      write_change,
    output logic                      read_change,
    output logic  [LOCAL_INSTR_W-1:0] best_change_instr,
    output logic  [LOCAL_INSTR_W-1:0] write_change_instr,
    output logic  [LOCAL_INSTR_W-1:0] read_change_instr
);

  // ==========================================================================
  // Changes by instrument
  // ==========================================================================

  // One flag per port, formed by the slot of that instrument and read by the
  // slots that hold it as a source. The flags stay in their slots until the
  // next cycle, so the marks follow one cycle after the book copy and the
  // reduction over the slots is made there.
  logic [SLOTS-1:0] own_best_hit;
  logic [SLOTS-1:0] own_write_hit;
  logic [SLOTS-1:0] best_changed;
  logic [SLOTS-1:0] write_changed;
  logic [SLOTS-1:0] read_changed;

  assign best_change  = |best_changed;
  assign write_change = |write_changed;
  assign read_change  = |read_changed;

  always_ff @(posedge clk) begin
    if (|own_best_hit) begin
      best_change_instr <= best_bus_instr;
    end
  end

  always_ff @(posedge clk) begin
    if (|own_write_hit) begin
      write_change_instr <= book_write_instr;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending) begin
      read_change_instr <= read_pending_instr;
    end
  end

  // ==========================================================================
  // Own sides
  // ==========================================================================

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic own_best;
    logic own_write;
    logic own_read;
    logic side_changed[2];
    logic own_changed;

    assign own_best  = slot_used[s] && best_bus && (best_bus_instr == slot_local[s]);
    assign own_write = slot_used[s] && book_write && (book_write_instr == slot_local[s]);
    assign own_read  = slot_used[s] && read_pending && (read_pending_instr == slot_local[s]);

    for (genvar d = 0; d < 2; d++) begin : g_side
      logic                best_hit;
      logic                write_hit;
      logic                read_hit;
      logic                same_best;
      best_t               best_next;
      logic                best_known_next;
      logic                total_known_next;
      logic  [TOTAL_W-1:0] total_next;
      logic                best_moved;
      logic                write_at_best;
      logic                read_at_best;
      logic                total_changed;

      assign best_hit = own_best && (best_bus_side == 1'(d));
      assign best_next = best_hit ? best_bus_value : best[s][d];
      assign same_best = best_known[s][d] && (best[s][d].valid == best_bus_value.valid) &&
          (!best_bus_value.valid || (best[s][d].level == best_bus_value.level));

      // Level compares with the old and the new best, picked by the hit
      assign write_at_best = best_hit ?
          (best_bus_value.valid && (book_write_level == best_bus_value.level)) :
          (best[s][d].valid && (book_write_level == best[s][d].level));
      assign read_at_best = best_hit ?
          (best_bus_value.valid && (read_pending_level == best_bus_value.level)) :
          (best[s][d].valid && (read_pending_level == best[s][d].level));
      assign write_hit = own_write && (book_write_side == 1'(d)) && write_at_best;
      assign read_hit = own_read && (read_pending_side == 1'(d)) && read_at_best;

      always_comb begin
        total_next       = total[s][d];
        total_known_next = total_known[s][d];
        best_known_next  = best_known[s][d] || best_hit;
        if (best_hit) begin
          total_known_next = !best_bus_value.valid || (same_best && total_known[s][d]);
          if (!best_bus_value.valid) begin
            total_next = '0;
          end
        end
        if (write_hit) begin
          total_next       = book_write_visible;
          total_known_next = 1'b1;
        end else if (read_hit) begin
          total_next       = book_read_visible;
          total_known_next = 1'b1;
        end
        if (unknown_set[s] || slot_init[s]) begin
          best_known_next  = 1'b0;
          total_known_next = 1'b0;
        end
      end

      // Each candidate total is compared with the register before the hits
      // pick one, to keep the 32-bit compare off the hit path
      assign best_moved = best_hit && ((best_bus_value.valid != best[s][d].valid) ||
                                       (best_bus_value.valid &&
                                        (best_bus_value.level != best[s][d].level)));

      always_comb begin
        if (write_hit) begin
          total_changed = book_write_visible != total[s][d];
        end else if (read_hit) begin
          total_changed = book_read_visible != total[s][d];
        end else begin
          total_changed = best_hit && !best_bus_value.valid && (total[s][d] != '0);
        end
      end

      assign side_changed[d] = best_moved || total_changed;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          best[s][d] <= '0;
        end else if (slot_init[s] || (best_hit && (best_bus_value != best[s][d]))) begin
          best[s][d] <= slot_init[s] ? '0 : best_next;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          total[s][d] <= '0;
        end else if (slot_init[s] || total_changed) begin
          total[s][d] <= slot_init[s] ? '0 : total_next;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          best_known[s][d]  <= 1'b0;
          total_known[s][d] <= 1'b0;
        end else if ((best_known_next != best_known[s][d]) ||
                     (total_known_next != total_known[s][d])) begin
          best_known[s][d]  <= best_known_next;
          total_known[s][d] <= total_known_next;
        end
      end
    end

    // Own change and the flag of its port
    assign own_changed = slot_used[s] && (side_changed[0] || side_changed[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own_change[s] <= 1'b0;
      end else if (own_change[s] != own_changed) begin
        own_change[s] <= own_changed;
      end
    end
    assign own_best_hit[s]  = own_best;
    assign own_write_hit[s] = own_write;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        best_changed[s]  <= 1'b0;
        write_changed[s] <= 1'b0;
        read_changed[s]  <= 1'b0;
      end else if ((best_changed[s] != (own_best && own_changed)) ||
                   (write_changed[s] != (own_write && own_changed)) ||
                   (read_changed[s] != (own_read && own_changed))) begin
        best_changed[s]  <= own_best && own_changed;
        write_changed[s] <= own_write && own_changed;
        read_changed[s]  <= own_read && own_changed;
      end
    end
  end

endmodule
