// ============================================================================
// hsm_mirror_digest_compare.sv : own and received digest queues and compare
// ============================================================================

module hsm_mirror_digest_compare
  import hsm_pkg::*;
#(
    parameter int OWN_DEPTH      = 6,
    parameter int RECEIVED_DEPTH = 4
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 own_push,
    output logic                                 own_room,
    input  mir_digest_t                          own,
    input  logic                                 received_valid,
    output logic                                 received_ready,
    // Mirror in checks a received digest's interval order, and the last
    // sequence number follows from the boundaries, so it is not compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  mir_digest_t                          received,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 base_load,
    input  logic        [             SEQ_W-1:0] base,
    input  logic                                 failover,
    output logic                                 busy,
    output logic                                 compared,
    output logic                                 dropped,
    output logic        [                   1:0] mismatch,
    output logic        [MIR_INTERVAL_NUM_W-1:0] fail_interval,
    output logic        [             SEQ_W-1:0] fail_first,
    output logic        [             SEQ_W-1:0] fail_last,
    output logic                                 compared_any,
    output logic        [MIR_INTERVAL_NUM_W-1:0] last_compared
);

  // Received digests keep what the compare reads
  typedef struct packed {
    logic [CRC_W-1:0]              md_crc;
    logic [CRC_W-1:0]              rpt_crc;
    logic [MIR_BEATS_W-1:0]        md_beats;
    logic [MIR_BEATS_W-1:0]        rpt_beats;
    logic [MIR_INTERVAL_NUM_W-1:0] interval;
  } received_t;

  localparam int RECEIVED_W = $bits(received_t);

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic        own_valid;
  logic        own_pop;
  mir_digest_t own_head;
  logic        received_in_ready;
  logic        received_head_valid;
  logic        received_pop;
  received_t   received_in;
  received_t   received_head;
  logic        dropping;
  logic        compare;

  assign received_in.md_crc    = received.md_crc;
  assign received_in.rpt_crc   = received.rpt_crc;
  assign received_in.md_beats  = received.md_beats;
  assign received_in.rpt_beats = received.rpt_beats;
  assign received_in.interval  = received.interval;

  /* verilator lint_off PINCONNECTEMPTY */
  hsm_fifo_flop #(
      .WIDTH($bits(mir_digest_t)),
      .DEPTH(OWN_DEPTH)
  ) u_own_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (own_push),
      .in_ready (own_room),
      .in_data  (own),
      .out_valid(own_valid),
      .out_ready(own_pop),
      .out_data (own_head),
      .count    ()
  );

  hsm_fifo_flop #(
      .WIDTH(RECEIVED_W),
      .DEPTH(RECEIVED_DEPTH)
  ) u_received_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (received_valid && !dropping),
      .in_ready (received_in_ready),
      .in_data  (received_in),
      .out_valid(received_head_valid),
      .out_ready(received_pop),
      .out_data (received_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign received_ready = rst_n && received_in_ready && !dropping;

  // ==========================================================================
  // Compare and failover drop
  // ==========================================================================

  // After a failover the queues drain one entry a cycle, and each own
  // digest left without a partner counts as dropped
  assign compare        = own_valid && received_head_valid && !dropping;
  assign own_pop        = compare || (dropping && own_valid);
  assign received_pop   = compare || (dropping && received_head_valid);
  assign busy           = dropping;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropping <= 1'b0;
    end else if (failover) begin
      dropping <= 1'b1;
    end else if (dropping && !own_valid && !received_head_valid) begin
      dropping <= 1'b0;
    end
  end

  logic [1:0] differs;

  assign differs[0] = (own_head.rpt_crc != received_head.rpt_crc) ||
      (own_head.rpt_beats != received_head.rpt_beats);
  assign differs[1] = (own_head.md_crc != received_head.md_crc) ||
      (own_head.md_beats != received_head.md_beats);

  // ==========================================================================
  // Status
  // ==========================================================================

  // First sequence number of the next interval to compare: the base at the
  // first finished message, then one past each compared interval
  logic [SEQ_W-1:0] next_first;

  always_ff @(posedge clk) begin
    if (compare) begin
      next_first <= own_head.last_seq + 1'b1;
    end else if (base_load) begin
      next_first <= base;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mismatch      <= '0;
      compared_any  <= 1'b0;
      fail_interval <= '0;
      fail_first    <= '0;
      fail_last     <= '0;
      last_compared <= '0;
    end else if (compare) begin
      mismatch      <= mismatch | differs;
      compared_any  <= 1'b1;
      last_compared <= own_head.interval;
      if ((mismatch == '0) && (differs != '0)) begin
        fail_interval <= own_head.interval;
        fail_first    <= next_first;
        fail_last     <= own_head.last_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compared <= 1'b0;
      dropped  <= 1'b0;
    end else begin
      if (compared || compare) begin
        compared <= compare;
      end
      if (dropped || (dropping && own_valid)) begin
        dropped <= dropping && own_valid;
      end
    end
  end

endmodule
