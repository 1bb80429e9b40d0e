// ============================================================================
// hsm_journal_bursts.sv : journal burst table and AXI write channels
// ============================================================================

module hsm_journal_bursts
  import hsm_pkg::*;
#(
    parameter int GROUP_W     = $clog2(JRN_BURST_BEATS),
    parameter int LEN_W       = GROUP_W + 1,
    parameter int BUFFER_W    = $clog2(JRN_BUFFER_BEATS),
    parameter int PAGE_ADDR_W = AXI_ADDR_W - $clog2(JRN_PAGE_BYTES),
    parameter int FAILED_W    = 4
) (
    input logic clk,
    input logic rst_n,

    // Formation and commit
    input  logic                   form,
    input  logic [PAGE_ADDR_W-1:0] form_page,
    input  logic [   BUFFER_W-1:0] form_start,
    input  logic [      LEN_W-1:0] form_len,
    output logic                   table_full,
    output logic                   commit,
    output logic [      LEN_W-1:0] commit_len,

    // Record buffer read
    output logic                read_fire,
    output logic [BUFFER_W-1:0] read_addr,
    input  logic [   MSG_W-1:0] read_data,

    hsm_axi_wr_if.manager axi,

    // Status
    input  logic                retry,
    output logic [   SEQ_W-1:0] committed,
    output logic                error,
    output logic [FAILED_W-1:0] failed
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int ENTRIES = JRN_MAX_BURSTS;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int RECORD_W = $clog2(JRN_RECORD_BYTES);
  localparam int HALF_W = SEQ_W / 2;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [ENTRY_W:0] TABLE_FULL = (ENTRY_W + 1)'(ENTRIES);

  typedef enum logic [2:0] {
    ENTRY_EMPTY  = 3'd0,
    ENTRY_FORMED = 3'd1,
    ENTRY_SENT   = 3'd2,
    ENTRY_OKAY   = 3'd3,
    ENTRY_FAILED = 3'd4,
    ENTRY_RETRY  = 3'd5
  } entry_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Burst table
  entry_state_e                   entry_state         [ENTRIES];
  logic         [    ENTRIES-1:0] entry_failed;
  logic         [    ENTRIES-1:0] failed_next;
  logic         [PAGE_ADDR_W-1:0] entry_page          [ENTRIES];
  logic         [   BUFFER_W-1:0] entry_start         [ENTRIES];
  logic         [    GROUP_W-1:0] entry_last          [ENTRIES];
  logic         [    ENTRY_W-1:0] head;
  logic         [    ENTRY_W-1:0] tail;
  logic         [    ENTRY_W-1:0] send;
  logic         [      ENTRY_W:0] entry_count;
  logic         [      LEN_W-1:0] commit_sum;
  logic                           commit_wrap;
  logic                           committed_carry;
  logic         [     HALF_W-1:0] committed_high_next;

  // Address channel
  logic         [    ENTRIES-1:0] retry_mask;
  logic         [    ENTRIES-1:0] retry_rotated;
  logic         [    ENTRY_W-1:0] retry_step;
  logic                           retry_any;
  logic                           new_ready;
  logic                           candidate_valid;
  logic         [    ENTRY_W-1:0] candidate;
  logic                           aw_load;
  logic                           awvalid_q;
  logic         [ AXI_ADDR_W-1:0] awaddr_q;
  logic         [    GROUP_W-1:0] awlen_q;

  // Issue order, shared by data and response channels
  logic         [    ENTRY_W-1:0] order_entry         [ENTRIES];
  logic         [   BUFFER_W-1:0] order_start         [ENTRIES];
  logic         [    GROUP_W-1:0] order_last          [ENTRIES];
  logic         [      ENTRY_W:0] order_push;
  logic         [      ENTRY_W:0] order_data;
  logic         [      ENTRY_W:0] order_resp;

  // Data channel
  logic                           data_ready;
  logic         [    ENTRY_W-1:0] data_slot;
  logic         [    GROUP_W-1:0] data_beat;
  logic                           read_last;
  logic         [    GROUP_W-1:0] read_offset;
  logic                           staged;
  logic                           staged_last;
  logic                           w_move;
  logic                           wvalid_q;
  logic                           wlast_q;
  logic         [ AXI_DATA_W-1:0] wdata_q;

  // Response channel
  logic                           b_fire;
  logic                           b_okay;
  logic         [    ENTRY_W-1:0] b_entry;
  logic                           response_clk;

  // ==========================================================================
  // Burst table
  // ==========================================================================

  assign commit = entry_state[head] == ENTRY_OKAY;
  assign commit_len = LEN_W'(entry_last[head]) + 1'b1;
  assign commit_sum = LEN_W'(committed[GROUP_W-1:0]) + commit_len;
  assign error = |entry_failed;
  assign table_full = entry_count == TABLE_FULL;

  assign b_fire = axi.bvalid && axi.bready;
  assign b_okay = !axi.bresp[1];
  assign b_entry = order_entry[order_resp[ENTRY_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head        <= '0;
      tail        <= '0;
      entry_count <= '0;
    end else begin
      if (form) begin
        tail <= tail + 1'b1;
      end
      if (commit) begin
        head <= head + 1'b1;
      end
      if (form != commit) begin
        entry_count <= form ? entry_count + 1'b1 : entry_count - 1'b1;
      end
    end
  end

  // Each event names an entry in a different state, so at most one of them
  // touches an entry in one cycle.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry

    localparam logic [ENTRY_W-1:0] INDEX = ENTRY_W'(e);

    logic formed_here;
    logic sent_here;
    logic answered_here;
    logic committed_here;
    logic retried_here;

    assign formed_here    = form && (tail == INDEX);
    assign sent_here      = aw_load && (candidate == INDEX);
    assign answered_here  = b_fire && (b_entry == INDEX);
    assign committed_here = commit && (head == INDEX);
    assign retried_here   = retry && (entry_state[e] == ENTRY_FAILED);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_state[e] <= ENTRY_EMPTY;
      end else begin
        if (formed_here) begin
          entry_state[e] <= ENTRY_FORMED;
        end else if (sent_here) begin
          entry_state[e] <= ENTRY_SENT;
        end else if (answered_here) begin
          entry_state[e] <= b_okay ? ENTRY_OKAY : ENTRY_FAILED;
        end else if (committed_here) begin
          entry_state[e] <= ENTRY_EMPTY;
        end else if (retried_here) begin
          entry_state[e] <= ENTRY_RETRY;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (formed_here) begin
        entry_page[e]  <= form_page;
        entry_start[e] <= form_start;
        entry_last[e]  <= GROUP_W'(form_len - 1'b1);
      end
    end

  end

  // Failed marks and the response pointer move on every response. The mark
  // word loads as a whole, so its flops share one clock gate. Synthesis
  // splits the word into one enable a mark and leaves those without a
  // gate, so the gate is placed here, open in reset.
  always_comb begin
    failed_next          = entry_failed;
    failed_next[b_entry] = !b_okay;
  end

  hsm_clock_gate u_response_gate (
      .clk      (clk),
      .enable   (b_fire || !rst_n),
      .gated_clk(response_clk)
  );

  always_ff @(posedge response_clk) begin
    if (!rst_n) begin
      entry_failed <= '0;
      order_resp   <= '0;
    end else if (b_fire) begin
      entry_failed <= failed_next;
      order_resp   <= order_resp + 1'b1;
    end
  end

  // Committed pointer, high half precomputed as for the formed pointer
  assign commit_wrap = commit_sum[GROUP_W] && (&committed[HALF_W-1:GROUP_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed <= '0;
    end else if (commit) begin
      if (commit_wrap) begin
        committed <= {committed_high_next, {HALF_W{1'b0}}};
      end else if (commit_sum[GROUP_W]) begin
        committed[HALF_W-1:0] <= {committed[HALF_W-1:GROUP_W] + 1'b1, {GROUP_W{1'b0}}};
      end else begin
        committed[GROUP_W-1:0] <= commit_sum[GROUP_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_carry <= 1'b0;
    end else if (committed_carry || (commit && commit_wrap)) begin
      committed_carry <= commit && commit_wrap;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_high_next <= HALF_W'(1);
    end else if (committed_carry) begin
      committed_high_next <= committed[SEQ_W-1:HALF_W] + 1'b1;
    end
  end

  always_comb begin
    failed = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      failed = failed + FAILED_W'(entry_failed[e]);
    end
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // Retried bursts go first, oldest first from the head. A burst never sent
  // waits while any entry is marked failed.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      retry_mask[e] = entry_state[e] == ENTRY_RETRY;
    end
    retry_rotated = (retry_mask >> head) | (retry_mask << (ENTRIES - int'(head)));
    retry_step = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (retry_rotated[e]) begin
        retry_step = ENTRY_W'(unsigned'(e));
      end
    end
  end

  assign retry_any = |retry_mask;
  assign new_ready = (entry_state[send] == ENTRY_FORMED) && !error;
  assign candidate_valid = retry_any || new_ready;
  assign candidate = retry_any ? head + retry_step : send;
  assign aw_load = candidate_valid && (!awvalid_q || axi.awready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (aw_load || axi.awready) begin
      awvalid_q <= aw_load;
    end
  end

  // The send and issue pointers load with the address, so the narrow
  // pointers share the clock gate of the wide address register. Alone they
  // become toggle flops with no gate.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaddr_q   <= '0;
      awlen_q    <= '0;
      send       <= '0;
      order_push <= '0;
    end else if (aw_load) begin
      awaddr_q   <= {entry_page[candidate], entry_start[candidate], {RECORD_W{1'b0}}};
      awlen_q    <= entry_last[candidate];
      send       <= send + ENTRY_W'(!retry_any);
      order_push <= order_push + 1'b1;
    end
  end

  assign axi.awid    = '0;
  assign axi.awaddr  = awaddr_q;
  assign axi.awlen   = 8'(awlen_q);
  assign axi.awsize  = 3'(RECORD_W);
  assign axi.awburst = BURST_INCR;
  assign axi.awvalid = awvalid_q && rst_n;

  // ==========================================================================
  // Issue order
  // ==========================================================================

  // One slot per burst from its address load to its response. The data
  // channel starts a burst only after its address has been loaded, so W
  // never leads AW.
  always_ff @(posedge clk) begin
    if (aw_load) begin
      order_entry[order_push[ENTRY_W-1:0]] <= candidate;
      order_start[order_push[ENTRY_W-1:0]] <= entry_start[candidate];
      order_last[order_push[ENTRY_W-1:0]]  <= entry_last[candidate];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_data <= '0;
    end else if (read_fire && read_last) begin
      order_data <= order_data + 1'b1;
    end
  end

  // ==========================================================================
  // Data channel
  // ==========================================================================

  // The RAM output holds a fetched beat until the output register takes it,
  // so beats stream back to back.
  assign data_ready = order_data != order_push;
  assign data_slot = order_data[ENTRY_W-1:0];
  assign read_last = data_beat == order_last[data_slot];
  assign read_offset = order_start[data_slot][GROUP_W-1:0] + data_beat;
  assign read_addr = {order_start[data_slot][BUFFER_W-1:GROUP_W], read_offset};

  assign w_move = staged && (!wvalid_q || axi.wready);
  assign read_fire = data_ready && (!staged || w_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_beat <= '0;
    end else if (read_fire) begin
      data_beat <= read_last ? '0 : data_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged <= 1'b0;
    end else if (read_fire || w_move) begin
      staged <= read_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      staged_last <= read_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wvalid_q <= 1'b0;
    end else if (w_move || axi.wready) begin
      wvalid_q <= w_move;
    end
  end

  always_ff @(posedge clk) begin
    if (w_move) begin
      wdata_q <= read_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wlast_q <= 1'b0;
    end else if (w_move) begin
      wlast_q <= staged_last;
    end
  end

  assign axi.wdata  = wdata_q;
  assign axi.wstrb  = '1;
  assign axi.wlast  = wlast_q;
  assign axi.wvalid = wvalid_q && rst_n;

  // ==========================================================================
  // Response channel
  // ==========================================================================

  assign axi.bready = rst_n;

endmodule
