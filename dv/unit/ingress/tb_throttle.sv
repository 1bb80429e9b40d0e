// ============================================================================
// tb_throttle.sv : token bucket loop of the ingress throttle
// ============================================================================

module tb_throttle;

  import hsm_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int POOL = 3;
  localparam logic [63:0] WORD = 64'h1_0000_0000;

  int unsigned                       operations = 100000;
  int                                region = 0;
  int                                force_pct = 0;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                              clk;
  logic                              rst_n;
  logic                              decode_message;
  logic        [LOCAL_SESSION_W-1:0] message_session;
  logic                              decode_window;
  logic                              window_write;
  logic                              window_offer;
  logic        [LOCAL_SESSION_W-1:0] window_session;
  logic        [           TS_W-1:0] window_tat;
  logic        [           TS_W-1:0] check_timestamp;
  logic        [     INTERVAL_W-1:0] check_interval;
  logic        [        DEPTH_W-1:0] check_depth;
  logic                              push_pass;
  logic                              push_force;
  logic                              push_reject;
  logic                              window_read_done;
  logic        [           TS_W-1:0] window_read_tat;

  initial clk = 1'b0;
  always #5 clk = !clk;

  hsm_ingress_throttle u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .decode_message  (decode_message),
      .message_session (message_session),
      .decode_window   (decode_window),
      .window_write    (window_write),
      .window_offer    (window_offer),
      .window_session  (window_session),
      .window_tat      (window_tat),
      .check_timestamp (check_timestamp),
      .check_interval  (check_interval),
      .check_depth     (check_depth),
      .push_pass       (push_pass),
      .push_force      (push_force),
      .push_reject     (push_reject),
      .window_read_done(window_read_done),
      .window_read_tat (window_read_tat)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef enum {
    OP_IDLE,
    OP_MESSAGE,
    OP_WRITE,
    OP_READ
  } kind_t;

  typedef struct {
    kind_t                 kind;
    int                    session;
    logic [TS_W-1:0]       timestamp;
    logic [INTERVAL_W-1:0] interval;
    logic [DEPTH_W-1:0]    depth;
    logic                  pass;
    logic                  forced;
    logic [TS_W-1:0]       tat;
    logic                  reject;
  } op_t;

  logic        [      TS_W-1:0] model_tat        [POOL];
  logic        [INTERVAL_W-1:0] model_interval   [POOL];
  logic        [   DEPTH_W-1:0] model_depth      [POOL];
  logic        [      TS_W-1:0] now;

  int unsigned                  errors = 0;
  int unsigned                  taken = 0;
  int unsigned                  refused = 0;
  int unsigned                  chained = 0;
  int unsigned                  carries = 0;
  int unsigned                  reads = 0;
  int unsigned                  forced_takes = 0;
  int unsigned                  forced_over = 0;

  // Exact bucket rule, in signed words wide enough for every sum
  function automatic logic bucket_take(int session, logic [TS_W-1:0] timestamp);
    logic signed [    71:0] tat;
    logic signed [    71:0] stamp;
    logic signed [    71:0] spacing;
    logic signed [    71:0] limit;
    logic signed [    71:0] debt;
    logic        [TS_W-1:0] next;
    tat = 72'(model_tat[session]);
    stamp = 72'(timestamp);
    spacing = 72'(model_interval[session]) * 72'sd16;
    limit = 72'(model_depth[session]) * 72'sd16;
    debt = tat - stamp;
    if (debt < 0) debt = 0;
    if (debt + spacing > limit) return 1'b0;
    next = 64'(((tat > stamp) ? tat : stamp) + spacing);
    if (next[TS_W-1:32] != model_tat[session][TS_W-1:32]) carries++;
    model_tat[session] = next;
    return 1'b1;
  endfunction

  // A forced take moves the state as a take does, with no bucket check
  function automatic void bucket_force(int session, logic [TS_W-1:0] timestamp);
    logic signed [71:0] tat;
    logic signed [71:0] stamp;
    logic signed [71:0] spacing;
    logic signed [71:0] limit;
    logic signed [71:0] debt;
    tat = 72'(model_tat[session]);
    stamp = 72'(timestamp);
    spacing = 72'(model_interval[session]) * 72'sd16;
    limit = 72'(model_depth[session]) * 72'sd16;
    debt = tat - stamp;
    if (debt < 0) debt = 0;
    if (debt + spacing > limit) forced_over++;
    model_tat[session] = 64'(((tat > stamp) ? tat : stamp) + spacing);
    forced_takes++;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Time just below a boundary of the low word: any, the top of the range,
  // where time and state wrap to zero, or the first
  function automatic logic [TS_W-1:0] start_time();
    case (region)
      1: return 64'hffff_ffff_ffff_ffff - 64'($urandom_range(1 << 26));
      2: return WORD - 64'($urandom_range(1 << 16));
      default: return {8'd0, 24'($urandom), 32'd0} - 64'($urandom_range(1 << 24));
    endcase
  endfunction

  // Intervals of 16 ns up to 16 ms, buckets of up to 300 tokens, now and then
  // one shallower than one token or of any depth. Near the first boundary
  // the intervals are short, so that time stays there.
  function automatic void new_entry(int session);
    int unsigned burst;
    int unsigned r;
    r = $urandom_range(99);
    if ((r < 40) || (region == 2)) model_interval[session] = INTERVAL_W'($urandom_range(64, 1));
    else if (r < 75) model_interval[session] = INTERVAL_W'($urandom_range((1 << 20) - 1, 1 << 19));
    else model_interval[session] = INTERVAL_W'($urandom_range((1 << 20) - 1, 1));
    burst = $urandom_range(300, 1);
    r = $urandom_range(99);
    if (r < 80) begin
      model_depth[session] = DEPTH_W'(64'(model_interval[session]) * 64'(burst) > 64'((1 << 28) - 1)
          ? (1 << 28) - 1 : model_interval[session] * burst);
    end else if (r < 90) begin
      model_depth[session] = DEPTH_W'(model_interval[session]) - DEPTH_W'($urandom_range(1));
    end else begin
      model_depth[session] = DEPTH_W'($urandom);
    end
    if (chance(5)) model_interval[session] = '0;
  endfunction

  // A state near the time, near a boundary of the low word or at the top
  function automatic logic [TS_W-1:0] new_tat();
    int unsigned r;
    r = $urandom_range(99);
    if (r < 50) return now + 64'($urandom_range(1 << 24)) - 64'(1 << 23);
    if (r < 80)
      return {now[TS_W-1:32] + 32'($urandom_range(1)), 32'd0} - 64'($urandom_range(1 << 12));
    if (r < 90) return 64'hffff_ffff_ffff_ffff - 64'($urandom_range(1 << 12));
    return {$urandom, $urandom};
  endfunction

  // Time moves by nothing, by about one interval, by about a bucket, or
  // across a boundary of the low word
  function automatic void advance(int session);
    int unsigned r;
    logic [63:0] spacing;
    spacing = 64'(model_interval[session]) * 64'd16;
    r = $urandom_range(99);
    if (r < 35) return;
    if (r < 75) now = now + 64'($urandom_range(int'(spacing[31:0] | 32'd1)));
    else if (r < 90) now = now + 64'($urandom_range(int'(spacing[31:0] | 32'd1))) * 64'd4;
    else if (r < 97) now = now + 64'($urandom_range(1 << 20));
    else now = {now[TS_W-1:32] + 32'd1, 32'd0} - 64'($urandom_range(1 << 10));
    // Near the first boundary time falls back below it, so that states
    // past the boundary meet timestamps before it again and again. The
    // bucket rule holds for any order of timestamps.
    if ((region == 2) && (now[TS_W-1:32] != '0)) now = WORD - 64'($urandom_range(1 << 14));
  endfunction

  function automatic op_t idle_op();
    op_t op;
    op.kind      = OP_IDLE;
    op.session   = 0;
    op.timestamp = '0;
    op.interval  = '0;
    op.depth     = '0;
    op.pass      = 1'b0;
    op.forced    = 1'b0;
    op.tat       = '0;
    op.reject    = 1'b0;
    return op;
  endfunction

  function automatic op_t next_op(int last_session);
    op_t op;
    int unsigned r;
    op = idle_op();
    op.kind = OP_MESSAGE;
    r = $urandom_range(99);
    if (r < 6) op.kind = OP_IDLE;
    else if (r < 9) op.kind = OP_WRITE;
    else if (r < 12) op.kind = OP_READ;
    op.session = chance(75) ? last_session : $urandom_range(POOL - 1);
    case (op.kind)
      OP_MESSAGE: begin
        op.pass = chance(90);
        if (op.pass) begin
          advance(op.session);
          op.timestamp = now;
        end else begin
          op.timestamp = {$urandom, $urandom};
        end
        op.interval = model_interval[op.session];
        op.depth = model_depth[op.session];
        op.reject = 1'b0;
        if (op.pass && (force_pct != 0)) op.forced = chance(force_pct);
        if (op.forced) begin
          if (op.interval != '0) bucket_force(op.session, op.timestamp);
        end else if (op.pass && (op.interval != '0)) begin
          op.reject = !bucket_take(op.session, op.timestamp);
          if (op.reject) refused++;
          else taken++;
        end
      end
      OP_WRITE: begin
        if (chance(50)) new_entry(op.session);
        model_tat[op.session] = new_tat();
        op.tat = model_tat[op.session];
      end
      OP_READ: begin
        op.tat = model_tat[op.session];
      end
      default: ;
    endcase
    return op;
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================

  // Each operation is driven into decode, then check, then push, one
  // stage a cycle, with its expectation checked in the push cycle
  op_t decode_op;
  op_t check_op;
  op_t push_op;

  task automatic drive();
    decode_message  = decode_op.kind == OP_MESSAGE;
    message_session = LOCAL_SESSION_W'(decode_op.session);
    decode_window   = (decode_op.kind == OP_WRITE) || (decode_op.kind == OP_READ);
    window_write    = decode_op.kind == OP_WRITE;
    window_offer    = decode_op.kind == OP_WRITE;
    window_session  = LOCAL_SESSION_W'(decode_op.session);
    window_tat      = decode_op.kind == OP_WRITE ? decode_op.tat : {$urandom, $urandom};
    if (decode_op.kind != OP_MESSAGE) message_session = LOCAL_SESSION_W'($urandom);
    check_timestamp = check_op.timestamp;
    check_interval  = check_op.interval;
    check_depth     = check_op.depth;
    if (check_op.kind != OP_MESSAGE) begin
      check_timestamp = {$urandom, $urandom};
      check_interval  = INTERVAL_W'($urandom);
      check_depth     = DEPTH_W'($urandom);
    end
    push_pass  = push_op.kind == OP_MESSAGE ? push_op.pass : 1'(($urandom));
    push_force = push_op.forced;
    if ((push_op.kind != OP_MESSAGE) && (force_pct != 0)) push_force = 1'($urandom);
  endtask

  task automatic check_push(int index);
    if (push_op.kind == OP_MESSAGE) begin
      if (push_reject !== push_op.reject) begin
        errors++;
        $error("operation %0d: session %0d reject %b, expected %b", index, push_op.session,
               push_reject, push_op.reject);
      end
    end else if (push_reject !== 1'b0) begin
      errors++;
      $error("operation %0d: reject outside a message", index);
    end
    if (window_read_done !== (push_op.kind == OP_READ)) begin
      errors++;
      $error("operation %0d: window read done %b", index, window_read_done);
    end else if (push_op.kind == OP_READ) begin
      reads++;
      if (window_read_tat !== push_op.tat) begin
        errors++;
        $error("operation %0d: session %0d read %h, expected %h", index, push_op.session,
               window_read_tat, push_op.tat);
      end
    end
  endtask

  initial begin
    int last_session;
    void'($value$plusargs("operations=%d", operations));
    void'($value$plusargs("region=%d", region));
    void'($value$plusargs("force=%d", force_pct));
    now = start_time();
    decode_op = idle_op();
    check_op = idle_op();
    push_op = idle_op();
    rst_n = 1'b0;
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every session is written before its first message
    for (int s = 0; s < POOL; s++) begin
      new_entry(s);
      model_tat[s] = new_tat();
    end
    last_session = 0;

    for (int i = 0; i < int'(operations) + 2 + POOL; i++) begin
      push_op  = check_op;
      check_op = decode_op;
      if (i < POOL) begin
        decode_op = idle_op();
        decode_op.kind = OP_WRITE;
        decode_op.session = i;
        decode_op.tat = model_tat[i];
      end else if (i < int'(operations) + POOL) begin
        decode_op = next_op(last_session);
        last_session = decode_op.session;
      end else begin
        decode_op = idle_op();
      end
      if ((push_op.kind == OP_MESSAGE) && (check_op.kind == OP_MESSAGE)
          && (push_op.session == check_op.session)) begin
        chained++;
      end
      drive();
      #1;
      check_push(i - 2);
      @(negedge clk);
    end

    $display(
        "tb_throttle: %0d operations, %0d tokens taken, %0d refused, %0d chained, %0d carries, %0d reads",
        operations, taken, refused, chained, carries, reads);
    if ((taken == 0) || (refused == 0) || (carries == 0) || (reads == 0)) begin
      errors++;
      $error("stimulus missed a case");
    end
    if ((force_pct != 0) && (forced_over == 0)) begin
      errors++;
      $error("no forced take past the bucket limit");
    end
    if (force_pct != 0) begin
      $display("tb_throttle: %0d forced takes, %0d past the limit", forced_takes, forced_over);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
