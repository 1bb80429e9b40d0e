// ============================================================================
// hsm_lane_bank.sv : RAM bank with posted writes and read merge
// ============================================================================

// Writes wait in a short queue and drain whenever the bank is not read. A
// read returns the RAM word merged with every queued write of its address,
// so it sees every write posted up to and including its own cycle. The
// merged word is valid only in the cycle after the read.
module hsm_lane_bank #(
    parameter int DEPTH       = 1024,
    parameter int SLICE_W     = 32,
    parameter int SLICES      = 1,
    parameter int QUEUE_DEPTH = 4,
    parameter int ROOM_NEEDED = 2,
    parameter int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int WIDTH       = SLICE_W * SLICES,
    parameter int ROOM_W      = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              read,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [SLICES-1:0] write_mask,
    input  logic [ WIDTH-1:0] write_data,
    output logic              room_ok
);

  // ==========================================================================
  // Write queue, entry 0 oldest
  // ==========================================================================

  logic [ROOM_W-1:0] count;
  logic [ADDR_W-1:0] queue_addr        [QUEUE_DEPTH];
  logic [SLICES-1:0] queue_mask        [QUEUE_DEPTH];
  logic [ WIDTH-1:0] queue_data        [QUEUE_DEPTH];
  logic              drain;
  logic [ROOM_W-1:0] count_after_drain;

  assign drain = !read && (count != '0);
  assign count_after_drain = count - ROOM_W'(drain);
  logic [ROOM_W-1:0] room;

  assign room = ROOM_W'(QUEUE_DEPTH) - count;

  // room_ok is a flop that follows the count, so the engines see the room
  // check straight from a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count   <= '0;
      room_ok <= 1'b1;
    end else if (drain || write) begin
      count   <= count_after_drain + ROOM_W'(write);
      room_ok <= (count_after_drain + ROOM_W'(write)) <= ROOM_W'(QUEUE_DEPTH - ROOM_NEEDED);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (write && (count_after_drain == ROOM_W'(i))) begin
        queue_addr[i] <= write_addr;
        queue_mask[i] <= write_mask;
        queue_data[i] <= write_data;
      end else if (drain && (i < QUEUE_DEPTH - 1)) begin
        queue_addr[i] <= queue_addr[i+1];
        queue_mask[i] <= queue_mask[i+1];
        queue_data[i] <= queue_data[i+1];
      end
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic [WIDTH-1:0] ram_data;

  hsm_ram_sp #(
      .DEPTH  (DEPTH),
      .SLICE_W(SLICE_W),
      .SLICES (SLICES)
  ) u_ram (
      .clk  (clk),
      .ce   (read || drain),
      .we   (drain ? queue_mask[0] : '0),
      .addr (read ? read_addr : queue_addr[0]),
      .wdata(queue_data[0]),
      .rdata(ram_data)
  );

  // ==========================================================================
  // Read merge
  // ==========================================================================

  // The queue entries that hold the read address are found in the read
  // cycle and registered, so the merge after the RAM output selects by flops
  // and not by address compares and the count. In the cycle after a read the
  // queue holds what it held in the read cycle plus the write of that cycle
  // at position count, because nothing drains while the bank is read. That
  // write is kept apart from the held entries, so its late address meets
  // only one compare before the register.
  logic [QUEUE_DEPTH-1:0] held_hit;
  logic [QUEUE_DEPTH-1:0] held_hit_q;
  logic                   write_hit;
  logic                   write_hit_q;
  logic [     ROOM_W-1:0] write_slot_q;
  logic [QUEUE_DEPTH-1:0] hit_q;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      held_hit[i] = (ROOM_W'(i) < count) && (queue_addr[i] == read_addr);
    end
  end

  assign write_hit = write && (write_addr == read_addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_hit_q   <= '0;
      write_hit_q  <= 1'b0;
      write_slot_q <= '0;
    end else if (read) begin
      if (held_hit != held_hit_q) begin
        held_hit_q <= held_hit;
      end
      if (write_hit != write_hit_q) begin
        write_hit_q <= write_hit;
      end
      if (count != write_slot_q) begin
        write_slot_q <= count;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      hit_q[i] = held_hit_q[i] || (write_hit_q && (write_slot_q == ROOM_W'(i)));
    end
  end

  // The newest hit of each slice is picked from flops while the RAM is
  // read, so the data meets one AND-OR and not a chain of four selects
  logic [QUEUE_DEPTH-1:0] take     [SLICES];
  logic [QUEUE_DEPTH-1:0] slice_hit[SLICES];

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        slice_hit[s][i] = hit_q[i] && queue_mask[i][s];
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        take[s][i] = slice_hit[s][i] && ((slice_hit[s] >> (i + 1)) == '0);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      read_data[s*SLICE_W+:SLICE_W] = (take[s] == '0) ? ram_data[s*SLICE_W+:SLICE_W] : '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        read_data[s*SLICE_W+:SLICE_W] = read_data[s*SLICE_W+:SLICE_W] |
            (take[s][i] ? queue_data[i][s*SLICE_W+:SLICE_W] : '0);
      end
    end
  end

endmodule
