// ============================================================================
// hsm_mirror_digest.sv : output digests, compare and QUIET gate
// ============================================================================

module hsm_mirror_digest
  import hsm_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           hsm_mirror_if.digest                      engine,
           hsm_mirror_digest_if.digest               link,
           hsm_axis_if.sink                          merger_report,
           hsm_axis_if.sink                          merger_md,
           hsm_axis_if.source                        report,
           hsm_axis_if.source                        md,
    output logic                       [2*SEQ_W-1:0] published_out,
    input  logic                       [2*SEQ_W-1:0] published_in,
           hsm_cfg_if.digest                         cfg,
           hsm_stat_if.digest                        stat
);

  localparam int SLOTS = 8;
  localparam int PTR_W = $clog2(SLOTS) + 1;
  localparam int SLOT_INDEX_W = $clog2(SLOTS);
  localparam int OWN_DEPTH = SLOTS + 2;
  localparam int RECEIVED_DEPTH = 4;
  localparam int CHANNELS = 2;
  localparam int RPT = 0;
  localparam int MD = 1;

  // ==========================================================================
  // Mode
  // ==========================================================================

  logic primary;
  logic standby;
  logic active;
  logic quiet;
  logic switched;
  logic clear;
  logic handover;

  assign primary  = cfg.mir_mode == MIR_PRIMARY;
  assign standby  = cfg.mir_mode == MIR_STANDBY;
  assign active   = primary || standby;
  assign quiet    = standby && cfg.mir_quiet;
  assign switched = cfg.mir_detach || cfg.mir_failover;

  // Detach and failover to OFF drop every interval. A failover to PRIMARY
  // keeps the channels and the boundary queue, because beats of records
  // taken as a standby can still leave, and each must land in the interval
  // of its sequence number. The open interval becomes the first of the new
  // primary, and the bounded ones close without a digest.
  assign clear    = cfg.mir_detach || (cfg.mir_failover && !primary);
  assign handover = cfg.mir_failover && primary;

  // ==========================================================================
  // Channel taps
  // ==========================================================================

  logic              in_valid [CHANNELS];
  logic [BEAT_W-1:0] in_data  [CHANNELS];
  logic              out_ready[CHANNELS];
  logic              allow    [CHANNELS];
  logic              leave    [CHANNELS];
  logic              crc_take [CHANNELS];
  logic [ SEQ_W-1:0] published[CHANNELS];

  assign in_valid[RPT]        = merger_report.tvalid;
  assign in_valid[MD]         = merger_md.tvalid;
  assign in_data[RPT]         = merger_report.tdata;
  assign in_data[MD]          = merger_md.tdata;
  assign out_ready[RPT]       = report.tready;
  assign out_ready[MD]        = md.tready;

  // The streams pass straight through, so no mode adds a cycle. Under QUIET
  // the port sees nothing and the beat is consumed when allowed.
  assign report.tdata         = merger_report.tdata;
  assign report.tlast         = merger_report.tlast;
  assign report.tvalid        = merger_report.tvalid && !quiet;
  assign merger_report.tready = quiet ? allow[RPT] : report.tready;
  assign md.tdata             = merger_md.tdata;
  assign md.tlast             = merger_md.tlast;
  assign md.tvalid            = merger_md.tvalid && !quiet;
  assign merger_md.tready     = quiet ? allow[MD] : md.tready;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_tap
    assign leave[c]    = in_valid[c] && (quiet ? allow[c] : out_ready[c]);
    assign crc_take[c] = leave[c] && active;

    hsm_count64 u_published (
        .clk  (clk),
        .rst_n(rst_n),
        .step (leave[c]),
        .value(published[c])
    );
  end

  assign published_out = {published[MD], published[RPT]};

  // ==========================================================================
  // QUIET gate
  // ==========================================================================

  // A beat's channel sequence number equals the channel's published count,
  // because both count the channel's beats since reset. So the gate compares
  // the count, whose next value is known a cycle ahead: both outcomes are
  // compared against the registered peer count and the beat of this cycle
  // picks one. The peer count passes two registers, the second holding it
  // and one less, so that neither compare follows an adder.
  logic [1:0] quiet_age;
  logic       quiet_settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_age <= '0;
    end else if (!quiet && (quiet_age != '0)) begin
      quiet_age <= '0;
    end else if (quiet && (quiet_age != 2'd3)) begin
      quiet_age <= quiet_age + 1'b1;
    end
  end

  assign quiet_settled = quiet && (quiet_age >= 2'd2);

  for (genvar c = 0; c < CHANNELS; c++) begin : g_quiet
    logic [SEQ_W-1:0] peer_in;
    logic [SEQ_W-1:0] peer;
    logic [SEQ_W-1:0] peer_less;
    logic             peer_any;
    logic             below_now;
    logic             below_next;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peer_in <= '0;
      end else if (quiet && (peer_in != published_in[c*SEQ_W+:SEQ_W])) begin
        peer_in <= published_in[c*SEQ_W+:SEQ_W];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peer      <= '0;
        peer_less <= '0;
        peer_any  <= 1'b0;
      end else if (quiet && (peer != peer_in)) begin
        peer      <= peer_in;
        peer_less <= peer_in - 1'b1;
        peer_any  <= peer_in != '0;
      end
    end

    assign below_now  = published[c] < peer;
    assign below_next = peer_any && (published[c] < peer_less);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        allow[c] <= 1'b0;
      end else if (quiet || allow[c]) begin
        allow[c] <= quiet_settled && (leave[c] ? below_next : below_now);
      end
    end
  end

  logic held;

  assign held = quiet && ((in_valid[RPT] && !allow[RPT]) || (in_valid[MD] && !allow[MD]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.mir_held <= 1'b0;
    end else if (cfg.mir_held != held) begin
      cfg.mir_held <= held;
    end
  end

  // ==========================================================================
  // Boundary queue
  // ==========================================================================

  // Kept in registers rather than the FIFO wrapper, because every channel
  // compares its beats against all slots at once
  logic [             SEQ_W-1:0] slot_last     [SLOTS];
  logic [MIR_INTERVAL_NUM_W-1:0] slot_interval [SLOTS];
  logic [             PTR_W-1:0] head;
  logic [             PTR_W-1:0] tail;
  logic [             PTR_W-1:0] bounded;
  logic [      SLOT_INDEX_W-1:0] head_slot;
  logic                          boundary_push;
  logic                          close;

  assign bounded             = tail - head;
  assign head_slot           = head[SLOT_INDEX_W-1:0];
  assign link.boundary_ready = rst_n && (bounded < PTR_W'(SLOTS));
  assign boundary_push       = link.boundary_valid && link.boundary_ready && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (boundary_push) begin
        tail <= tail + 1'b1;
      end
      if (close) begin
        head <= head + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (boundary_push && (tail[SLOT_INDEX_W-1:0] == SLOT_INDEX_W'(s))) begin
        slot_last[s]     <= link.boundary.last_seq;
        slot_interval[s] <= link.boundary.interval;
      end
    end
  end

  // ==========================================================================
  // Channel CRCs and counts
  // ==========================================================================

  logic                   close_ready[CHANNELS];
  logic [      CRC_W-1:0] head_crc   [CHANNELS];
  logic [MIR_BEATS_W-1:0] head_beats [CHANNELS];
  logic [      PTR_W-1:0] position   [CHANNELS];

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    hsm_mirror_digest_channel #(
        .SLOTS(SLOTS)
    ) u_channel (
        .clk        (clk),
        .rst_n      (rst_n),
        .take       (crc_take[c]),
        .beat       (in_data[c]),
        .slot_last  (slot_last),
        .head       (head),
        .tail       (tail),
        .close      (close),
        .clear      (clear),
        .close_ready(close_ready[c]),
        .head_crc   (head_crc[c]),
        .head_beats (head_beats[c]),
        .position   (position[c])
    );
  end

  // ==========================================================================
  // Interval close
  // ==========================================================================

  // Finished sequence numbers arrive in order, so the latest is the furthest.
  // The compare with the head boundary is registered and holds only for the
  // head it was made on, so it is dropped in the cycle the head closes.
  logic                    finished_seen;
  logic        [SEQ_W-1:0] finished_last;
  logic                    head_finished;
  logic                    destination_ready;
  logic                    held_valid;
  mir_digest_t             closed;
  logic                    own_room;
  logic                    compare_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_seen <= 1'b0;
    end else if (active && engine.finished_valid && !finished_seen) begin
      finished_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (active && engine.finished_valid) begin
      finished_last <= engine.finished_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_finished <= 1'b0;
    end else if (head_finished || (bounded != '0)) begin
      head_finished <= (bounded != '0) && !close && !clear && finished_seen &&
          !seq_before(finished_last, slot_last[head_slot]);
    end
  end

  // A closed interval that finds the held digest or the own queue busy
  // waits in its slot, and each channel keeps its result there, so the
  // channels never stop for a digest. The boundary queue fills instead.
  assign destination_ready = primary ? (!held_valid || link.own_ready) : (standby && own_room);
  assign close = head_finished && close_ready[RPT] && close_ready[MD] && destination_ready && !switched;

  // Intervals at the head that were bounded before a failover to PRIMARY.
  // They close before any interval of the new primary, so the held digest
  // is free while they do.
  logic [PTR_W-1:0] stale;
  logic             send;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stale <= '0;
    end else if (handover) begin
      stale <= bounded;
    end else if (close && (stale != '0)) begin
      stale <= stale - 1'b1;
    end
  end

  assign send = primary && (stale == '0);

  assign closed.md_crc = head_crc[MD];
  assign closed.rpt_crc = head_crc[RPT];
  assign closed.last_seq = slot_last[head_slot];
  assign closed.md_beats = head_beats[MD];
  assign closed.rpt_beats = head_beats[RPT];
  assign closed.interval = slot_interval[head_slot];

  // ==========================================================================
  // Held digest (PRIMARY)
  // ==========================================================================

  mir_digest_t held_digest;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held_valid <= 1'b0;
    end else if ((close && send) || (held_valid && link.own_ready)) begin
      held_valid <= close && send;
    end
  end

  always_ff @(posedge clk) begin
    if (close && send) begin
      held_digest <= closed;
    end
  end

  assign link.own_valid = held_valid;
  assign link.own       = held_digest;

  // ==========================================================================
  // Compare (STANDBY)
  // ==========================================================================

  logic compared;
  logic dropped;

  hsm_mirror_digest_compare #(
      .OWN_DEPTH     (OWN_DEPTH),
      .RECEIVED_DEPTH(RECEIVED_DEPTH)
  ) u_compare (
      .clk           (clk),
      .rst_n         (rst_n),
      .own_push      (close && standby),
      .own_room      (own_room),
      .own           (closed),
      .received_valid(link.received_valid),
      .received_ready(link.received_ready),
      .received      (link.received),
      .base_load     (active && engine.finished_valid && !finished_seen),
      .base          (engine.finished_seq),
      .failover      (cfg.mir_failover),
      .busy          (compare_busy),
      .compared      (compared),
      .dropped       (dropped),
      .mismatch      (cfg.mir_mismatch),
      .fail_interval (cfg.mir_fail_interval),
      .fail_first    (cfg.mir_fail_first),
      .fail_last     (cfg.mir_fail_last),
      .compared_any  (cfg.mir_compared_any),
      .last_compared (cfg.mir_last_compared)
  );

  // ==========================================================================
  // Status and counter strobes
  // ==========================================================================

  logic idle;

  assign idle = (bounded == '0) && !held_valid && !compare_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.digest_idle <= 1'b1;
    end else if (cfg.digest_idle != idle) begin
      cfg.digest_idle <= idle;
    end
  end

  // An interval bounded before a failover is not counted, as it gives no
  // digest to compare or drop
  logic interval_closed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_closed <= 1'b0;
    end else if (interval_closed || close) begin
      interval_closed <= close && (stale == '0);
    end
  end

  assign stat.mir_interval = interval_closed;
  assign stat.mir_compared = compared;
  assign stat.mir_dropped  = dropped;

endmodule
