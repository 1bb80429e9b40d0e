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
    input  logic  [LOCAL_INSTR_W-1:0] best_bus_instr,
    input  logic  [              1:0] best_bus_hit      [SLOTS],
    input  best_t                     best_bus_value,
    input  logic  [              1:0] write_at_bus,
    input  logic  [              1:0] read_at_bus,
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

    assign own_best  = slot_used[s] && (best_bus_hit[s] != 2'b00);
    assign own_write = slot_used[s] && book_write && (book_write_instr == slot_local[s]);
    assign own_read  = slot_used[s] && read_pending && (read_pending_instr == slot_local[s]);

    for (genvar d = 0; d < 2; d++) begin : g_side
      logic               best_hit;
      logic               write_new;
      logic               read_new;
      logic               write_held;
      logic               read_held;
      logic               write_hit;
      logic               read_hit;
      logic               same_best;
      logic               best_known_next;
      logic               total_known_next;
      logic [TOTAL_W-1:0] total_next;
      logic               best_moved;
      logic               total_changed;

      assign best_hit = slot_used[s] && best_bus_hit[s][d];
      assign same_best = best_known[s][d] && (best[s][d].valid == best_bus_value.valid) &&
          (!best_bus_value.valid || (best[s][d].level == best_bus_value.level));

      // Level write and read at the new best and at the held one
      assign write_new = own_write && write_at_bus[d];
      assign read_new = own_read && read_at_bus[d];
      assign write_held = own_write && (book_write_side == 1'(d)) && best[s][d].valid &&
          (book_write_level == best[s][d].level);
      assign read_held = own_read && (read_pending_side == 1'(d)) && best[s][d].valid &&
          (read_pending_level == best[s][d].level);
      assign write_hit = best_hit ? write_new : write_held;
      assign read_hit = best_hit ? read_new : read_held;

      // Compare the held total with each candidate first, then let the late
      // hit flags pick one result. Selecting the value ahead of the compare
      // put the hit flags on a 64-load net in front of the compare tree.
      logic write_differs;
      logic read_differs;
      logic zero_differs;
      logic clear_hit;

      assign write_differs = book_write_visible != total[s][d];
      assign read_differs  = book_read_visible != total[s][d];
      assign zero_differs  = total[s][d] != '0;
      assign clear_hit     = best_hit && !best_bus_value.valid;

      always_comb begin
        if (write_hit) begin
          total_changed = write_differs;
        end else if (read_hit) begin
          total_changed = read_differs;
        end else if (clear_hit) begin
          total_changed = zero_differs;
        end else begin
          total_changed = 1'b0;
        end
      end

      // Next total, loaded only when it can differ from the held one
      always_comb begin
        if (slot_init[s]) begin
          total_next = '0;
        end else if (write_hit) begin
          total_next = book_write_visible;
        end else if (read_hit) begin
          total_next = book_read_visible;
        end else begin
          total_next = '0;
        end
      end

      always_comb begin
        total_known_next = total_known[s][d];
        best_known_next  = best_known[s][d] || best_hit;
        if (best_hit) begin
          total_known_next = !best_bus_value.valid || (same_best && total_known[s][d]);
        end
        if (write_hit || read_hit) begin
          total_known_next = 1'b1;
        end
        if (unknown_set[s] || slot_init[s]) begin
          best_known_next  = 1'b0;
          total_known_next = 1'b0;
        end
      end

      assign best_moved = best_hit && ((best_bus_value.valid != best[s][d].valid) ||
                                       (best_bus_value.valid &&
                                        (best_bus_value.level != best[s][d].level)));

      assign side_changed[d] = best_moved || total_changed;

      // Best loads on every hit, total on a write, read or clear
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          best[s][d] <= '0;
        end else if (slot_init[s] || best_hit) begin
          best[s][d] <= slot_init[s] ? '0 : best_bus_value;
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          total[s][d] <= '0;
        end else if (slot_init[s] || write_hit || read_hit || clear_hit) begin
          total[s][d] <= total_next;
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

    // The port flags are the hits of the last cycle masked by own_change, so
    // the late own_changed feeds one flop per slot and no flag enable.
    logic own_best_last;
    logic own_write_last;
    logic own_read_last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        own_best_last  <= 1'b0;
        own_write_last <= 1'b0;
        own_read_last  <= 1'b0;
      end else if (own_best || own_write || own_read || own_best_last || own_write_last ||
                   own_read_last) begin
        own_best_last  <= own_best;
        own_write_last <= own_write;
        own_read_last  <= own_read;
      end
    end

    assign best_changed[s]  = own_best_last && own_change[s];
    assign write_changed[s] = own_write_last && own_change[s];
    assign read_changed[s]  = own_read_last && own_change[s];
  end

endmodule
