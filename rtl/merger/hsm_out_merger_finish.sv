// ============================================================================
// hsm_out_merger_finish.sv : finished sequence numbers in drain order
// ============================================================================

module hsm_out_merger_finish
  import hsm_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             entry_load,
    input  logic             entry_finish,
    input  logic [SEQ_W-1:0] entry_seq,
    input  logic [      2:0] report_beats,
    input  logic [      1:0] md_beats,
    input  logic             report_taken,
    input  logic             md_taken,
    output logic             room,
    output logic             idle,
    output logic             finished_valid,
    output logic [SEQ_W-1:0] finished_seq
);

  // Beat positions are kept modulo 2^MARK_W. A channel holds at most ten
  // beats between its queue input and its port, and a mark leaves its
  // queue at most DEPTH cycles after its port passes it, so the signed
  // distance never reaches half the range.
  localparam int MARK_W = 8;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Beats queued and taken per channel
  // ==========================================================================

  logic [       2:0] report_add;
  logic [       1:0] md_add;
  logic [MARK_W-1:0] report_queued;
  logic [MARK_W-1:0] md_queued;
  logic [MARK_W-1:0] report_sent;
  logic [MARK_W-1:0] md_sent;

  // The beats of a take are added a cycle later, off the take path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_add <= '0;
      md_add     <= '0;
    end else begin
      if ((report_beats != '0) || (report_add != '0)) begin
        report_add <= report_beats;
      end
      if ((md_beats != '0) || (md_add != '0)) begin
        md_add <= md_beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_queued <= '0;
      md_queued     <= '0;
      report_sent   <= '0;
      md_sent       <= '0;
    end else begin
      if (report_add != '0) begin
        report_queued <= report_queued + MARK_W'(report_add);
      end
      if (md_add != '0) begin
        md_queued <= md_queued + MARK_W'(md_add);
      end
      if (report_taken) begin
        report_sent <= report_sent + 1'b1;
      end
      if (md_taken) begin
        md_sent <= md_sent + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Finished entries
  // ==========================================================================

  // An entry is marked a cycle after it finishes, when its last beats are
  // counted
  logic             marked_valid;
  logic [SEQ_W-1:0] marked_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked_valid <= 1'b0;
    end else if (marked_valid || entry_finish) begin
      marked_valid <= entry_finish;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_finish) begin
      marked_seq <= entry_seq;
    end
  end

  // ==========================================================================
  // Queues of sequence numbers and channel marks
  // ==========================================================================

  logic [ MARK_W-1:0] report_mark_in;
  logic [ MARK_W-1:0] md_mark_in;
  logic               seq_head_valid;
  logic [  SEQ_W-1:0] seq_head;
  logic               report_mark_valid;
  logic [ MARK_W-1:0] report_mark;
  logic               md_mark_valid;
  logic [ MARK_W-1:0] md_mark;
  logic [ MARK_W-1:0] report_distance;
  logic [ MARK_W-1:0] md_distance;
  logic               report_done;
  logic               md_done;
  logic [COUNT_W-1:0] report_ready_count;
  logic [COUNT_W-1:0] md_ready_count;
  logic               release_head;
  logic [COUNT_W-1:0] owed;

  assign report_mark_in = report_queued + MARK_W'(report_add);
  assign md_mark_in     = md_queued + MARK_W'(md_add);

  /* verilator lint_off PINCONNECTEMPTY */
  hsm_fifo_flop #(
      .WIDTH(SEQ_W),
      .DEPTH(DEPTH)
  ) u_seq_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (marked_valid),
      .in_ready (),
      .in_data  (marked_seq),
      .out_valid(seq_head_valid),
      .out_ready(release_head),
      .out_data (seq_head),
      .count    ()
  );

  hsm_fifo_flop #(
      .WIDTH(MARK_W),
      .DEPTH(DEPTH)
  ) u_report_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (marked_valid),
      .in_ready (),
      .in_data  (report_mark_in),
      .out_valid(report_mark_valid),
      .out_ready(report_done),
      .out_data (report_mark),
      .count    ()
  );

  hsm_fifo_flop #(
      .WIDTH(MARK_W),
      .DEPTH(DEPTH)
  ) u_md_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (marked_valid),
      .in_ready (),
      .in_data  (md_mark_in),
      .out_valid(md_mark_valid),
      .out_ready(md_done),
      .out_data (md_mark),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A channel is done with the oldest mark once its port has taken that
  // many beats. Each channel moves on alone, so a stalled channel cannot
  // let the other one run a whole range ahead of a waiting mark.
  assign report_distance = report_sent - report_mark;
  assign md_distance     = md_sent - md_mark;
  assign report_done     = report_mark_valid && !report_distance[MARK_W-1];
  assign md_done         = md_mark_valid && !md_distance[MARK_W-1];

  // A finished strobe needs both channels done with the entry
  assign release_head    = seq_head_valid && (report_ready_count != '0) && (md_ready_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_ready_count <= '0;
      md_ready_count     <= '0;
      owed               <= '0;
    end else begin
      if (report_done != release_head) begin
        report_ready_count <= report_done ? report_ready_count + 1'b1 : report_ready_count - 1'b1;
      end
      if (md_done != release_head) begin
        md_ready_count <= md_done ? md_ready_count + 1'b1 : md_ready_count - 1'b1;
      end
      if (entry_load != release_head) begin
        owed <= entry_load ? owed + 1'b1 : owed - 1'b1;
      end
    end
  end

  // Every loaded entry owes one strobe, so the queues never overflow
  assign room = owed < COUNT_W'(DEPTH);
  assign idle = owed == '0;

  // ==========================================================================
  // Finished strobe
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_valid <= 1'b0;
    end else if (finished_valid || release_head) begin
      finished_valid <= release_head;
    end
  end

  always_ff @(posedge clk) begin
    if (release_head) begin
      finished_seq <= seq_head;
    end
  end

endmodule
