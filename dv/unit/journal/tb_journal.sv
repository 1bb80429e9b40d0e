// ============================================================================
// tb_journal.sv : journal writer against a DRAM model and ring model
// ============================================================================

module tb_journal;

  import hsm_pkg::*;

  localparam int RECORD_BYTES = 32;
  localparam int PAGE_RECORDS = 128;
  localparam int GROUP = 16;
  localparam int BUFFER = 128;
  localparam int MAX_ERRORS = 20;

  typedef enum int {
    CONSUMER_FOLLOW,
    CONSUMER_HOLD
  } consumer_mode_e;

  // One burst as the DRAM sees it
  class burst_c;
    longint unsigned         addr;
    int                      beats;
    longint unsigned         consumer;
    int                      ordinal;
    logic            [  1:0] resp;
    longint unsigned         due;
    logic            [255:0] data     [$];
    int                      first;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  hsm_seq_if seq ();
  hsm_axi_wr_if axi ();
  hsm_cfg_if cfg ();

  hsm_journal u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (seq),
      .axi  (axi),
      .cfg  (cfg)
  );

  // ==========================================================================
  // Test settings
  // ==========================================================================

  string                   test_name;
  longint unsigned         cycle = 0;
  longint unsigned         max_cycles = 200000;
  int                      errors = 0;

  longint unsigned         base;
  longint unsigned         ring;
  longint unsigned         next_base;
  longint unsigned         next_ring;
  int                      offer_rate = 70;
  int                      router_rate = 90;
  int                      aw_rate = 70;
  int                      w_rate = 80;
  int                      b_delay_min = 1;
  int                      b_delay_max = 40;
  consumer_mode_e          consumer_mode = CONSUMER_FOLLOW;
  int                      consumer_period = 20;

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Records accepted since the last reset, by record index
  logic            [255:0] records                         [$];
  int                      serial_index                    [int unsigned];
  int unsigned             next_serial = 1;
  int                      to_offer = 0;
  bit                      offer_valid = 0;
  logic            [255:0] offer_msg;
  longint unsigned         last_fire_cycle = 0;

  // DRAM image and bursts in flight
  logic            [255:0] dram                            [longint unsigned];
  burst_c                  aw_queue                        [$];
  burst_c                  b_queue                         [$];
  burst_c                  b_active;
  logic            [255:0] w_current                       [$];
  logic            [255:0] w_done                          [$]                [$];
  bit                      aw_started = 0;
  longint unsigned         aw_consumer;
  longint unsigned         aw_start_addr;
  int                      aw_accepted = 0;
  int                      w_completed = 0;
  int                      ordinal = 0;
  int                      aw_starts = 0;
  int                      b_answered = 0;

  // Bursts seen at pairing, as first record and length
  int                      burst_first                     [$];
  int                      burst_beats                     [$];
  longint unsigned         aw_start_cycles                 [$];

  // Error injection and expected failure state
  int                      fail_next = 0;
  bit                      fail_ordinal                    [int];
  int                      failed_first                    [longint unsigned];
  longint unsigned         retry_expect                    [$];
  bit                      error_prev = 0;
  bit                      retry_request = 0;
  bit                      retry_high = 0;
  int                      injected = 0;
  int                      fail_permille = 0;
  bit                      retry_sent                      [longint unsigned];

  // Commit tracking
  bit                      written_ok                      [int];
  int                      ok_prefix = 0;
  longint unsigned         committed_prev = 0;
  longint unsigned         consumer_value = 0;
  int                      consumer_wait = 0;

  // Reset requests
  int                      reset_left = 5;
  bit                      offer_first = 1;
  int                      reset_request = 0;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic logic [255:0] new_message(int unsigned serial);
    logic [255:0] msg;
    msg = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    msg[255:224] = serial;
    return msg;
  endfunction

  function automatic longint unsigned record_addr(int n);
    return base + (longint'(n) % ring) * RECORD_BYTES;
  endfunction

  function automatic bit quiet();
    return !aw_started && aw_queue.size() == 0 && w_done.size() == 0 && w_current.size() == 0
        && b_queue.size() == 0 && b_active == null && aw_starts == b_answered;
  endfunction

  function automatic void clear_model();
    records.delete();
    serial_index.delete();
    dram.delete();
    aw_queue.delete();
    b_queue.delete();
    b_active = null;
    w_current.delete();
    w_done.delete();
    aw_started  = 0;
    aw_accepted = 0;
    w_completed = 0;
    aw_starts   = 0;
    b_answered  = 0;
    burst_first.delete();
    burst_beats.delete();
    aw_start_cycles.delete();
    failed_first.delete();
    retry_expect.delete();
    retry_sent.delete();
    fail_ordinal.delete();
    fail_next  = 0;
    error_prev = 0;
    retry_high = 0;
    written_ok.delete();
    ok_prefix = 0;
    committed_prev = 0;
    consumer_value = 0;
    offer_valid = 0;
  endfunction

  // ==========================================================================
  // Per-cycle checks of the status outputs
  // ==========================================================================

  task automatic check_status();
    longint unsigned committed;
    committed = cfg.jrn_committed;
    if (committed < committed_prev) begin
      fail($sformatf("committed pointer fell from %0d to %0d", committed_prev, committed));
    end
    if (committed > longint'(ok_prefix)) begin
      fail($sformatf("committed %0d beyond the %0d records written with OKAY", committed, ok_prefix
           ));
    end
    committed_prev = committed;
    if (int'(cfg.jrn_failed) != failed_first.num()) begin
      fail($sformatf("failed count %0d, expected %0d", cfg.jrn_failed, failed_first.num()));
    end
    if (cfg.jrn_error !== (failed_first.num() != 0)) begin
      fail($sformatf("error flag %0d with %0d failed bursts", cfg.jrn_error, failed_first.num()));
    end
  endtask

  // ==========================================================================
  // Record intake
  // ==========================================================================

  task automatic monitor_input();
    if (seq.fire) begin
      serial_index[offer_msg[255:224]] = records.size();
      records.push_back(offer_msg);
      last_fire_cycle = cycle;
      offer_valid = 0;
    end
  endtask

  task automatic offer_next();
    seq_msg_t data;
    offer_msg = new_message(next_serial);
    next_serial++;
    data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    };
    data.msg = offer_msg;
    seq.data <= data;
    offer_valid = 1;
    to_offer--;
  endtask

  task automatic drive_input();
    if (!offer_valid && to_offer > 0 && $urandom_range(99) < offer_rate) begin
      offer_next();
    end
    seq.valid <= offer_valid;
    seq.router_ready <= $urandom_range(99) < router_rate;
  endtask

  // ==========================================================================
  // DRAM model: address and data channels
  // ==========================================================================

  task automatic monitor_aw();
    burst_c burst;
    if (axi.awvalid && !aw_started) begin
      aw_started = 1;
      aw_starts++;
      aw_consumer   = consumer_value;
      aw_start_addr = axi.awaddr;
      aw_start_cycles.push_back(cycle);
      if (error_prev) begin
        if (retry_expect.size() == 0 || retry_expect[0] != axi.awaddr) begin
          fail($sformatf("burst at %h issued while the error is pending", axi.awaddr));
        end else begin
          void'(retry_expect.pop_front());
          retry_sent[axi.awaddr] = 1;
        end
      end else if (retry_expect.size() != 0) begin
        fail($sformatf("burst at %h issued before the retried bursts", axi.awaddr));
      end
    end
    if (axi.awvalid && axi.awready) begin
      if (axi.awaddr != aw_start_addr) begin
        fail("AW address changed before it was taken");
      end
      if (axi.awsize != 3'd5 || axi.awburst != 2'b01 || axi.awid != '0 || axi.awlen > 8'd15) begin
        fail($sformatf(
             "AW size %0d burst %0d id %0d len %0d", axi.awsize, axi.awburst, axi.awid, axi.awlen));
      end
      if (int'(axi.awaddr[8:5]) + int'(axi.awlen) >= GROUP) begin
        fail($sformatf("burst at %h of %0d beats crosses a group", axi.awaddr, axi.awlen + 1));
      end
      if (axi.awaddr < base || axi.awaddr + (axi.awlen + 1) * RECORD_BYTES > base + ring * RECORD_BYTES)
      begin
        fail($sformatf("burst at %h outside the ring", axi.awaddr));
      end
      burst = new();
      burst.addr = axi.awaddr;
      burst.beats = int'(axi.awlen) + 1;
      burst.consumer = aw_consumer;
      burst.ordinal = ordinal++;
      aw_queue.push_back(burst);
      aw_accepted++;
      aw_started = 0;
    end
  endtask

  task automatic monitor_w();
    if (axi.wvalid && axi.wready) begin
      if (aw_accepted + int'(axi.awvalid) <= w_completed) begin
        fail("W beat ahead of its address");
      end
      if (axi.wstrb != '1) begin
        fail("partial write strobe");
      end
      w_current.push_back(axi.wdata);
      if (axi.wlast) begin
        w_done.push_back(w_current);
        w_current.delete();
        w_completed++;
      end
    end
  endtask

  // Pair addresses with data in order and check every beat
  task automatic pair_bursts();
    burst_c burst;
    int n;
    int previous;
    while (aw_queue.size() != 0 && w_done.size() != 0) begin
      burst = aw_queue.pop_front();
      burst.data = w_done.pop_front();
      if (burst.data.size() != burst.beats) begin
        fail(
            $sformatf(
            "burst at %h has %0d beats, AWLEN gives %0d", burst.addr, burst.data.size(), burst.beats
            ));
      end
      previous = -1;
      burst.first = -1;
      foreach (burst.data[k]) begin
        if (!serial_index.exists(burst.data[k][255:224])) begin
          fail($sformatf("beat %0d at %h holds no record of this run", k, burst.addr));
          continue;
        end
        n = serial_index[burst.data[k][255:224]];
        if (k == 0) burst.first = n;
        if (burst.data[k] !== records[n]) begin
          fail($sformatf("record %0d corrupted", n));
        end
        if (burst.addr + k * RECORD_BYTES != record_addr(n)) begin
          fail($sformatf(
               "record %0d written at %h, expected %h",
               n,
               burst.addr + k * RECORD_BYTES,
               record_addr(
                   n
               )
               ));
        end
        if (previous >= 0 && n != previous + 1) begin
          fail($sformatf("record %0d follows record %0d in one burst", n, previous));
        end
        if (longint'(n) >= burst.consumer + ring) begin
          fail($sformatf("record %0d issued with consumer %0d, ring %0d", n, burst.consumer, ring));
        end
        previous = n;
      end
      burst_first.push_back(burst.first);
      burst_beats.push_back(burst.beats);
      burst.resp = 2'b00;
      if (fail_next > 0 || fail_ordinal.exists(
              burst.ordinal
          ) || $urandom_range(
              999
          ) < fail_permille) begin
        if (fail_next > 0) fail_next--;
        burst.resp = (injected % 2 == 0) ? 2'b10 : 2'b11;
        injected++;
      end
      burst.due = cycle + $urandom_range(b_delay_max, b_delay_min);
      b_queue.push_back(burst);
    end
  endtask

  // ==========================================================================
  // DRAM model: response channel
  // ==========================================================================

  task automatic monitor_b();
    int n;
    if (axi.bvalid && axi.bready) begin
      b_answered++;
      if (b_active.resp == 2'b00) begin
        foreach (b_active.data[k]) begin
          dram[b_active.addr+k*RECORD_BYTES] = b_active.data[k];
          if (serial_index.exists(b_active.data[k][255:224])) begin
            written_ok[serial_index[b_active.data[k][255:224]]] = 1;
          end
        end
        while (written_ok.exists(ok_prefix)) ok_prefix++;
        if (failed_first.exists(b_active.addr)) failed_first.delete(b_active.addr);
      end else begin
        failed_first[b_active.addr] = b_active.first;
      end
      if (retry_sent.exists(b_active.addr)) retry_sent.delete(b_active.addr);
      b_active = null;
    end
  endtask

  task automatic drive_b();
    if (b_active == null && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
      b_active = b_queue.pop_front();
    end
    axi.bvalid <= b_active != null;
    axi.bresp  <= (b_active != null) ? b_active.resp : 2'b00;
    axi.bid    <= '0;
  endtask

  // ==========================================================================
  // Software side: consumer pointer and retry
  // ==========================================================================

  // The writer takes the pulse at this edge: every burst that has failed
  // and is not already on its way again must go out, oldest record first.
  task automatic expect_retries();
    longint unsigned order[$];
    int first[$];
    if (retry_high) begin
      foreach (failed_first[addr]) begin
        if (!retry_sent.exists(addr)) begin
          order.push_back(addr);
          first.push_back(failed_first[addr]);
        end
      end
      for (int i = 0; i < order.size(); i++) begin
        for (int j = i + 1; j < order.size(); j++) begin
          if (first[j] < first[i]) begin
            first[i] ^= first[j];
            first[j] ^= first[i];
            first[i] ^= first[j];
            order[i] ^= order[j];
            order[j] ^= order[i];
            order[i] ^= order[j];
          end
        end
      end
      retry_expect = order;
      retry_high   = 0;
    end
  endtask

  task automatic drive_software();
    if (retry_request) begin
      retry_request = 0;
      retry_high = 1;
    end
    cfg.jrn_retry <= retry_high;

    if (consumer_mode == CONSUMER_FOLLOW) begin
      if (consumer_wait == 0) begin
        consumer_value = committed_prev;
        consumer_wait  = $urandom_range(consumer_period);
      end else begin
        consumer_wait--;
      end
    end
    // As in the register block, the load shows with the new value and is
    // held until a cycle in which the journal clock runs
    cfg.jrn_consumer_load <= (consumer_value != cfg.jrn_consumer) ||
        (cfg.jrn_consumer_load && !cfg.journal_enable && cfg.jrn_idle);
    cfg.jrn_consumer <= consumer_value;
  endtask

  // ==========================================================================
  // Clocked test bench
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > max_cycles) begin
      fail("watchdog: test did not finish");
      $display("TEST FAILED with %0d errors", errors);
      $finish;
    end

    if (reset_left > 0) begin
      reset_left--;
      seq.valid <= 1'b0;
      axi.bvalid <= 1'b0;
      cfg.jrn_retry <= 1'b0;
      cfg.jrn_consumer <= '0;
      cfg.jrn_consumer_load <= 1'b0;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        base = next_base;
        ring = next_ring;
        if (offer_first && to_offer > 0) begin
          offer_next();
          seq.valid <= 1'b1;
          seq.router_ready <= 1'b1;
        end
      end
    end else begin
      check_status();
      expect_retries();
      monitor_input();
      monitor_w();
      monitor_aw();
      monitor_b();
      pair_bursts();
      error_prev = cfg.jrn_error;

      if (reset_request > 0) begin
        reset_left = reset_request;
        reset_request = 0;
        rst_n <= 1'b0;
        clear_model();
        seq.valid <= 1'b0;
        axi.bvalid <= 1'b0;
        cfg.jrn_retry <= 1'b0;
        cfg.jrn_consumer <= '0;
        cfg.jrn_consumer_load <= 1'b0;
      end else begin
        drive_input();
        drive_b();
        drive_software();
        axi.awready <= $urandom_range(99) < aw_rate;
        axi.wready  <= $urandom_range(99) < w_rate;
      end
    end
  end

  // Reset keeps every valid and ready low
  always @(posedge clk) begin
    if (!rst_n && (axi.awvalid || axi.wvalid || seq.journal_ready)) begin
      fail("valid or ready high in reset");
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  // Ring settings reach the model when the next reset ends, which is when
  // the writer takes them as well.
  task automatic configure(int log2, int flush);
    next_ring = longint'(PAGE_RECORDS) << log2;
    next_base = {16'h0, 4'($urandom), 16'($urandom), 12'h000};
    cfg.run = 1'b1;
    cfg.port_enable = '0;
    cfg.lane_enable = '0;
    cfg.hold_window = '0;
    cfg.seq_base = '0;
    cfg.seq_base_load = 1'b0;
    cfg.max_quantity = '0;
    cfg.kill_req = '0;
    cfg.kill_session = '0;
    cfg.jrn_base = AXI_ADDR_W'(next_base);
    cfg.jrn_pages_log2 = JRN_PAGES_LOG2_W'(log2);
    cfg.jrn_idle_flush = 16'(flush);
    cfg.journal_enable = 1'b1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_quiet(int settle);
    int calm = 0;
    while (calm < settle) begin
      @(negedge clk);
      calm = (quiet() && !axi.awvalid && !axi.wvalid) ? calm + 1 : 0;
    end
  endtask

  task automatic offer(int count);
    to_offer += count;
  endtask

  task automatic wait_offered();
    while (to_offer > 0 || offer_valid) @(negedge clk);
  endtask

  task automatic retry();
    retry_request = 1;
    wait_cycles(3);
  endtask

  // A retry pulse with nothing in flight sends every marked burst again
  task automatic retry_when_quiet();
    wait_quiet(16);
    retry();
    wait_quiet(40);
    if (retry_expect.size() != 0) begin
      fail($sformatf("%0d marked bursts not sent again after the retry", retry_expect.size()));
    end
  endtask

  // Once quiet, the committed pointer stands at the end of the OKAY run
  task automatic expect_committed_at_okay_run();
    wait_quiet(24);
    if (cfg.jrn_committed != longint'(ok_prefix)) begin
      fail($sformatf("quiet with committed %0d, OKAY run ends at %0d", cfg.jrn_committed, ok_prefix
           ));
    end
  endtask

  // Drain and compare the DRAM ring with the expected ring record by record
  task automatic finish_and_compare();
    int total;
    int expected_slots = 0;
    longint unsigned addr;
    consumer_mode = CONSUMER_FOLLOW;
    wait_offered();
    while (!(cfg.jrn_idle && quiet())) @(negedge clk);
    wait_cycles(8);
    total = records.size();
    if (cfg.jrn_committed != longint'(total)) begin
      fail($sformatf("committed %0d after drain, %0d records taken", cfg.jrn_committed, total));
    end
    if (cfg.jrn_error || cfg.jrn_failed != 0) begin
      fail("error still pending after drain");
    end
    for (longint unsigned slot = 0; slot < ring; slot++) begin
      longint last;
      addr = base + slot * RECORD_BYTES;
      last = (longint'(total) - 1) - ((longint'(total) - 1 - longint'(slot)) % longint'(ring));
      if (longint'(slot) < longint'(total)) begin
        expected_slots++;
        if (!dram.exists(addr)) begin
          fail($sformatf("ring slot %0d never written, expected record %0d", slot, last));
        end else if (dram[addr] !== records[last]) begin
          fail(
              $sformatf(
              "ring slot %0d holds serial %0d, expected record %0d", slot, dram[addr][255:224], last
              ));
        end
      end else if (dram.exists(addr)) begin
        fail($sformatf("ring slot %0d written with no record for it", slot));
      end
    end
    if (dram.num() != expected_slots) begin
      fail($sformatf("%0d addresses written, ring holds %0d", dram.num(), expected_slots));
    end
    $display("%0d records, %0d bursts, %0d ring slots compared", total, ordinal, expected_slots);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_full_rate();
    longint unsigned start_cycle;
    int start_records;
    real rate;
    wait_cycles(1000);
    start_cycle   = cycle;
    start_records = records.size();
    wait_cycles(4000);
    rate = real'(records.size() - start_records) / real'(cycle - start_cycle);
    $display("sustained intake %.3f records per cycle, BVALID %0d cycles after the last beat",
             rate, b_delay_min + 1);
    if (rate < 0.5) begin
      fail($sformatf("intake %.3f records per cycle, below one per two cycles", rate));
    end
    if (b_delay_min <= 90 && rate < 0.99) begin
      fail($sformatf("intake %.3f records per cycle, below one per cycle", rate));
    end
    finish_and_compare();
  endtask

  task automatic run_error_one();
    while (records.size() < 400) @(negedge clk);
    fail_next = 1;
    while (!cfg.jrn_error) @(negedge clk);
    wait_quiet(40);
    if (cfg.jrn_failed != 1) fail($sformatf("failed count %0d, expected 1", cfg.jrn_failed));
    expect_committed_at_okay_run();
    retry_when_quiet();
    if (cfg.jrn_error) fail("error still set after a successful retry");
    finish_and_compare();
  endtask

  // Two bursts fail with an OKAY burst between them, all three outstanding
  task automatic run_error_two();
    while (records.size() < 300) @(negedge clk);
    fail_ordinal[ordinal+1] = 1;
    fail_ordinal[ordinal+3] = 1;
    while (cfg.jrn_failed < 2) @(negedge clk);
    wait_quiet(40);
    if (cfg.jrn_failed != 2) fail($sformatf("failed count %0d, expected 2", cfg.jrn_failed));
    expect_committed_at_okay_run();

    // The first retried burst fails again and must stay marked
    fail_next = 1;
    retry_when_quiet();
    if (!cfg.jrn_error || cfg.jrn_failed != 1) begin
      fail($sformatf("after a failed retry: error %0d, failed %0d", cfg.jrn_error, cfg.jrn_failed));
    end
    expect_committed_at_okay_run();
    retry_when_quiet();
    if (cfg.jrn_error) fail("error still set after a successful retry");
    finish_and_compare();
  endtask

  // Random errors, and retries at random times, bursts in flight or not
  task automatic run_error_random();
    fail_permille = 40;
    fork
      begin
        while (records.size() < 5000) @(negedge clk);
      end
      forever begin
        while (!cfg.jrn_error) @(negedge clk);
        wait_cycles($urandom_range(150));
        retry();
      end
    join_any
    disable fork;
    fail_permille = 0;
    wait_quiet(16);
    while (cfg.jrn_error) begin
      retry();
      wait_quiet(16);
    end
    $display("%0d error responses injected", injected);
    finish_and_compare();
  endtask

  task automatic run_consumer_stall();
    wait_cycles(3000);
    expect_stall(128);
    consumer_value = 64;
    wait_cycles(1000);
    expect_stall(192);
    consumer_value = 100;
    wait_cycles(1000);
    expect_stall(224);
    finish_and_compare();
  endtask

  // With the consumer held, the ring fills up to the last whole burst below
  // the limit and the buffer behind it fills too.
  task automatic expect_stall(int committed);
    wait_quiet(24);
    if (cfg.jrn_committed != longint'(committed)) begin
      fail($sformatf("stalled at committed %0d, expected %0d", cfg.jrn_committed, committed));
    end
    if (records.size() != committed + BUFFER || seq.journal_ready) begin
      fail($sformatf(
           "%0d records taken with ready %0d, expected %0d and a stall",
           records.size(),
           seq.journal_ready,
           committed + BUFFER
           ));
    end
  endtask

  task automatic run_idle_flush(int flush);
    // Five records, then silence
    offer(5);
    wait_offered();
    while (aw_start_cycles.size() < 1) @(negedge clk);
    if (aw_start_cycles[0] != last_fire_cycle + flush + 3) begin
      fail($sformatf(
           "flush address %0d cycles after the last record, expected %0d",
           aw_start_cycles[0] - last_fire_cycle,
           flush + 3
           ));
    end

    // The next burst finishes the group, then a new partial group flushes
    offer(20);
    wait_offered();
    wait_quiet(flush + 10);
    check_bursts('{0, 5, 16}, '{5, 11, 9});

    // A zero setting flushes at once
    cfg.jrn_idle_flush = '0;
    offer(1);
    wait_offered();
    while (aw_start_cycles.size() < 4) @(negedge clk);
    if (aw_start_cycles[3] != last_fire_cycle + 3) begin
      fail($sformatf(
           "zero-setting flush %0d cycles after the record, expected 3",
           aw_start_cycles[3] - last_fire_cycle
           ));
    end
    wait_quiet(10);
    check_bursts('{0, 5, 16, 25}, '{5, 11, 9, 1});
    finish_and_compare();
  endtask

  task automatic check_bursts(int first[], int beats[]);
    if (burst_first.size() != first.size()) begin
      fail($sformatf("%0d bursts, expected %0d", burst_first.size(), first.size()));
      return;
    end
    foreach (first[i]) begin
      if (burst_first[i] != first[i] || burst_beats[i] != beats[i]) begin
        fail($sformatf(
             "burst %0d covers %0d+%0d, expected %0d+%0d",
             i,
             burst_first[i],
             burst_beats[i],
             first[i],
             beats[i]
             ));
      end
    end
  endtask

  // Resets land with bursts in flight, and each ends with a message offered
  task automatic run_reset();
    int first_serial;
    for (int round = 0; round < 3; round++) begin
      offer(600 + $urandom_range(400));
      wait_cycles(300 + $urandom_range(400));
      reset_request = 1 + $urandom_range(4);
      @(negedge clk);
      configure(1 + round % 2, 12);
      while (reset_left > 0) @(negedge clk);
      first_serial = next_serial - 1;
      wait_cycles(2);
      if (records.size() == 0 || records[0][255:224] != first_serial) begin
        fail("message offered in the first cycle after reset not taken as record 0");
      end
    end
    offer(800);
    finish_and_compare();
  endtask

  // The enable is cleared at random points of a stream, often with bursts
  // in flight. Intake stops at once, the writer drains what it holds and
  // then stops its clock, and the records resume in order once it is set.
  int gated_edges = 0;

  always @(posedge u_dut.gated_clk) gated_edges++;

  task automatic run_disable();
    int pauses = 0;
    int pauses_busy = 0;
    offer(6000);
    while (to_offer > 0 && pauses < 12) begin
      int taken;
      int edges;
      wait_cycles(100 + $urandom_range(400));
      if (!cfg.jrn_idle) pauses_busy++;
      cfg.journal_enable = 1'b0;
      @(negedge clk);
      taken = records.size();

      // Drains, then holds every register with its RAM deselected
      while (!cfg.jrn_idle) begin
        @(negedge clk);
        if (seq.journal_ready) fail("journal ready while disabled");
      end
      @(negedge clk);
      edges = gated_edges;
      for (int i = 0; i < 200; i++) begin
        @(negedge clk);
        if (seq.journal_ready || axi.awvalid || axi.wvalid) begin
          fail("journal active while disabled and idle");
        end
        if (u_dut.u_buffer.re || u_dut.u_buffer.we) fail("journal buffer selected while disabled");
      end
      if (gated_edges != edges) begin
        fail($sformatf("%0d journal clock edges while disabled and idle", gated_edges - edges));
      end
      if (records.size() != taken) fail("record taken while disabled");
      cfg.journal_enable = 1'b1;
      pauses++;
    end
    $display("%0d pauses, %0d of them with records in the journal", pauses, pauses_busy);
    if (pauses_busy < 4) fail("too few pauses with records in the journal");
    finish_and_compare();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    seq.valid = 1'b0;
    seq.router_ready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.bvalid = 1'b0;
    axi.bresp = '0;
    axi.bid = '0;
    cfg.jrn_retry = 1'b0;
    cfg.jrn_consumer = '0;
    cfg.jrn_consumer_load = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";

    // Settings before the first reset ends; one message waits for that cycle
    to_offer = 1;
    case (test_name)
      "stream":        configure(2, 16);
      "stream_flush0": configure(1, 0);
      "ring_wrap": begin
        configure(0, 6);
        consumer_period = 60;
      end
      "full_rate": begin
        configure(3, 32);
        offer_rate = 100;
        router_rate = 100;
        aw_rate = 100;
        w_rate = 100;
        b_delay_min = 40;
        void'($value$plusargs("b_delay=%d", b_delay_min));
        b_delay_max = b_delay_min;
        consumer_period = 8;
        to_offer = 8000;
      end
      "error_one": begin
        configure(2, 16);
        to_offer = 3000;
      end
      "error_random": begin
        configure(1, 10);
        b_delay_max = 60;
        to_offer = 6000;
      end
      "error_two": begin
        configure(2, 16);
        b_delay_min = 60;
        b_delay_max = 100;
        offer_rate = 100;
        aw_rate = 90;
        w_rate = 100;
        to_offer = 3000;
      end
      "consumer_stall": begin
        configure(0, 8);
        consumer_mode = CONSUMER_HOLD;
        offer_rate = 100;
        to_offer = 600;
      end
      "idle_flush": begin
        configure(0, 20);
        offer_rate = 100;
        router_rate = 100;
        aw_rate = 100;
        to_offer = 0;
      end
      "reset":         configure(1, 12);
      "disable": begin
        configure(1, 12);
        b_delay_max = 60;
      end
      default:         fail($sformatf("unknown test %s", test_name));
    endcase
    while (reset_left > 0) @(negedge clk);

    case (test_name)
      "stream": begin
        offer(6000);
        finish_and_compare();
      end
      "stream_flush0": begin
        offer(4000);
        finish_and_compare();
      end
      "ring_wrap": begin
        offer(4000);
        finish_and_compare();
      end
      "full_rate":      run_full_rate();
      "error_one":      run_error_one();
      "error_two":      run_error_two();
      "error_random":   run_error_random();
      "consumer_stall": run_consumer_stall();
      "idle_flush":     run_idle_flush(20);
      "reset":          run_reset();
      "disable":        run_disable();
      default:          ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
