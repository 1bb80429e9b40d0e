// ============================================================================
// hsm_order_store.sv : order records, slot valid flags and free slots
// ============================================================================

module hsm_order_store
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_SLOTS = 4096
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
           hsm_store_if.store                            port,
    output logic              [$clog2(LANE_SLOTS+1)-1:0] occupancy
);

  localparam int BANKS = 4;
  localparam int BANK_DEPTH = LANE_SLOTS / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int QUEUE_DEPTH = 6;
  localparam int ROOM_NEEDED = 3;
  localparam int VALID_ROW_W = (LANE_SLOTS < 128) ? LANE_SLOTS : 128;
  localparam int VALID_ROWS = LANE_SLOTS / VALID_ROW_W;
  localparam int BIT_W = $clog2(VALID_ROW_W);
  localparam int ROW_W = (VALID_ROWS > 1) ? $clog2(VALID_ROWS) : 1;
  localparam int SLOT_COUNT_W = $clog2(LANE_SLOTS + 1);

  // ==========================================================================
  // Record banks, interleaved on slot bits [1:0]
  // ==========================================================================

  logic [REC_W-1:0] bank_data [BANKS];
  logic [BANKS-1:0] room_ok;
  logic [      1:0] read_bank;

  for (genvar b = 0; b < BANKS; b++) begin : g_banks
    hsm_lane_bank #(
        .DEPTH      (BANK_DEPTH),
        .SLICE_W    (REC_SLICE_W),
        .SLICES     (REC_SLICES),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .ROOM_NEEDED(ROOM_NEEDED)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .read      ((port.read && (port.read_slot[1:0] == 2'(b))) ||
                    (port.quad_read && port.quad_mask[b])),
        .read_addr (port.quad_read ? BANK_ADDR_W'(port.quad_base >> 2) :
                                     BANK_ADDR_W'(port.read_slot >> 2)),
        .read_data(bank_data[b]),
        .write(port.write && (port.write_slot[1:0] == 2'(b))),
        .write_addr(BANK_ADDR_W'(port.write_slot >> 2)),
        .write_mask(port.write_mask),
        .write_data(pack_record(port.write_record)),
        .room_ok(room_ok[b])
    );
    assign port.quad_records[b] = unpack_record(bank_data[b]);
  end

  assign port.write_room = &room_ok;

  always_ff @(posedge clk) begin
    if (port.read) begin
      read_bank <= port.read_slot[1:0];
    end
  end

  assign port.read_record = unpack_record(bank_data[read_bank]);

  // ==========================================================================
  // Slot valid flags
  // ==========================================================================

  // Flag changes are posted for one cycle, so the late requests reach only
  // the pending registers and every row enable is decoded from flops. The
  // rows are read with the pending change applied, from the same logic that
  // forms the row writes. The flag read also sees a change requested in its
  // own cycle. The bit is picked from the held row in the next cycle.
  logic [VALID_ROW_W-1:0] flag_rows   [VALID_ROWS];
  logic [VALID_ROW_W-1:0] valid_rows  [VALID_ROWS];
  logic [VALID_ROW_W-1:0] valid_row_q;
  logic [      BIT_W-1:0] valid_bit_q;
  logic [      ROW_W-1:0] read_row;

  assign read_row = ROW_W'(port.flag_slot >> BIT_W);

  // Pending change
  logic              pend_set;
  logic              pend_clear;
  logic [SLOT_W-1:0] pend_set_slot;
  logic [SLOT_W-1:0] pend_clear_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_set   <= 1'b0;
      pend_clear <= 1'b0;
    end else begin
      if (pend_set != port.valid_set) begin
        pend_set <= port.valid_set;
      end
      if (pend_clear != port.valid_clear) begin
        pend_clear <= port.valid_clear;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (port.valid_set) begin
      pend_set_slot <= port.valid_set_slot;
    end
    if (port.valid_clear) begin
      pend_clear_slot <= port.valid_clear_slot;
    end
  end

  logic [      ROW_W-1:0] set_row;
  logic [      ROW_W-1:0] clear_row;
  logic [VALID_ROW_W-1:0] set_mask;
  logic [VALID_ROW_W-1:0] clear_mask;
  logic [      ROW_W-1:0] new_set_row;
  logic [      ROW_W-1:0] new_clear_row;
  logic [VALID_ROW_W-1:0] new_set_mask;
  logic [VALID_ROW_W-1:0] new_clear_mask;
  logic [VALID_ROW_W-1:0] read_row_word;

  assign set_row        = ROW_W'(pend_set_slot >> BIT_W);
  assign clear_row      = ROW_W'(pend_clear_slot >> BIT_W);
  assign set_mask       = VALID_ROW_W'(1) << pend_set_slot[BIT_W-1:0];
  assign clear_mask     = VALID_ROW_W'(1) << pend_clear_slot[BIT_W-1:0];
  assign new_set_row    = ROW_W'(port.valid_set_slot >> BIT_W);
  assign new_clear_row  = ROW_W'(port.valid_clear_slot >> BIT_W);
  assign new_set_mask   = VALID_ROW_W'(1) << port.valid_set_slot[BIT_W-1:0];
  assign new_clear_mask = VALID_ROW_W'(1) << port.valid_clear_slot[BIT_W-1:0];

  // A changed row is written whole under one row enable, so synthesis
  // gates the clock of each row. An enable for each flag gets no gate and
  // leaves every flag clocked in every cycle. A clear wins over a set of
  // the same flag.
  for (genvar r = 0; r < VALID_ROWS; r++) begin : g_valid
    logic set_here;
    logic clear_here;

    assign set_here = pend_set && (set_row == ROW_W'(r));
    assign clear_here = pend_clear && (clear_row == ROW_W'(r));
    assign valid_rows[r] = (flag_rows[r] | (set_here ? set_mask : '0))
                         & ~(clear_here ? clear_mask : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flag_rows[r] <= '0;
      end else if (set_here || clear_here) begin
        flag_rows[r] <= valid_rows[r];
      end
    end
  end

  always_comb begin
    read_row_word = valid_rows[read_row];
    if (port.valid_set && (new_set_row == read_row)) begin
      read_row_word = read_row_word | new_set_mask;
    end
    if (port.valid_clear && (new_clear_row == read_row)) begin
      read_row_word = read_row_word & ~new_clear_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (port.flag_read) begin
      valid_row_q <= read_row_word;
      valid_bit_q <= port.flag_slot[BIT_W-1:0];
    end
  end

  assign port.read_valid = valid_row_q[valid_bit_q];

  // Scan row, padded to a full row for small stores
  logic [SCAN_ROW_W-1:0] scan_word;

  always_comb begin
    scan_word = '0;
    scan_word[VALID_ROW_W-1:0] = valid_rows[port.scan_row[ROW_W-1:0]];
  end

  always_ff @(posedge clk) begin
    if (port.scan_read) begin
      port.scan_bits <= scan_word;
    end
  end

  // ==========================================================================
  // Slot allocation
  // ==========================================================================

  logic        [SLOT_COUNT_W-1:0] never_used;
  logic                           fresh;
  logic                           queue_valid;
  free_entry_t                    queue_entry;
  logic                           queue_empty;

  assign fresh = never_used < SLOT_COUNT_W'(LANE_SLOTS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      never_used <= '0;
    end else if (port.alloc_take && fresh) begin
      never_used <= never_used + 1'b1;
    end
  end

  hsm_free_queue #(
      .SLOTS(LANE_SLOTS)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (port.free_push),
      .push_entry(port.free_entry),
      .out_valid (queue_valid),
      .out_entry (queue_entry),
      .pop       (port.alloc_take && !fresh),
      .empty     (queue_empty)
  );

  // The entry last taken is shown while no slot is free, so the entry bus
  // holds while a refill of the free queue is in flight
  free_entry_t alloc_next;
  free_entry_t alloc_taken;

  assign alloc_next = fresh ? '{slot: SLOT_W'(never_used), gen: '0} : queue_entry;

  always_ff @(posedge clk) begin
    if (port.alloc_take) begin
      alloc_taken <= alloc_next;
    end
  end

  assign port.alloc_valid = fresh || queue_valid;
  assign port.alloc_none  = !fresh && queue_empty;
  assign port.alloc_entry = port.alloc_valid ? alloc_next : alloc_taken;

  // Slots taken and not yet freed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else if (port.alloc_take != port.free_push) begin
      occupancy <= port.alloc_take ? occupancy + 1'b1 : occupancy - 1'b1;
    end
  end

  // ==========================================================================
  // Transient IDs
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.transient_count <= '0;
    end else if (port.transient_take) begin
      port.transient_count <= port.transient_count + 1'b1;
    end
  end

endmodule
