// ============================================================================
// hsm_journal_chk.sv : AXI write rules and commit checks of the journal
// ============================================================================

module hsm_journal_chk
  import hsm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fire,
    input logic                  journal_ready,
    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  bresp_error,
    input logic                  bvalid,
    input logic                  bready,
    input logic [     SEQ_W-1:0] committed,
    input logic [           3:0] failed,
    input logic                  error,
    input logic                  aw_new,
    input logic                  form,
    input logic [           4:0] form_len,
    input logic [     SEQ_W-1:0] formed,
    input logic [           7:0] pending,
    input logic [           4:0] group_left,
    input logic                  group_full,
    input logic [     SEQ_W-1:0] consumer,
    input logic [     SEQ_W-1:0] ring_records
);

  localparam int BURSTS = JRN_MAX_BURSTS;
  localparam int SLOTS = JRN_BUFFER_BEATS;
  localparam int BUFFER_W = $clog2(SLOTS);
  localparam int QUEUE = 16;
  localparam int QUEUE_W = $clog2(QUEUE);
  localparam int RECORD_W = $clog2(JRN_RECORD_BYTES);

  localparam logic [2:0] RECORD_SIZE = 3'(RECORD_W);
  localparam logic [8:0] GROUP_BEATS = 9'(JRN_BURST_BEATS);
  localparam logic [4:0] MAX_OUTSTANDING = 5'(BURSTS);
  localparam logic [3:0] MAX_FAILED = 4'(BURSTS);
  localparam logic [SEQ_W-1:0] MAX_STEP = SEQ_W'(JRN_BURST_BEATS);

  // ==========================================================================
  // Checker state
  // ==========================================================================

  logic                aw_fire;
  logic                w_fire;
  logic                b_fire;
  logic [         4:0] outstanding;
  logic [         7:0] queue_len      [QUEUE];
  logic [BUFFER_W-1:0] queue_slot     [QUEUE];
  logic [   QUEUE_W:0] queue_push;
  logic [   QUEUE_W:0] queue_data;
  logic [   QUEUE_W:0] queue_resp;
  logic [         7:0] data_beat;
  logic [         7:0] data_len;
  logic [   SLOTS-1:0] written;
  logic [BUFFER_W-1:0] fire_slot;
  logic [   SEQ_W-1:0] committed_prev;
  logic [   SEQ_W-1:0] commit_step;
  logic                commit_covered;

  assign aw_fire  = awvalid && awready;
  assign w_fire   = wvalid && wready;
  assign b_fire   = bvalid && bready;

  // Length of the burst the data channel is in
  assign data_len = (queue_data != queue_push) ? queue_len[queue_data[QUEUE_W-1:0]] : awlen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      queue_push  <= '0;
      queue_data  <= '0;
      queue_resp  <= '0;
      data_beat   <= '0;
    end else begin
      outstanding <= outstanding + 5'(aw_fire) - 5'(b_fire);
      if (aw_fire) begin
        queue_len[queue_push[QUEUE_W-1:0]]  <= awlen;
        queue_slot[queue_push[QUEUE_W-1:0]] <= awaddr[RECORD_W+:BUFFER_W];
        queue_push                          <= queue_push + 1'b1;
      end
      if (w_fire) begin
        data_beat <= wlast ? '0 : data_beat + 1'b1;
        if (wlast) begin
          queue_data <= queue_data + 1'b1;
        end
      end
      if (b_fire) begin
        queue_resp <= queue_resp + 1'b1;
      end
    end
  end

  // Buffer slots whose current record has been written with OKAY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written        <= '0;
      fire_slot      <= '0;
      committed_prev <= '0;
    end else begin
      committed_prev <= committed;
      if (fire) begin
        written[fire_slot] <= 1'b0;
        fire_slot          <= fire_slot + 1'b1;
      end
      if (b_fire && !bresp_error) begin
        for (int k = 0; k < JRN_BURST_BEATS; k++) begin
          if (k <= int'(queue_len[queue_resp[QUEUE_W-1:0]])) begin
            written[queue_slot[queue_resp[QUEUE_W-1:0]]+BUFFER_W'(unsigned'(k))] <= 1'b1;
          end
        end
      end
    end
  end

  assign commit_step = committed - committed_prev;

  // Formed pointer one formation later
  logic             form_prev;
  logic [SEQ_W-1:0] formed_expect;
  logic [      4:0] group_offset;
  logic [      8:0] group_end;

  assign group_offset = 5'(formed[$clog2(JRN_BURST_BEATS)-1:0]);
  assign group_end    = 9'(group_offset) + 9'(form_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_prev <= 1'b0;
    end else begin
      form_prev <= form;
      if (form) begin
        formed_expect <= formed + SEQ_W'(form_len);
      end
    end
  end

  always_comb begin
    commit_covered = 1'b1;
    for (int k = 0; k < JRN_BURST_BEATS; k++) begin
      if (SEQ_W'(unsigned'(k)) < commit_step
          && !written[committed_prev[BUFFER_W-1:0]+BUFFER_W'(unsigned'(k))]) begin
        commit_covered = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !journal_ready)
  else $error("journal valid or ready high in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, journal_ready}
  ))
  else $error("journal handshake unknown");

  // ==========================================================================
  // Address channel
  // ==========================================================================

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AW changed before it was taken");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awid == '0 && awsize == RECORD_SIZE && awburst == 2'b01
              && awaddr[RECORD_W-1:0] == '0 && 9'(awlen) < GROUP_BEATS)
  else $error("AW fields wrong: addr %h len %0d", awaddr, awlen);

  a_aw_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 9'(awaddr[RECORD_W+:4]) + 9'(awlen) < GROUP_BEATS)
  else $error("burst at %h, %0d beats, crosses a 16-record group", awaddr, awlen + 1);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", BURSTS);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> outstanding != '0)
  else $error("write response with no burst outstanding");

  // ==========================================================================
  // Data channel
  // ==========================================================================

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W changed before it was taken");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      wvalid |-> (queue_data != queue_push) || awvalid)
  else $error("W beat ahead of its address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wlast == (data_beat == data_len))
  else $error("wlast %0d on beat %0d of a %0d-beat burst", wlast, data_beat, data_len + 1);

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else $error("partial write strobe");

  // ==========================================================================
  // Commit, errors and consumer limit
  // ==========================================================================

  a_commit_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      committed >= committed_prev && commit_step <= MAX_STEP)
  else $error("committed pointer moved from %0d to %0d", committed_prev, committed);

  a_commit_covered :
  assert property (@(posedge clk) disable iff (!rst_n) commit_covered)
  else $error("committed pointer %0d passes a record without OKAY", committed);

  a_failed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      failed <= MAX_FAILED && error == (failed != '0))
  else $error("failed count %0d with error %0d", failed, error);

  a_no_new_burst_in_error :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> !error)
  else $error("new burst issued while an error is pending");

  a_formed_step :
  assert property (@(posedge clk) disable iff (!rst_n) form_prev |-> formed == formed_expect)
  else $error("formed pointer %0d after a formation, %0d expected", formed, formed_expect);

  a_group_end :
  assert property (@(posedge clk) disable iff (!rst_n) form |-> group_end <= GROUP_BEATS)
  else $error("burst of %0d records ends at %0d, past its group", form_len, group_end);

  a_group_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_left == 5'(JRN_BURST_BEATS) - group_offset && group_full == (pending >= 8'(group_left)))
  else
    $error(
        "group left %0d full %0d at offset %0d with %0d pending",
        group_left,
        group_full,
        group_offset,
        pending
    );

  a_consumer_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      form |-> formed + SEQ_W'(form_len) <= consumer + ring_records)
  else $error("burst to record %0d formed past the consumer limit", formed + SEQ_W'(form_len) - 1);

endmodule
