// ============================================================================
// hsm_ingress_throttle.sv : session token buckets with state forwarding
// ============================================================================

module hsm_ingress_throttle
  import hsm_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Decode stage
    input  logic                       decode_message,
    input  logic [LOCAL_SESSION_W-1:0] message_session,
    input  logic                       decode_window,
    input  logic                       window_write,
    input  logic                       window_offer,
    input  logic [LOCAL_SESSION_W-1:0] window_session,
    input  logic [           TS_W-1:0] window_tat,
    // Check stage
    input  logic [           TS_W-1:0] check_timestamp,
    input  logic [     INTERVAL_W-1:0] check_interval,
    input  logic [        DEPTH_W-1:0] check_depth,
    // Push stage
    input  logic                       push_pass,
    input  logic                       push_force,
    output logic                       push_reject,
    output logic                       window_read_done,
    output logic [           TS_W-1:0] window_read_tat
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int HALF_W = TS_W / 2;
  localparam int INCREMENT_W = INTERVAL_W + THROTTLE_UNIT_LOG2;
  localparam int LIMIT_W = DEPTH_W + THROTTLE_UNIT_LOG2;

  // ==========================================================================
  // Bucket arithmetic
  // ==========================================================================

  typedef struct packed {
    logic in_limit;
    logic after;
  } check_t;

  // Token state whose carry into the upper word is still pending. The value
  // is {high + carry, low}.
  typedef struct packed {
    logic [HALF_W-1:0] high;
    logic              carry;
    logic [HALF_W-1:0] low;
  } state_t;

  // New token state of a message
  typedef enum logic [1:0] {
    PICK_KEEP,
    PICK_SPENT,
    PICK_FRESH
  } pick_t;

  // Sum of two words through a prefix carry network. The bucket check is
  // written with it because it is the one-cycle loop of back-to-back
  // messages, and synthesis otherwise builds its sums and compares as
  // ripple chains that miss the clock.
  function automatic logic [HALF_W:0] prefix_sum(logic [HALF_W-1:0] a, logic [HALF_W-1:0] b,
                                                 logic carry_in);
    logic [HALF_W-1:0] generate_bits;
    logic [HALF_W-1:0] propagate_bits;
    logic [HALF_W-1:0] half_sum;
    generate_bits = a & b;
    propagate_bits = a ^ b;
    half_sum = propagate_bits;
    generate_bits[0] = generate_bits[0] || (propagate_bits[0] && carry_in);
    for (int span = 1; span < HALF_W; span = span * 2) begin
      for (int i = HALF_W - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-span];
      end
    end
    return {generate_bits[HALF_W-1], half_sum ^ {generate_bits[HALF_W-2:0], carry_in}};
  endfunction

  // One bucket check of a token state: within the limit, and after the
  // timestamp. The upper word of the state is compared as it stands and as
  // one more, against the upper word of the timestamp, one less and one more.
  function automatic check_t bucket_check(
      state_t tat, logic [TS_W-1:0] stamp, logic [HALF_W:0] stamp_high_next,
      logic [HALF_W-1:0] stamp_high_last, logic [HALF_W:0] limit);
    check_t              check;
    logic   [HALF_W-1:0] stamp_high;
    logic                high_full;
    logic                high_less;
    logic                high_equal;
    logic                high_equal_next;
    logic                raised_less;
    logic                raised_equal;
    logic                raised_equal_next;
    logic                low_within;
    logic                low_after;
    stamp_high = stamp[TS_W-1:HALF_W];
    high_full = &tat.high;
    high_less = prefix_sum(stamp_high, ~tat.high, 1'b0) [HALF_W];
    high_equal = tat.high == stamp_high;
    high_equal_next = {1'b0, tat.high} == stamp_high_next;
    raised_less = (stamp_high != '0) &&
        (high_full || prefix_sum(stamp_high_last, ~tat.high, 1'b0) [HALF_W]);
    raised_equal = tat.high == stamp_high_last;
    raised_equal_next = high_equal && !high_full;
    if (tat.carry) begin
      high_less       = raised_less;
      high_equal      = raised_equal;
      high_equal_next = raised_equal_next;
    end
    low_within = prefix_sum(limit[HALF_W-1:0], ~tat.low, 1'b1) [HALF_W];
    low_after = prefix_sum(tat.low, ~stamp[HALF_W-1:0], 1'b0) [HALF_W];
    check.in_limit = limit[HALF_W] ? (high_less || high_equal || (high_equal_next && low_within))
        : (high_less || (high_equal && low_within));
    check.after = !high_less && !(high_equal && !low_after);
    return check;
  endfunction

  // Full token state, modulo 2^64
  function automatic logic [TS_W-1:0] bucket_settle(state_t tat);
    return {prefix_sum(tat.high, '0, tat.carry) [HALF_W-1:0], tat.low};
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Clock gates
  logic                         valid_load;
  logic                         valid_clk;
  logic                         write_load;
  logic                         write_clk;

  // Write-back stage
  logic                         write_valid;
  logic                         write_ram;
  logic   [LOCAL_SESSION_W-1:0] write_session;
  pick_t                        write_pick;
  logic   [           TS_W-1:0] write_keep;
  state_t                       write_spent;
  logic   [           TS_W-1:0] write_fresh;
  logic   [           TS_W-1:0] write_tat;

  // Decode stage
  logic                         decode_valid;
  logic   [LOCAL_SESSION_W-1:0] decode_session;
  logic                         message_hit;
  logic                         window_hit;
  logic                         decode_hit;
  logic                         message_follows;
  logic                         window_follows;
  logic                         ram_read;

  // Check stage
  logic                         check_valid;
  logic                         check_window_write;
  logic                         check_window_read;
  logic   [LOCAL_SESSION_W-1:0] check_session;
  logic                         check_forwarded;
  logic   [           TS_W-1:0] check_forward_tat;
  logic   [           TS_W-1:0] check_window_tat;
  logic                         check_hit;
  logic   [           TS_W-1:0] check_tat;
  logic   [           TS_W-1:0] ram_tat;
  logic                         follows_push;
  logic   [    INCREMENT_W-1:0] increment;
  logic   [        LIMIT_W-1:0] depth_ns;
  logic   [         HALF_W-1:0] limit_terms         [3];
  logic   [         HALF_W-1:0] limit_save;
  logic   [         HALF_W-1:0] limit_carry;
  logic   [           HALF_W:0] limit_word;
  logic   [           HALF_W:0] limit_low;
  logic   [           HALF_W:0] fresh_low;

  // Push stage
  logic                         push_valid;
  logic                         push_message;
  logic                         push_window_write;
  logic                         push_window_read;
  logic   [LOCAL_SESSION_W-1:0] push_session;
  logic   [           TS_W-1:0] push_tat;
  logic                         push_hit;
  logic                         push_throttled;
  logic                         push_fits;
  logic   [     INTERVAL_W-1:0] push_interval;
  logic   [    INCREMENT_W-1:0] push_increment;
  logic   [           HALF_W:0] push_limit_low;
  logic   [           HALF_W:0] push_fresh_low;
  logic   [           TS_W-1:0] push_timestamp;
  logic   [           HALF_W:0] push_timestamp_next;
  logic   [         HALF_W-1:0] push_timestamp_last;
  state_t                       kept;
  state_t                       held;
  logic   [         HALF_W-1:0] fresh_high;
  logic   [           TS_W-1:0] fresh;
  state_t                       renewed;
  check_t                       check_keep;
  check_t                       check_spent;
  check_t                       check_fresh;
  check_t                       check_held;
  check_t                       check_forward;
  check_t                       check_state;
  logic   [           HALF_W:0] sum_keep;
  logic   [           HALF_W:0] sum_spent;
  logic   [           HALF_W:0] sum_fresh;
  logic   [           HALF_W:0] sum_held;
  logic   [           HALF_W:0] sum_forward;
  logic   [           HALF_W:0] push_sum;
  logic                         forward;
  logic                         gate;
  logic                         take;
  pick_t                        pick;
  logic   [           TS_W-1:0] push_settled;
  state_t                       push_spent;

  // ==========================================================================
  // Clock gates
  // ==========================================================================

  // The stage valids share one gate, open while any stage is loaded or
  // emptied and in reset. Synthesis leaves a one-bit enable without a gate.
  assign valid_load = decode_valid || check_valid || push_valid || write_valid || !rst_n;

  hsm_clock_gate u_valid_gate (
      .clk      (clk),
      .enable   (valid_load),
      .gated_clk(valid_clk)
  );

  // Synthesis merges the spent candidate's upper word into the kept one and
  // then leaves the kept candidate without a gate, so it is gated here.
  assign write_load = push_valid && !push_window_read;

  hsm_clock_gate u_write_gate (
      .clk      (clk),
      .enable   (write_load),
      .gated_clk(write_clk)
  );

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  // The write-back stage holds the newest older user of a session, which
  // the RAM read of this cycle cannot see yet. The grant of a table access
  // comes late in the cycle, so both sessions are compared and the grant
  // only selects.
  assign decode_valid = decode_message || decode_window;
  assign decode_session = decode_window ? window_session : message_session;
  assign message_hit = write_valid && (write_session == message_session);
  assign window_hit = write_valid && (write_session == window_session);
  assign decode_hit = decode_window ? window_hit : message_hit;

  // The push stage moves on to the write-back stage in the next cycle
  assign message_follows = push_valid && !push_window_read && (push_session == message_session);
  assign window_follows = push_valid && !push_window_read && (push_session == window_session);

  always_ff @(posedge valid_clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else if (check_valid || decode_valid) begin
      check_valid <= decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      check_window_write <= decode_window && window_write;
      check_window_read  <= decode_window && !window_write;
      check_session      <= decode_session;
      check_forwarded    <= decode_hit;
      check_hit          <= decode_window ? window_follows : message_follows;
    end
  end

  always_ff @(posedge clk) begin
    if (message_hit || window_hit) begin
      check_forward_tat <= write_tat;
    end
  end

  // A table write carries its own tat down the pipeline and writes it from
  // the write-back stage, in port order with the messages around it
  always_ff @(posedge clk) begin
    if (window_offer) begin
      check_window_tat <= window_tat;
    end
  end

  // Token state RAM
  assign ram_read = decode_message ? !message_hit : (decode_window && !window_write && !window_hit);

  hsm_ram_1r1w #(
      .DEPTH(SESSIONS_PER_PORT),
      .WIDTH(TS_W)
  ) u_token_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(decode_session),
      .rdata(ram_tat),
      .we   (write_valid && write_ram),
      .waddr(write_session),
      .wdata(write_tat)
  );

  // ==========================================================================
  // Check stage
  // ==========================================================================

  // Newest copy of the token state
  always_comb begin
    if (check_window_write) begin
      check_tat = check_window_tat;
    end else if (check_hit) begin
      check_tat = write_tat;
    end else if (check_forwarded) begin
      check_tat = check_forward_tat;
    end else begin
      check_tat = ram_tat;
    end
  end

  assign follows_push = !check_window_write && push_valid && !push_window_read
      && (push_session == check_session);

  // Operands in ns. Only the low words of t + L - I and t + I and their
  // carries are formed here, straight off the entry RAM, and the push stage
  // picks each high word (t or t + 1) by its carry. The three terms are first reduced
  // to two in one carry-save step, with -I as its complement plus the
  // carry in. Above bit 31 the complement is all ones, so bit 32 of the
  // limit is the carry of the low word inverted unless t or L has bit 31
  // set. The limit is exact whenever L >= I, and the bucket refuses every
  // message otherwise.
  assign increment = {check_interval, THROTTLE_UNIT_LOG2'(0)};
  assign depth_ns = {check_depth, THROTTLE_UNIT_LOG2'(0)};
  assign limit_terms[0] = check_timestamp[HALF_W-1:0];
  assign limit_terms[1] = depth_ns;
  assign limit_terms[2] = ~HALF_W'(increment);
  assign limit_save = limit_terms[0] ^ limit_terms[1] ^ limit_terms[2];
  assign limit_carry = (limit_terms[0] & limit_terms[1]) | (limit_terms[0] & limit_terms[2])
      | (limit_terms[1] & limit_terms[2]);
  assign limit_word = prefix_sum(limit_save, {limit_carry[HALF_W-2:0], 1'b0}, 1'b1);
  assign limit_low = {limit_word[HALF_W] ^ !limit_carry[HALF_W-1], limit_word[HALF_W-1:0]};
  assign fresh_low = prefix_sum(check_timestamp[HALF_W-1:0], HALF_W'(increment), 1'b0);

  always_ff @(posedge valid_clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else if (push_valid || check_valid) begin
      push_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      push_window_write <= check_window_write;
      push_window_read  <= check_window_read;
      push_session      <= check_session;
      push_tat          <= check_tat;
      push_hit          <= follows_push;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid && !check_window_write && !check_window_read) begin
      push_throttled      <= check_interval != '0;
      push_fits           <= check_depth >= DEPTH_W'(check_interval);
      push_interval       <= check_interval;
      push_limit_low      <= limit_low[HALF_W:0];
      push_fresh_low      <= fresh_low;
      push_timestamp      <= check_timestamp;
      push_timestamp_next <= {1'b0, check_timestamp[TS_W-1:HALF_W]} + 1'b1;
      push_timestamp_last <= prefix_sum(check_timestamp[TS_W-1:HALF_W], '1, 1'b0) [HALF_W-1:0];
    end
  end

  // ==========================================================================
  // Push stage
  // ==========================================================================

  // Bucket check and new state. Back-to-back messages of a session form a
  // one-cycle loop, which is cut here by leaving the new state unselected.
  // The write-back stage holds the three candidates of the last state (kept,
  // spent and fresh) with the pick that chooses among them. Each candidate
  // is checked and its low word summed on its own, and the pick then
  // selects one pair of flags and one sum, so the loop runs from the pick
  // through one flag select to the next pick. The spent candidate leaves
  // the carry of its sum into the upper word pending, to be settled in the
  // write-back stage, so no stage holds a 64-bit carry chain. Every sum
  // starts from a settled state, so at most one carry is ever pending.
  assign push_increment = {push_interval, THROTTLE_UNIT_LOG2'(0)};
  assign kept = '{high: write_keep[TS_W-1:HALF_W], carry: 1'b0, low: write_keep[HALF_W-1:0]};
  assign held = '{high: push_tat[TS_W-1:HALF_W], carry: 1'b0, low: push_tat[HALF_W-1:0]};
  assign fresh_high = push_fresh_low[HALF_W] ? push_timestamp_next[HALF_W-1:0]
      : push_timestamp[TS_W-1:HALF_W];
  assign fresh = {fresh_high, push_fresh_low[HALF_W-1:0]};
  assign renewed = '{
          high: write_fresh[TS_W-1:HALF_W],
          carry: 1'b0,
          low: write_fresh[HALF_W-1:0]
      };

  assign check_keep = bucket_check(
      kept, push_timestamp, push_timestamp_next, push_timestamp_last, push_limit_low
  );
  assign check_spent = bucket_check(
      write_spent, push_timestamp, push_timestamp_next, push_timestamp_last, push_limit_low
  );
  assign check_fresh = bucket_check(
      renewed, push_timestamp, push_timestamp_next, push_timestamp_last, push_limit_low
  );
  assign check_held = bucket_check(
      held, push_timestamp, push_timestamp_next, push_timestamp_last, push_limit_low
  );

  assign sum_keep = prefix_sum(kept.low, HALF_W'(push_increment), 1'b0);
  assign sum_spent = prefix_sum(write_spent.low, HALF_W'(push_increment), 1'b0);
  assign sum_fresh = prefix_sum(renewed.low, HALF_W'(push_increment), 1'b0);
  assign sum_held = prefix_sum(held.low, HALF_W'(push_increment), 1'b0);

  always_comb begin
    case (write_pick)
      PICK_SPENT: begin
        check_forward = check_spent;
        sum_forward   = sum_spent;
      end
      PICK_FRESH: begin
        check_forward = check_fresh;
        sum_forward   = sum_fresh;
      end
      default: begin
        check_forward = check_keep;
        sum_forward   = sum_keep;
      end
    endcase
  end

  assign forward = push_hit && !push_window_write;
  assign check_state = forward ? check_forward : check_held;
  assign push_settled = forward ? write_tat : push_tat;
  assign push_sum = forward ? sum_forward : sum_held;
  assign push_spent = '{
          high: push_settled[TS_W-1:HALF_W],
          carry: push_sum[HALF_W],
          low: push_sum[HALF_W-1:0]
      };

  // A forced take repeats a token that was taken on the primary, so it
  // skips the bucket check and moves the state exactly as a take does
  assign push_message = push_valid && !push_window_write && !push_window_read;
  assign gate = push_message && push_pass && push_throttled;
  assign take = gate && ((push_fits && check_state.in_limit) || push_force);
  assign push_reject = gate && !push_force && !(push_fits && check_state.in_limit);
  assign pick = !take ? PICK_KEEP : check_state.after ? PICK_SPENT : PICK_FRESH;

  assign window_read_done = push_valid && push_window_read;
  assign window_read_tat = push_hit ? write_tat : push_tat;

  // ==========================================================================
  // Write-back stage
  // ==========================================================================

  always_ff @(posedge valid_clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else if (write_valid || push_valid) begin
      write_valid <= push_valid && !push_window_read;
    end
  end

  // The candidates are loaded whatever the pick, so their select comes
  // after the register
  always_ff @(posedge write_clk) begin
    if (write_load) begin
      write_ram     <= push_window_write || take;
      write_session <= push_session;
      write_pick    <= pick;
      write_keep    <= push_settled;
      write_spent   <= push_spent;
      write_fresh   <= fresh;
    end
  end

  // The RAM, the forwarding paths and the window read take the settled
  // state. The spent candidate is settled before the select.
  always_comb begin
    case (write_pick)
      PICK_SPENT: write_tat = bucket_settle(write_spent);
      PICK_FRESH: write_tat = write_fresh;
      default:    write_tat = write_keep;
    endcase
  end

endmodule
