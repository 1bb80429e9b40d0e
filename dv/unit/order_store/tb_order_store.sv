// ============================================================================
// tb_order_store.sv : order store against a reference store
// ============================================================================

module tb_order_store_core #(
    parameter int SLOTS = 64
);

  import hsm_pkg::*;
  import hsm_lane_pkg::*;

  localparam int CYCLES = 60000;
  localparam int WAIT_LIMIT = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  hsm_store_if port ();
  logic [$clog2(SLOTS+1)-1:0] occupancy;

  hsm_order_store #(
      .LANE_SLOTS(SLOTS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .port     (port),
      .occupancy(occupancy)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  logic [REC_W-1:0] memory[int];
  bit valid_flag[SLOTS];
  bit owned[SLOTS];
  int unsigned next_fresh;
  free_entry_t free_model[$];
  int unsigned transients;
  int errors = 0;
  int allocations = 0;
  int reads_checked = 0;
  int waits = 0;

  // Occupancy reference: slots owned now, the most owned at once, and the
  // cycles with a take and a free together
  int owned_count = 0;
  int owned_most = 0;
  int take_and_free = 0;
  int occupancy_checked = 0;

  // Read issued last cycle, with its expected word and flag
  bit read_pending;
  int unsigned read_slot_q;
  logic [REC_W-1:0] read_expect;
  bit read_known;
  bit read_flag;

  // Quad read issued last cycle
  bit quad_pending;
  int unsigned quad_base_q;
  logic [3:0] quad_mask_q;
  int quads_checked = 0;

  // Only the fields a slice mask covers are compared
  function automatic logic [REC_W-1:0] slice_bits(logic [REC_SLICES-1:0] mask);
    logic [REC_W-1:0] bits = '0;
    for (int s = 0; s < REC_SLICES; s++) if (mask[s]) bits[s*REC_SLICE_W+:REC_SLICE_W] = '1;
    return bits;
  endfunction

  logic [REC_SLICES-1:0] written[int];

  function automatic record_t random_record();
    record_t r;
    r.gen = GEN_W'($urandom);
    r.prev = SLOT_W'($urandom);
    r.next = SLOT_W'($urandom);
    r.instr = LOCAL_INSTR_W'($urandom);
    r.side = 1'($urandom);
    r.level = LEVEL_W'($urandom);
    r.session = SESSION_W'($urandom);
    r.firm = FIRM_W'($urandom);
    r.open = QTY_W'($urandom);
    r.visible = QTY_W'($urandom);
    r.display = QTY_W'($urandom);
    return r;
  endfunction

  // Record fields as packed, pad bits cleared
  function automatic logic [REC_W-1:0] fields(logic [REC_W-1:0] word);
    return pack_record(unpack_record(word));
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int phase_take;
  int phase_free;

  initial begin
    port.read = 0;
    port.write = 0;
    port.valid_set = 0;
    port.valid_clear = 0;
    port.alloc_take = 0;
    port.free_push = 0;
    port.transient_take = 0;
    port.scan_read = 0;
    port.flag_read = 0;
    port.quad_read = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Long phases of taking and freeing move the queue through its RAM
      phase_take = ((cycle / 3000) % 3 == 0) ? 90 : ((cycle / 3000) % 3 == 1) ? 15 : 50;
      phase_free = ((cycle / 3000) % 3 == 0) ? 15 : ((cycle / 3000) % 3 == 1) ? 90 : 50;

      // Check the read of the previous cycle
      if (read_pending) begin
        if (read_known && ((fields(
                pack_record(port.read_record)
            ) & slice_bits(
                written[read_slot_q]
            )) !== (read_expect & slice_bits(
                written[read_slot_q]
            )))) begin
          $error("slot %0d read %h, expected %h", read_slot_q, pack_record(port.read_record),
                 read_expect);
          errors++;
        end
        if (port.read_valid !== read_flag) begin
          $error("slot %0d valid flag %0d, expected %0d", read_slot_q, port.read_valid, read_flag);
          errors++;
        end
        reads_checked++;
      end

      if (quad_pending) begin
        for (int b = 0; b < 4; b++) begin
          automatic int unsigned q = quad_base_q + b;
          if (quad_mask_q[b] && memory.exists(
                  q
              ) && ((fields(
                  pack_record(port.quad_records[b])
              ) & slice_bits(
                  written[q]
              )) !== (memory[q] & slice_bits(
                  written[q]
              )))) begin
            $error("quad read of slot %0d gives %h, expected %h", q, pack_record(
                   port.quad_records[b]), memory[q]);
            errors++;
          end
        end
        quads_checked++;
      end

      // Occupancy after the takes and frees of the previous cycle
      if (occupancy !== ($bits(occupancy))'(owned_count)) begin
        $error("occupancy %0d, %0d slots owned", occupancy, owned_count);
        errors++;
      end
      occupancy_checked++;
      if (port.alloc_take && port.free_push) take_and_free++;

      // Allocation
      port.alloc_take <= 1'b0;
      if (port.alloc_none !== (next_fresh == SLOTS && free_model.size() == 0)) begin
        $error("no-slot flag %0d with %0d fresh and %0d queued", port.alloc_none,
               SLOTS - next_fresh, free_model.size());
        errors++;
      end
      if (!port.alloc_valid && !port.alloc_none) begin
        waits++;
        if (waits > WAIT_LIMIT) begin
          $error("allocation waits %0d cycles", waits);
          errors++;
        end
      end else begin
        waits = 0;
      end
      if (port.alloc_valid && $urandom_range(99) < phase_take) begin
        free_entry_t want;
        if (next_fresh < SLOTS) begin
          want = '{slot: SLOT_W'(next_fresh), gen: '0};
          next_fresh++;
        end else begin
          want = free_model.pop_front();
        end
        if (port.alloc_entry !== want) begin
          $error("allocated %0d/%0d, expected %0d/%0d", port.alloc_entry.slot,
                 port.alloc_entry.gen, want.slot, want.gen);
          errors++;
        end
        owned[want.slot] = 1;
        owned_count++;
        if (owned_count > owned_most) owned_most = owned_count;
        port.alloc_take <= 1'b1;
        allocations++;
      end

      // Release of a random owned slot that is not being taken, clearing its
      // valid flag in the same cycle as the lane does
      port.free_push   <= 1'b0;
      port.valid_clear <= 1'b0;
      if ($urandom_range(99) < phase_free) begin
        automatic int unsigned s = $urandom_range(SLOTS - 1);
        if (owned[s] && !(port.alloc_valid && port.alloc_entry.slot == s)) begin
          automatic free_entry_t e = '{slot: SLOT_W'(s), gen: GEN_W'($urandom)};
          owned[s] = 0;
          owned_count--;
          free_model.push_back(e);
          port.free_push <= 1'b1;
          port.free_entry <= e;
          port.valid_clear <= 1'b1;
          port.valid_clear_slot <= SLOT_W'(s);
          valid_flag[s] = 0;
        end
      end

      // Record write and read, the read sees a write of the same cycle
      port.write <= 1'b0;
      port.read <= 1'b0;
      port.flag_read <= 1'b0;
      read_pending = 0;
      if (port.write_room && $urandom_range(99) < 70) begin
        automatic int unsigned s = $urandom_range(SLOTS - 1);
        automatic logic [REC_SLICES-1:0] mask = REC_SLICES'($urandom_range(31, 1));
        automatic record_t r = random_record();
        automatic logic [REC_W-1:0] word = pack_record(r);
        automatic logic [REC_W-1:0] bits = slice_bits(mask);
        port.write <= 1'b1;
        port.write_slot <= SLOT_W'(s);
        port.write_mask <= mask;
        port.write_record <= r;
        if (!memory.exists(s)) begin
          memory[s]  = '0;
          written[s] = '0;
        end
        memory[s] = (memory[s] & ~bits) | (word & bits);
        written[s] |= mask;
      end

      // Valid flag of an owned slot that rests
      port.valid_set <= 1'b0;
      begin
        automatic int unsigned set_slot = $urandom_range(SLOTS - 1);
        if ($urandom_range(
                3
            ) == 0 && owned[set_slot] &&
                !(port.free_push && port.free_entry.slot == set_slot)) begin
          port.valid_set <= 1'b1;
          port.valid_set_slot <= SLOT_W'(set_slot);
          valid_flag[set_slot] = 1;
        end
      end

      port.quad_read <= 1'b0;
      quad_pending = 0;
      if ($urandom_range(9) == 0) begin
        quad_base_q = 4 * $urandom_range(SLOTS / 4 - 1);
        quad_mask_q = 4'($urandom_range(15, 1));
        port.quad_read <= 1'b1;
        port.quad_base <= SLOT_W'(quad_base_q);
        port.quad_mask <= quad_mask_q;
        quad_pending = 1;
      end else if ($urandom_range(99) < 60) begin
        automatic int unsigned s = $urandom_range(SLOTS - 1);
        port.read <= 1'b1;
        port.read_slot <= SLOT_W'(s);
        port.flag_read <= 1'b1;
        port.flag_slot <= SLOT_W'(s);
        read_pending = 1;
        read_slot_q = s;
        read_known = memory.exists(s);
        read_expect = read_known ? memory[s] : '0;
        read_flag = valid_flag[s];
      end

      // Transient IDs
      port.transient_take <= 1'b0;
      if ($urandom_range(9) == 0) begin
        if (port.transient_count !== (SLOT_W + GEN_W)'(transients)) begin
          $error("transient count %0d, expected %0d", port.transient_count, transients);
          errors++;
        end
        port.transient_take <= 1'b1;
        transients++;
      end

      @(negedge clk);
    end

    port.alloc_take <= 1'b0;
    port.free_push <= 1'b0;
    port.write <= 1'b0;
    port.read <= 1'b0;
    port.quad_read <= 1'b0;
    port.valid_set <= 1'b0;
    port.valid_clear <= 1'b0;
    port.transient_take <= 1'b0;
    @(negedge clk);

    // Scan rows against the flags. The request stays asserted through the
    // loop, because Verilator loses a raise that follows a drop in the same
    // time step (order_store_scan).
    for (int r = 0; r * SCAN_ROW_W < SLOTS; r++) begin
      port.scan_read <= 1'b1;
      port.scan_row  <= (SLOT_W - SCAN_BITS_W)'(r);
      @(negedge clk);
      for (int i = 0; i < SCAN_ROW_W && r * SCAN_ROW_W + i < SLOTS; i++) begin
        if (port.scan_bits[i] !== valid_flag[r*SCAN_ROW_W+i]) begin
          $error("scan bit of slot %0d is %0d", r * SCAN_ROW_W + i, port.scan_bits[i]);
          errors++;
        end
      end
    end
    port.scan_read <= 1'b0;

    // Flag changes in every cycle on a few rows, each row scanned and each
    // flag read right behind its change. A scan sees the changes of earlier
    // cycles, a flag read also those of its own cycle.
    begin
      int unsigned span = (SLOTS < 256) ? SLOTS : 256;
      int unsigned last_slot = 0;
      bit behind_pending = 0;
      int unsigned scan_base_q = 0;
      int unsigned flag_slot_q = 0;
      bit scan_expect[SCAN_ROW_W];
      bit flag_expect = 0;
      int behind_checked = 0;

      for (int step = 0; step < 4000; step++) begin
        automatic int unsigned set_slot = $urandom_range(span - 1);
        automatic int unsigned clear_slot = $urandom_range(span - 1);
        automatic bit do_set = $urandom_range(1);
        automatic bit do_clear = $urandom_range(2) == 0 && !(do_set && clear_slot == set_slot);

        // Results of the previous step
        if (behind_pending) begin
          for (int i = 0; i < SCAN_ROW_W && scan_base_q + i < SLOTS; i++) begin
            if (port.scan_bits[i] !== scan_expect[i]) begin
              $error("scan behind a change: slot %0d is %0d", scan_base_q + i, port.scan_bits[i]);
              errors++;
            end
          end
          if (port.read_valid !== flag_expect) begin
            $error("flag read behind a change: slot %0d is %0d", flag_slot_q, port.read_valid);
            errors++;
          end
          behind_checked++;
        end

        // Scan of the last changed row, before this step's change
        scan_base_q = (last_slot / SCAN_ROW_W) * SCAN_ROW_W;
        for (int i = 0; i < SCAN_ROW_W; i++) begin
          scan_expect[i] = (scan_base_q + i < SLOTS) ? valid_flag[scan_base_q+i] : 1'b0;
        end
        port.scan_read <= 1'b1;
        port.scan_row <= (SLOT_W - SCAN_BITS_W)'(last_slot / SCAN_ROW_W);

        port.valid_set <= do_set;
        port.valid_set_slot <= SLOT_W'(set_slot);
        port.valid_clear <= do_clear;
        port.valid_clear_slot <= SLOT_W'(clear_slot);
        if (do_set) valid_flag[set_slot] = 1;
        if (do_clear) valid_flag[clear_slot] = 0;

        // Flag read of the last changed slot or of one changed now
        flag_slot_q = $urandom_range(1) ? last_slot : (do_clear ? clear_slot : set_slot);
        flag_expect = valid_flag[flag_slot_q];
        port.flag_read <= 1'b1;
        port.flag_slot <= SLOT_W'(flag_slot_q);

        if (do_set || do_clear) last_slot = do_set ? set_slot : clear_slot;
        behind_pending = 1;
        @(negedge clk);
      end

      port.scan_read   <= 1'b0;
      port.flag_read   <= 1'b0;
      port.valid_set   <= 1'b0;
      port.valid_clear <= 1'b0;
      if (behind_checked < 3000) begin
        $error("only %0d scans and flag reads behind a change checked", behind_checked);
        errors++;
      end
      $display("%0d scans and flag reads checked right behind a flag change", behind_checked);
    end

    $display("%0d allocations, %0d reads and %0d quad reads checked, %0d freed slots queued",
             allocations, reads_checked, quads_checked, free_model.size());
    $display("occupancy checked in %0d cycles, at most %0d of %0d slots, %0d cycles took and freed",
             occupancy_checked, owned_most, SLOTS, take_and_free);
    hsm_ram_stats_pkg::print();
    if (occupancy !== ($bits(occupancy))'(owned_count)) begin
      $error("final occupancy %0d, %0d slots owned", occupancy, owned_count);
      errors++;
    end
    if ((SLOTS <= 1024 && owned_most != SLOTS) || take_and_free < CYCLES / 100) begin
      $error("occupancy never reached a full store or took and freed too rarely");
      errors++;
    end
    if (allocations < CYCLES / 6 || reads_checked < CYCLES / 4 || quads_checked < CYCLES / 20) begin
      $error("too little traffic");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(4 * CYCLES + 10000);
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule

module tb_order_store;
  tb_order_store_core #(.SLOTS(64)) u_core ();
endmodule

module tb_order_store_large;
  tb_order_store_core #(.SLOTS(4096)) u_core ();
endmodule
