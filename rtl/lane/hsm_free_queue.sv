// ============================================================================
// hsm_free_queue.sv : FIFO of freed slots packed five to a word
// ============================================================================

// Order from oldest: head group, RAM words, tail buffer. The tail buffer
// holds two groups, so a spill held back one cycle by a refill read never
// overflows it.
module hsm_free_queue
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int SLOTS = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        push,
    input  free_entry_t push_entry,
    output logic        out_valid,
    output free_entry_t out_entry,
    input  logic        pop,
    output logic        empty
);

  localparam int WORDS = SLOTS / FREE_GROUP + 1;
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int WORD_COUNT_W = $clog2(WORDS + 1);
  localparam int WORD_W = FREE_GROUP * FREE_ENTRY_W;
  localparam int TAIL_DEPTH = 2 * FREE_GROUP;
  localparam int GROUP_COUNT_W = $clog2(FREE_GROUP + 1);
  localparam int TAIL_COUNT_W = $clog2(TAIL_DEPTH + 1);

  free_entry_t                     head           [FREE_GROUP];
  logic        [GROUP_COUNT_W-1:0] head_count;
  free_entry_t                     tail           [TAIL_DEPTH];
  logic        [ TAIL_COUNT_W-1:0] tail_count;
  logic        [ WORD_COUNT_W-1:0] words;
  logic        [  WORD_ADDR_W-1:0] read_ptr;
  logic        [  WORD_ADDR_W-1:0] write_ptr;
  logic                            refill_pending;

  logic                            from_tail;
  logic                            refill;
  logic                            spill;
  logic                            transfer;
  logic        [ TAIL_COUNT_W-1:0] tail_shift;
  logic        [       WORD_W-1:0] ram_wdata;
  logic        [       WORD_W-1:0] ram_rdata;

  // ==========================================================================
  // Output
  // ==========================================================================

  assign from_tail = (head_count == '0) && (words == '0) && !refill_pending;
  assign out_valid = (head_count != '0) || (from_tail && (tail_count != '0));
  // The head group fills from entry 0, so the oldest entry sits at
  // FREE_GROUP - head_count
  always_comb begin
    out_entry = tail[0];
    for (int i = 0; i < FREE_GROUP; i++) begin
      if (head_count == GROUP_COUNT_W'(FREE_GROUP - i)) begin
        out_entry = head[i];
      end
    end
  end
  assign empty = from_tail && (tail_count == '0);

  // ==========================================================================
  // Moves between groups and RAM
  // ==========================================================================

  assign refill = (head_count == '0) && (words != '0) && !refill_pending;

  // With the RAM empty a full group moves straight from tail to head
  assign transfer = from_tail && !pop && (tail_count >= TAIL_COUNT_W'(FREE_GROUP));

  assign spill = !refill && !from_tail && (tail_count >= TAIL_COUNT_W'(FREE_GROUP));

  always_comb begin
    tail_shift = '0;
    if (spill || transfer) begin
      tail_shift = TAIL_COUNT_W'(FREE_GROUP);
    end else if (pop && from_tail) begin
      tail_shift = TAIL_COUNT_W'(1);
    end
  end

  always_comb begin
    for (int i = 0; i < FREE_GROUP; i++) begin
      ram_wdata[i*FREE_ENTRY_W+:FREE_ENTRY_W] = tail[i];
    end
  end

  hsm_ram_sp #(
      .DEPTH  (WORDS),
      .SLICE_W(WORD_W),
      .SLICES (1)
  ) u_ram (
      .clk  (clk),
      .ce   (refill || spill),
      .we   (spill),
      .addr (refill ? read_ptr : write_ptr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Pointers and counts
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_count     <= '0;
      tail_count     <= '0;
      words          <= '0;
      read_ptr       <= '0;
      write_ptr      <= '0;
      refill_pending <= 1'b0;
    end else begin
      if (refill_pending) begin
        head_count <= GROUP_COUNT_W'(FREE_GROUP);
      end else if (transfer) begin
        head_count <= GROUP_COUNT_W'(FREE_GROUP);
      end else if (pop && !from_tail) begin
        head_count <= head_count - 1'b1;
      end
      if (push || (tail_shift != '0)) begin
        tail_count <= tail_count - tail_shift + TAIL_COUNT_W'(push);
      end
      if (refill != spill) begin
        words <= spill ? words + 1'b1 : words - 1'b1;
      end
      if (refill) begin
        read_ptr <= (read_ptr == WORD_ADDR_W'(WORDS - 1)) ? '0 : read_ptr + 1'b1;
      end
      if (spill) begin
        write_ptr <= (write_ptr == WORD_ADDR_W'(WORDS - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (refill_pending != refill) begin
        refill_pending <= refill;
      end
    end
  end

  // ==========================================================================
  // Entry storage
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (refill_pending) begin
      for (int i = 0; i < FREE_GROUP; i++) begin
        head[i] <= ram_rdata[i*FREE_ENTRY_W+:FREE_ENTRY_W];
      end
    end else if (transfer) begin
      for (int i = 0; i < FREE_GROUP; i++) begin
        head[i] <= tail[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TAIL_DEPTH; i++) begin
      if (push && (TAIL_COUNT_W'(i) == tail_count - tail_shift)) begin
        tail[i] <= push_entry;
      end else if ((tail_shift == TAIL_COUNT_W'(1)) && (i < TAIL_DEPTH - 1)) begin
        tail[i] <= tail[i+1];
      end else if ((tail_shift == TAIL_COUNT_W'(FREE_GROUP)) && (i < TAIL_DEPTH - FREE_GROUP)) begin
        tail[i] <= tail[i+FREE_GROUP];
      end
    end
  end

endmodule
