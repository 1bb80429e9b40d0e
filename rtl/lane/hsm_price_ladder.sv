// ============================================================================
// hsm_price_ladder.sv : price levels, occupancy bitmaps and best prices
// ============================================================================

module hsm_price_ladder
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
#(
    parameter int LANE_INSTRUMENTS = 256
) (
    input logic                                    clk,
    input logic                                    rst_n,
          hsm_ladder_if.ladder                     port,
    input logic                                    cfg_write,
    // Index bits above the lane's instrument count are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                [LOCAL_INSTR_W-1:0] cfg_local,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                [      INSTR_W-1:0] cfg_instrument,
    input logic                [      PRICE_W-1:0] cfg_base,
    // Best-price write of the trailing stage, forwarded to the lookup
    input logic                                    forward_best,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                [LOCAL_INSTR_W-1:0] forward_instr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    forward_side,
    input best_t                                   forward_value
);

  localparam int BANKS = 4;
  localparam int INSTR_BITS = $clog2(LANE_INSTRUMENTS);
  localparam int ROWS = 2 * LANE_INSTRUMENTS;
  localparam int ROW_INDEX_W = INSTR_BITS + 1;
  localparam int BANK_ADDR_W = INSTR_BITS + 1 + LEVEL_W - 2;
  localparam int BANK_DEPTH = 1 << BANK_ADDR_W;
  localparam int QUEUE_DEPTH = 4;
  localparam int ROOM_NEEDED = 2;

  function automatic logic [BANK_ADDR_W-1:0] bank_addr(logic [INSTR_BITS-1:0] instr, logic side,
                                                       logic [LEVEL_W-3:0] row);
    return {instr, side, row};
  endfunction

  // ==========================================================================
  // Level banks, interleaved on level bits [1:0]
  // ==========================================================================

  logic [LEVEL_ENTRY_W-1:0] bank_data    [BANKS];
  logic [        BANKS-1:0] room_ok;
  logic [              1:0] read_bank;
  logic                     row_occupied;
  logic                     level_read;
  logic [        BANKS-1:0] bank_read;

  // The occupancy bit comes last, so a read under read_occupied adds one
  // gate to the bank enables
  assign level_read = port.read || (port.read_occupied && row_occupied);

  for (genvar b = 0; b < BANKS; b++) begin : g_banks
    logic bank_select;

    assign bank_select = port.read_level[1:0] == 2'(b);
    assign bank_read[b] = (port.read && bank_select) || (port.quad_read && port.quad_mask[b]) ||
        (port.read_occupied && bank_select && row_occupied);

    hsm_lane_bank #(
        .DEPTH      (BANK_DEPTH),
        .SLICE_W    (LEVEL_ENTRY_W),
        .SLICES     (1),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .ROOM_NEEDED(ROOM_NEEDED)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .read(bank_read[b]),
        .read_addr(port.quad_read ? bank_addr(
            port.quad_instr[INSTR_BITS-1:0], port.quad_side, port.quad_level[b][LEVEL_W-1:2]
        ) : bank_addr(
            port.read_instr[INSTR_BITS-1:0], port.read_side, port.read_level[LEVEL_W-1:2]
        )),
        .read_data(bank_data[b]),
        .write(port.write && (port.write_level[1:0] == 2'(b))),
        .write_addr(bank_addr(
            port.write_instr[INSTR_BITS-1:0], port.write_side, port.write_level[LEVEL_W-1:2]
        )),
        .write_mask(1'b1),
        .write_data(port.write_entry),
        .room_ok(room_ok[b])
    );
    assign port.quad_entries[b] = bank_data[b];
  end

  assign port.write_room = &room_ok;

  always_ff @(posedge clk) begin
    if (level_read) begin
      read_bank <= port.read_level[1:0];
    end
  end

  assign port.read_entry = bank_data[read_bank];

  // ==========================================================================
  // Occupancy bitmaps
  // ==========================================================================

  logic [NUM_LEVELS-1:0] bitmap[ROWS];
  logic [ROW_INDEX_W-1:0] bit_row;
  logic [ROW_INDEX_W-1:0] read_row;
  logic [NUM_LEVELS-1:0] read_row_word;
  logic [NUM_LEVELS-1:0] row_q;
  logic row_side_q;

  // The occupancy bit is picked from the held row in the cycle after the
  // read, because the row address arrives late and the row select leaves
  // no time in the read cycle. The level is held as a group number and a
  // decoded bit, so a 16-way select and an AND-OR form the bit and the bank
  // enables get it a few gates from the flops.
  localparam int GROUP_W = 16;
  localparam int GROUP_INDEX_W = $clog2(GROUP_W);
  localparam int GROUP_SELECT_W = LEVEL_W - GROUP_INDEX_W;

  logic [GROUP_SELECT_W-1:0] occupied_select_q;
  logic [       GROUP_W-1:0] occupied_mask_q;
  logic [       GROUP_W-1:0] occupied_group;
  logic                      same_write;
  logic                      same_write_q;
  logic                      same_value_q;

  assign bit_row  = {port.bit_instr[INSTR_BITS-1:0], port.bit_side};
  assign read_row = {port.row_instr[INSTR_BITS-1:0], port.row_side};

  // Bit writes are posted for one cycle, so the late write request reaches
  // only the pending register and not the enables of every row
  logic                   pend_valid;
  logic [ROW_INDEX_W-1:0] pend_row;
  logic [    LEVEL_W-1:0] pend_level;
  logic                   pend_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (pend_valid != port.bit_write) begin
      pend_valid <= port.bit_write;
    end
  end

  always_ff @(posedge clk) begin
    if (port.bit_write) begin
      pend_row   <= bit_row;
      pend_level <= port.bit_level;
      pend_value <= port.bit_value;
    end
  end

  // The pending row is also held as two one-hot halves, zero when no write
  // is pending, so each row enable is one AND of two flops. A compare of
  // the full row index would load every index bit with all the rows.
  localparam int ROW_LOW_W = ROW_INDEX_W / 2;
  localparam int ROW_HIGH_W = ROW_INDEX_W - ROW_LOW_W;
  localparam int ROW_LOW_COUNT = 1 << ROW_LOW_W;
  localparam int ROW_HIGH_COUNT = 1 << ROW_HIGH_W;

  logic [ ROW_LOW_COUNT-1:0] pend_row_low;
  logic [ROW_HIGH_COUNT-1:0] pend_row_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_row_high <= '0;
    end else if (port.bit_write || pend_valid) begin
      pend_row_high <= port.bit_write ? ROW_HIGH_COUNT'(1) << bit_row[ROW_INDEX_W-1:ROW_LOW_W] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (port.bit_write) begin
      pend_row_low <= ROW_LOW_COUNT'(1) << bit_row[ROW_LOW_W-1:0];
    end
  end

  // One register a row behind its own clock gate. Synthesis turns the bit
  // write into an enable per bit and leaves such enables without a gate, so
  // the gate is placed here. It is open in reset for the synchronous reset.
  for (genvar r = 0; r < ROWS; r++) begin : g_bitmap
    logic                  row_write;
    logic                  row_clk;
    logic [NUM_LEVELS-1:0] row_bits;

    assign row_write = pend_row_high[r/ROW_LOW_COUNT] && pend_row_low[r%ROW_LOW_COUNT];

    hsm_clock_gate u_clock_gate (
        .clk      (clk),
        .enable   (row_write || !rst_n),
        .gated_clk(row_clk)
    );

    always_ff @(posedge row_clk) begin
      if (!rst_n) begin
        row_bits <= '0;
      end else if (row_write) begin
        row_bits[pend_level] <= pend_value;
      end
    end

    assign bitmap[r] = row_bits;
  end

  // The row read sees the pending write. A bit written in the same cycle
  // reaches only the occupancy bit. The row and the search see the row
  // before that write, which matters only when a cancel empties the level
  // it searches from, and that level is left out of the search.
  always_comb begin
    read_row_word = bitmap[read_row];
    if (pend_valid && (pend_row == read_row)) begin
      read_row_word[pend_level] = pend_value;
    end
  end

  // A bit written in the same cycle reaches only the occupancy bit
  assign same_write = port.bit_write && (bit_row == read_row) && (port.bit_level == port.row_level);

  // The levels behind row_level are masked in the read cycle, so the next
  // cycle holds only the search: lower levels for bids, higher for asks.
  logic [NUM_LEVELS-1:0] behind_mask;
  logic [NUM_LEVELS-1:0] behind_q;
  logic                  bid_found;
  logic [   LEVEL_W-1:0] bid_level;
  logic                  ask_found;
  logic [   LEVEL_W-1:0] ask_level;

  always_comb begin
    for (int i = 0; i < NUM_LEVELS; i++) begin
      behind_mask[i] = (port.row_side == SIDE_BUY) ? (LEVEL_W'(i) < port.row_level) :
          (LEVEL_W'(i) > port.row_level);
    end
  end

  always_ff @(posedge clk) begin
    if (port.row_read) begin
      row_q             <= read_row_word;
      behind_q          <= read_row_word & behind_mask;
      occupied_select_q <= port.row_level[LEVEL_W-1:GROUP_INDEX_W];
      occupied_mask_q   <= GROUP_W'(1) << port.row_level[GROUP_INDEX_W-1:0];
      same_write_q      <= same_write;
      same_value_q      <= port.bit_value;
      row_side_q        <= port.row_side;
    end
  end

  hsm_lane_find #(
      .WIDTH  (NUM_LEVELS),
      .HIGHEST(1'b1)
  ) u_bid_find (
      .bits (behind_q),
      .found(bid_found),
      .index(bid_level)
  );

  hsm_lane_find #(
      .WIDTH  (NUM_LEVELS),
      .HIGHEST(1'b0)
  ) u_ask_find (
      .bits (behind_q),
      .found(ask_found),
      .index(ask_level)
  );

  assign port.row_found       = (row_side_q == SIDE_BUY) ? bid_found : ask_found;
  assign port.row_found_level = (row_side_q == SIDE_BUY) ? bid_level : ask_level;

  assign occupied_group       = row_q[GROUP_W*occupied_select_q+:GROUP_W];
  assign row_occupied         = same_write_q ? same_value_q : |(occupied_group & occupied_mask_q);
  assign port.row_occupied    = row_occupied;
  assign port.row_bits        = row_q;

  // ==========================================================================
  // Best prices
  // ==========================================================================

  best_t best[ROWS];
  logic [ROW_INDEX_W-1:0] best_write_row;
  logic [ROW_INDEX_W-1:0] buy_row;
  logic [ROW_INDEX_W-1:0] sell_row;

  assign best_write_row = {port.best_write_instr[INSTR_BITS-1:0], port.best_write_side};
  assign buy_row = {port.best_instr[INSTR_BITS-1:0], SIDE_BUY};
  assign sell_row = {port.best_instr[INSTR_BITS-1:0], SIDE_SELL};

  for (genvar r = 0; r < ROWS; r++) begin : g_best
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        best[r] <= '0;
      end else if (port.best_write && (best_write_row == ROW_INDEX_W'(r))) begin
        best[r] <= port.best_write_value;
      end
    end
  end

  // Only the trailing stage writes a best price beside a lookup, so only
  // its write is forwarded, from its own flops
  logic [ROW_INDEX_W-1:0] forward_row;

  assign forward_row = {forward_instr[INSTR_BITS-1:0], forward_side};

  assign port.best_buy = (forward_best && (forward_row == buy_row)) ? forward_value : best[buy_row];
  assign port.best_sell = (forward_best && (forward_row == sell_row)) ? forward_value :
      best[sell_row];

  // ==========================================================================
  // Instrument table copy
  // ==========================================================================

  logic        [LANE_INSTR_W-1:0] table_rdata;

  // Table writes are registered first; they come only while the engine is
  // stopped, so the extra cycle is never seen
  logic                           table_write;
  logic        [  INSTR_BITS-1:0] table_write_index;
  lane_instr_t                    table_write_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_write <= 1'b0;
    end else if (table_write != cfg_write) begin
      table_write <= cfg_write;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg_write) begin
      table_write_index <= cfg_local[INSTR_BITS-1:0];
      table_write_entry <= '{cfg_instrument, cfg_base};
    end
  end

  // Kept in flops at every size, because each cancel reads it and a macro
  // read would count against the cancel's SRAM budget
  hsm_ram_sp #(
      .DEPTH     (LANE_INSTRUMENTS),
      .SLICE_W   (LANE_INSTR_W),
      .SLICES    (1),
      .FLOPS_ONLY(1'b1)
  ) u_table (
      .clk  (clk),
      .ce   (table_write || port.table_read),
      .we   (table_write),
      .addr (table_write ? table_write_index : port.table_instr[INSTR_BITS-1:0]),
      .wdata(table_write_entry),
      .rdata(table_rdata)
  );

  assign port.table_entry = table_rdata;

endmodule
