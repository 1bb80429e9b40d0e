// ============================================================================
// hsm_order_store_formal.sv : slot ownership proof harness of the order store
// ============================================================================

module hsm_order_store_formal
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS = 8
) (
    input logic              clk,
    input logic              reset_n,
    input logic              take,
    input logic              free,
    input logic [SLOT_W-1:0] free_slot,
    input logic [ GEN_W-1:0] free_gen,
    input logic [SLOT_W-1:0] watch,
    input logic [SLOT_W-1:0] first,
    input logic [SLOT_W-1:0] second
);

  // Every trace starts in reset
  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started && reset_n;

  localparam int COUNT_W = $clog2(SLOTS + 1);

  // ==========================================================================
  // Store under proof
  // ==========================================================================

  hsm_store_if port ();
  logic [COUNT_W-1:0] occupancy;

  hsm_order_store #(
      .LANE_SLOTS(SLOTS)
  ) u_store (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (port),
      .occupancy(occupancy)
  );

  // Record, flag, scan and quad accesses do not reach allocation
  assign port.read             = 1'b0;
  assign port.read_slot        = '0;
  assign port.flag_read        = 1'b0;
  assign port.flag_slot        = '0;
  assign port.write            = 1'b0;
  assign port.write_slot       = '0;
  assign port.write_mask       = '0;
  assign port.write_record     = '0;
  assign port.valid_set        = 1'b0;
  assign port.valid_set_slot   = '0;
  assign port.valid_clear      = 1'b0;
  assign port.valid_clear_slot = '0;
  assign port.scan_read        = 1'b0;
  assign port.scan_row         = '0;
  assign port.quad_read        = 1'b0;
  assign port.quad_base        = '0;
  assign port.quad_mask        = '0;
  assign port.transient_take   = 1'b0;

  assign port.alloc_take       = take;
  assign port.free_push        = free;
  assign port.free_entry       = '{slot: free_slot, gen: free_gen};

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // Watched slot for generations, and two slots for the queue order, each
  // held constant through the trace
  logic [SLOT_W-1:0] watch_q;
  logic [SLOT_W-1:0] first_q;
  logic [SLOT_W-1:0] second_q;

  always_ff @(posedge clk) begin
    watch_q  <= watch;
    first_q  <= first;
    second_q <= second;
  end

  logic [  SLOTS-1:0] owned;
  logic [  SLOTS-1:0] used;
  logic [COUNT_W-1:0] owned_count;
  logic [COUNT_W-1:0] used_count;
  logic [  GEN_W-1:0] watch_freed_gen;
  logic               first_queued;
  logic               second_queued;
  logic               first_older;
  logic [        1:0] wait_run;
  logic               free_last;
  logic               pair_freed;
  logic               pair_first_back;

  logic [ SLOT_W-1:0] alloc_slot;
  logic [  GEN_W-1:0] alloc_gen;
  logic               waiting;

  assign alloc_slot = port.alloc_entry.slot;
  assign alloc_gen  = port.alloc_entry.gen;
  assign waiting    = !port.alloc_valid && !port.alloc_none;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned           <= '0;
      used            <= '0;
      owned_count     <= '0;
      used_count      <= '0;
      watch_freed_gen <= '0;
      first_queued    <= 1'b0;
      second_queued   <= 1'b0;
      first_older     <= 1'b0;
      wait_run        <= '0;
      free_last       <= 1'b0;
      pair_freed      <= 1'b0;
      pair_first_back <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (take && (alloc_slot == SLOT_W'(s))) begin
          owned[s] <= 1'b1;
          used[s]  <= 1'b1;
        end else if (free && (free_slot == SLOT_W'(s))) begin
          owned[s] <= 1'b0;
        end
      end
      owned_count <= owned_count + COUNT_W'(take) - COUNT_W'(free);
      if (take && !used[alloc_slot]) begin
        used_count <= used_count + 1'b1;
      end
      if (free && (free_slot == watch)) begin
        watch_freed_gen <= free_gen;
      end

      // Queue order of the pair
      if (free && (free_slot == first)) begin
        first_queued <= 1'b1;
        first_older  <= !second_queued;
      end else if (take && (alloc_slot == first)) begin
        first_queued <= 1'b0;
      end
      if (free && (free_slot == second)) begin
        second_queued <= 1'b1;
        if (first_queued) begin
          first_older <= 1'b1;
        end
      end else if (take && (alloc_slot == second)) begin
        second_queued <= 1'b0;
      end

      wait_run <= waiting ? wait_run + 1'b1 : '0;

      // Pair freed back to back, as the two heads of an implied fill
      if (free && (free_slot == second) && free_last && first_queued && first_older) begin
        pair_freed <= 1'b1;
      end
      if (pair_freed && take && (alloc_slot == first)) begin
        pair_first_back <= 1'b1;
      end
      free_last <= free;
    end
  end

  // ==========================================================================
  // Legal matcher
  // ==========================================================================

  // A slot is taken only when one is offered, and freed only by its owner.
  // The generation it is freed with is free: the store must hand it back
  // unchanged, and the lane checker asserts that the matcher steps it.
  always_comb begin
    if (started) begin
      assume (watch == watch_q);
      assume (first == first_q);
      assume (second == second_q);
    end
    assume (watch < SLOT_W'(SLOTS));
    assume (first < SLOT_W'(SLOTS));
    assume (second < SLOT_W'(SLOTS));
    assume (first != second);
    if (rst_n) begin
      if (take) begin
        assume (port.alloc_valid);
      end
      if (free) begin
        assume (free_slot < SLOT_W'(SLOTS));
        assume (owned[free_slot[$clog2(SLOTS)-1:0]]);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (started && rst_n) begin
      // Offered slot is inside the store and free
      if (port.alloc_valid) begin
        assert (alloc_slot < SLOT_W'(SLOTS));
      end
      if (port.alloc_valid && (alloc_slot == watch)) begin
        assert (!owned[watch[$clog2(SLOTS)-1:0]]);
      end

      // Never-used slots first, in slot order
      if (take && !used[alloc_slot[$clog2(SLOTS)-1:0]]) begin
        assert (alloc_slot == SLOT_W'(used_count));
      end
      if (take && used[alloc_slot[$clog2(SLOTS)-1:0]]) begin
        assert (used_count == COUNT_W'(SLOTS));
      end

      // Generation 0 first, then the generation the slot was freed with
      if (take && (alloc_slot == watch)) begin
        assert (alloc_gen == (used[watch[$clog2(SLOTS)-1:0]] ? watch_freed_gen : '0));
      end

      // Oldest freed slot first
      if (take && (alloc_slot == second) && second_queued) begin
        assert (!(first_queued && first_older));
      end

      // No slot refused while one is free, and the refill wait is short
      assert (!(port.alloc_valid && port.alloc_none));
      if (port.alloc_none) begin
        assert (owned_count == COUNT_W'(SLOTS));
      end
      assert (!(waiting && (wait_run == 2'd2)));

      assert (occupancy == owned_count);

      // A slot freed in the cycle of a take is not the one taken
      if (take && free) begin
        assert (alloc_slot != free_slot);
      end
    end
  end

  // ==========================================================================
  // Covers, run by order_store_cover
  // ==========================================================================

  // Two frees in a row, a take beside a free, also from the queue while
  // only the tail buffer holds entries, a free beside a spill, and a pair
  // freed back to back that comes out again in its order
  always_comb begin
    if (started && rst_n) begin
      c_free_pair : cover (free && free_last);
      c_take_with_free : cover (take && free);
      c_tail_take_with_free :
      cover (take && free && !u_store.fresh && (u_store.u_free.head_count == '0));
      c_free_pair_spill : cover (free && free_last && u_store.u_free.spill);
      c_pair_back_in_order : cover (pair_first_back && take && (alloc_slot == second));
    end
  end

  // ==========================================================================
  // Queue lemmas
  // ==========================================================================

  // The queue is read as one line of places, oldest first: head group,
  // the word in flight from RAM, the RAM words from the read pointer, and
  // the tail buffer. The lemmas put every freed slot in exactly one valid
  // place and make the properties above inductive.
  localparam int GROUP = FREE_GROUP;
  localparam int TAIL = 2 * FREE_GROUP;
  localparam int WORDS = SLOTS / FREE_GROUP + 1;
  localparam int PLACES = GROUP + GROUP + WORDS * GROUP + TAIL;

  free_entry_t                        place_entry[PLACES];
  logic                               place_valid[PLACES];
  logic        [ $clog2(SLOTS+1)-1:0] never_used;
  logic        [$clog2(PLACES+1)-1:0] queued;

  assign never_used = u_store.never_used;

  always_comb begin
    for (int i = 0; i < GROUP; i++) begin
      place_entry[i] = u_store.u_free.head[i];
      place_valid[i] = 32'(i) >= 32'(GROUP) - 32'(u_store.u_free.head_count);
      place_entry[GROUP+i] = u_store.u_free.ram_rdata[i*FREE_ENTRY_W+:FREE_ENTRY_W];
      place_valid[GROUP+i] = u_store.u_free.refill_pending;
    end
    for (int k = 0; k < WORDS; k++) begin
      for (int i = 0; i < GROUP; i++) begin
        place_entry[2*GROUP+k*GROUP+i] =
            u_store.u_free.u_ram.g_flops.mem[(32'(u_store.u_free.read_ptr) + k) % WORDS]
                                           [i*FREE_ENTRY_W+:FREE_ENTRY_W];
        place_valid[2*GROUP+k*GROUP+i] = 32'(k) < 32'(u_store.u_free.words);
      end
    end
    for (int i = 0; i < TAIL; i++) begin
      place_entry[2*GROUP+WORDS*GROUP+i] = u_store.u_free.tail[i];
      place_valid[2*GROUP+WORDS*GROUP+i] = 32'(i) < 32'(u_store.u_free.tail_count);
    end
  end

  always_comb begin
    queued = '0;
    for (int p = 0; p < PLACES; p++) begin
      queued = queued + place_valid[p];
    end
  end

  function automatic int count_of(logic [SLOT_W-1:0] slot);
    int found;
    found = 0;
    for (int p = 0; p < PLACES; p++) begin
      if (place_valid[p] && (place_entry[p].slot == slot)) begin
        found++;
      end
    end
    return found;
  endfunction

  function automatic int place_of(logic [SLOT_W-1:0] slot);
    int where;
    where = PLACES;
    for (int p = PLACES - 1; p >= 0; p--) begin
      if (place_valid[p] && (place_entry[p].slot == slot)) begin
        where = p;
      end
    end
    return where;
  endfunction

  always_comb begin
    if (started && rst_n) begin
      assert (32'(queued) + 32'(owned_count) == 32'(never_used));
      assert (never_used <= SLOTS);
      assert (never_used == used_count);
      assert (32'(owned_count) == $countones(owned));
      assert (u_store.u_free.head_count <= GROUP);
      assert (u_store.u_free.tail_count <= TAIL);
      assert (u_store.u_free.words <= WORDS);
      assert (32'(u_store.u_free.write_ptr) == (32'(u_store.u_free.read_ptr) +
                                                32'(u_store.u_free.words)) % WORDS);
      assert (!u_store.u_free.refill_pending || (u_store.u_free.head_count == 0));
      for (int s = 0; s < SLOTS; s++) begin
        assert (used[s] == (32'(s) < 32'(never_used)));
        assert (!owned[s] || used[s]);
      end
      for (int p = 0; p < PLACES; p++) begin
        if (place_valid[p]) begin
          assert (place_entry[p].slot < SLOT_W'(SLOTS));
        end
        if (place_valid[p] && (place_entry[p].slot == watch)) begin
          assert (place_entry[p].gen == watch_freed_gen);
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert (count_of(SLOT_W'(s)) == ((used[s] && !owned[s]) ? 1 : 0));
      end
      assert (count_of(first) == (first_queued ? 1 : 0));
      assert (count_of(second) == (second_queued ? 1 : 0));
      assert (first_queued == (used[first[$clog2(SLOTS)-1:0]] && !owned[first[$clog2(SLOTS)-1:0]]));
      assert (second_queued == (used[second[$clog2(
          SLOTS
      )-1:0]] && !owned[second[$clog2(
          SLOTS
      )-1:0]]));
      if (first_queued && second_queued) begin
        assert (first_older == (place_of(first) < place_of(second)));
      end
    end
  end

endmodule
