// ============================================================================
// hsm_out_merger_gate.sv : record-taken gate in front of the drain
// ============================================================================

module hsm_out_merger_gate
  import hsm_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate,
    input  logic         [SEQ_W-1:0] taken_seq,
    input  logic                     head_valid,
    input  order_entry_t             head,
    output logic                     head_pop,
    input  logic                     entry_free,
    output logic                     entry_load,
    output order_entry_t             entry,
    output logic                     empty
);

  localparam int CANDIDATES = 2;

  // While the gate is set, entries wait in two candidate registers until a
  // registered compare has seen their record taken. Two candidates keep one
  // entry a cycle, because the second is compared while the first loads.
  // With the gate open the order FIFO head loads directly, so the drain sees
  // no added cycle.
  logic               cand_valid  [CANDIDATES];
  order_entry_t       cand        [CANDIDATES];
  logic               cand_ok     [CANDIDATES];
  logic               cand_taken  [CANDIDATES];
  logic               cand_load;
  logic               direct_load;
  logic               cand_fill;
  logic               cand_shift;
  logic         [1:0] cand_count;

  // Record compare, in wrap order
  for (genvar c = 0; c < CANDIDATES; c++) begin : g_compare
    assign cand_taken[c] = seq_before(cand[c].seq, taken_seq);
  end

  // Load and fill
  assign cand_count  = {1'b0, cand_valid[0]} + {1'b0, cand_valid[1]};
  assign cand_load   = entry_free && cand_valid[0] && (cand_ok[0] || !gate);
  assign direct_load = entry_free && !cand_valid[0] && !gate && head_valid;
  assign entry_load  = cand_load || direct_load;
  assign entry       = cand_valid[0] ? cand[0] : head;
  assign cand_fill   = gate && head_valid && ((cand_count < 2'd2) || cand_load);
  assign cand_shift  = cand_load;
  assign head_pop    = direct_load || cand_fill;
  assign empty       = !cand_valid[0];

  // Candidate registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid[0] <= 1'b0;
      cand_valid[1] <= 1'b0;
      cand_ok[0]    <= 1'b0;
      cand_ok[1]    <= 1'b0;
    end else begin
      if (cand_shift || cand_fill || cand_valid[0]) begin
        if (cand_shift) begin
          cand_valid[0] <= cand_valid[1] || (cand_fill && !cand_valid[1]);
          cand_ok[0]    <= cand_valid[1] && (cand_ok[1] || cand_taken[1]);
        end else begin
          cand_valid[0] <= cand_valid[0] || cand_fill;
          cand_ok[0]    <= cand_valid[0] && (cand_ok[0] || cand_taken[0]);
        end
      end
      if (cand_shift || cand_fill || cand_valid[1]) begin
        if (cand_shift) begin
          cand_valid[1] <= cand_valid[1] && cand_fill;
          cand_ok[1]    <= 1'b0;
        end else begin
          cand_valid[1] <= cand_valid[1] || (cand_fill && cand_valid[0]);
          cand_ok[1]    <= cand_valid[1] && (cand_ok[1] || cand_taken[1]);
        end
      end
    end
  end

  // Candidate entries load only with a fill or a shift
  always_ff @(posedge clk) begin
    if (cand_shift) begin
      if (cand_valid[1]) begin
        cand[0] <= cand[1];
      end else if (cand_fill) begin
        cand[0] <= head;
      end
      if (cand_fill && cand_valid[1]) begin
        cand[1] <= head;
      end
    end else if (cand_fill) begin
      if (!cand_valid[0]) begin
        cand[0] <= head;
      end else begin
        cand[1] <= head;
      end
    end
  end

endmodule
