// ============================================================================
// hsm_sweep_fok.sv : FOK pre-check sums of the sweep
// ============================================================================

module hsm_sweep_fok
  import hsm_pkg::*;
  import hsm_lane_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start_load,
    input  logic                    idle,
    input  logic                    row_read,
    input  logic                    range_load,
    input  logic                    scan,
    input  logic                    scan_step,
    input  logic                    level_start,
    input  logic                    walk,
    input  logic                    check,
    input  logic                    level_end,
    input  logic                    side,
    input  logic   [   LEVEL_W-1:0] first_level,
    input  logic   [   LEVEL_W-1:0] limit,
    input  logic   [NUM_LEVELS-1:0] row_bits,
    input  level_t                  quad_entries[4],
    input  logic   [           1:0] stp,
    input  logic   [    FIRM_W-1:0] firm,
    input  logic   [    FIRM_W-1:0] rec_firm,
    input  logic   [     QTY_W-1:0] rec_open,
    input  logic   [     QTY_W-1:0] rec_visible,
    input  logic   [     QTY_W-1:0] remaining,
    output logic   [           3:0] pick_valid,
    output logic   [   LEVEL_W-1:0] pick_level  [4],
    output logic                    stage_empty,
    output logic                    covered,
    output logic                    cover_met,
    output logic                    sum_met,
    output logic                    same_firm
);

  // ==========================================================================
  // Saturating sums
  // ==========================================================================

  // FOK sums are only compared with a 16-bit quantity, so they stop at
  // 2^16. That keeps every adder of the pre-check at 17 bits.
  localparam int FOK_W = QTY_W + 1;
  localparam logic [FOK_W-1:0] FOK_FULL = FOK_W'(1) << QTY_W;

  function automatic logic [FOK_W-1:0] fok_clip(logic [TOTAL_W-1:0] value);
    return (value[TOTAL_W-1:QTY_W] != '0) ? FOK_FULL : {1'b0, value[QTY_W-1:0]};
  endfunction

  function automatic logic [FOK_W-1:0] fok_add(logic [FOK_W-1:0] a, logic [FOK_W-1:0] b);
    logic [FOK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, FOK_FULL}) ? FOK_FULL : sum[FOK_W-1:0];
  endfunction

  logic [FOK_W-1:0] fok_sum, fok_sum_n;
  logic [FOK_W-1:0] fok_level_sum, fok_level_sum_n;
  logic fok_same_firm, fok_same_firm_n;
  logic [NUM_LEVELS-1:0] fok_row, fok_row_n;
  logic [5:0] fok_stage, fok_stage_n;
  level_t fok_entry[4], fok_entry_n[4];
  logic [FOK_W-1:0] fok_quad, fok_quad_n;
  logic fok_covered, fok_covered_n;
  logic [FOK_W-1:0] fok_cover, fok_cover_n;
  logic [3:0] fok_mask, fok_mask_n;
  logic [FOK_W-1:0] fok_part[4], fok_part_n[4];
  logic [FOK_W-1:0] fok_pair[2], fok_pair_n[2];

  // ==========================================================================
  // Level range and picks
  // ==========================================================================

  // Levels between the best opposite level and the limit
  logic [NUM_LEVELS-1:0] range_mask;
  logic [NUM_LEVELS-1:0] range_q;
  logic [LEVEL_W-1:0] range_low;
  logic [LEVEL_W-1:0] range_high;
  logic [3:0] pick_valid_n;
  logic [LEVEL_W-1:0] pick_level_n[4];

  assign range_low  = (side == SIDE_BUY) ? first_level : limit;
  assign range_high = (side == SIDE_BUY) ? limit : first_level;

  always_comb begin
    for (int i = 0; i < NUM_LEVELS; i++) begin
      range_mask[i] = (LEVEL_W'(i) >= range_low) && (LEVEL_W'(i) <= range_high);
    end
  end

  // The range is held from the row read cycle, so the first pick of the
  // scan waits for no compare
  always_ff @(posedge clk) begin
    if (row_read) begin
      range_q <= range_mask;
    end
  end

  // Lowest occupied level left in each bank, searched in the cycle before
  // its read from the next value of the row
  logic [NUM_LEVELS-1:0] pick_row;

  always_comb begin
    pick_row = fok_row_n;
  end

  for (genvar b = 0; b < 4; b++) begin : g_pick
    logic [NUM_LEVELS/4-1:0] bank_bits;
    logic [LEVEL_W-3:0] bank_index;

    for (genvar k = 0; k < NUM_LEVELS / 4; k++) begin : g_bits
      assign bank_bits[k] = pick_row[4*k+b];
    end

    hsm_lane_find #(
        .WIDTH  (NUM_LEVELS / 4),
        .HIGHEST(1'b0)
    ) u_find (
        .bits (bank_bits),
        .found(pick_valid_n[b]),
        .index(bank_index)
    );

    assign pick_level_n[b] = {bank_index, 2'(b)};
  end

  always_ff @(posedge clk) begin
    if (range_load || scan) begin
      pick_valid <= pick_valid_n;
      pick_level <= pick_level_n;
    end
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  // Without self-trade prevention the level totals decide. One level of
  // each bank is read per cycle, and the totals are added in a pipelined
  // tree behind the reads. With it the records of each level are walked,
  // and fok_cover holds what is covered so far: the passed levels in full
  // and, for cancel-aggressor and cancel-both, the shown quantity ahead on
  // this level. Same-firm quantity is skipped for cancel-resting.
  always_comb begin
    fok_sum_n       = fok_sum;
    fok_level_sum_n = fok_level_sum;
    fok_same_firm_n = fok_same_firm;
    fok_row_n       = fok_row;
    fok_stage_n     = fok_stage;
    fok_covered_n   = fok_covered;
    fok_cover_n     = fok_cover;
    fok_mask_n      = fok_mask;
    fok_part_n      = fok_part;
    fok_pair_n      = fok_pair;
    fok_entry_n     = fok_entry;
    fok_quad_n      = fok_quad;

    if (idle) begin
      fok_sum_n   = '0;
      fok_cover_n = '0;
    end

    // Level totals
    if (range_load) begin
      fok_row_n     = row_bits & range_q;
      fok_stage_n   = '0;
      fok_covered_n = 1'b0;
    end

    if (scan) begin
      fok_covered_n = fok_sum >= FOK_W'(remaining);
    end

    if (scan_step) begin
      for (int b = 0; b < 4; b++) begin
        if (pick_valid[b]) begin
          fok_row_n[pick_level[b]] = 1'b0;
        end
      end
      fok_stage_n = {fok_stage[4:0], pick_valid != '0};
      fok_mask_n  = pick_valid;
      for (int b = 0; b < 4; b++) begin
        fok_entry_n[b] = fok_mask[b] ? quad_entries[b] : '0;
        fok_part_n[b]  = fok_add(fok_clip(fok_entry[b].visible), fok_clip(fok_entry[b].hidden));
      end
      fok_pair_n[0] = fok_add(fok_part[0], fok_part[1]);
      fok_pair_n[1] = fok_add(fok_part[2], fok_part[3]);
      fok_quad_n    = fok_add(fok_pair[0], fok_pair[1]);
      if (fok_stage[4]) begin
        fok_sum_n = fok_add(fok_sum, fok_quad);
      end
    end

    // Record walk
    if (level_start) begin
      fok_level_sum_n = '0;
    end

    if (walk) begin
      fok_same_firm_n = rec_firm == firm;
      if (stp == STP_RESTING) begin
        if (rec_firm != firm) begin
          fok_sum_n   = fok_add(fok_sum, FOK_W'(rec_open));
          fok_cover_n = fok_add(fok_sum, FOK_W'(rec_open));
        end
      end else if (rec_firm != firm) begin
        fok_cover_n     = fok_add(fok_cover, FOK_W'(rec_visible));
        fok_level_sum_n = fok_add(fok_level_sum, FOK_W'(rec_open));
      end
    end

    if (level_end) begin
      fok_sum_n   = fok_add(fok_sum, fok_level_sum);
      fok_cover_n = fok_add(fok_sum, fok_level_sum);
    end
  end

  assign stage_empty = fok_stage == '0;
  assign covered     = fok_covered;
  assign cover_met   = fok_cover >= FOK_W'(remaining);
  assign sum_met     = fok_sum >= FOK_W'(remaining);
  assign same_firm   = fok_same_firm;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fok_stage <= '0;
    end else if (fok_stage != fok_stage_n) begin
      fok_stage <= fok_stage_n;
    end
  end

  always_ff @(posedge clk) begin
    if (start_load || scan || walk || check) begin
      fok_sum   <= fok_sum_n;
      fok_cover <= fok_cover_n;
    end
  end

  always_ff @(posedge clk) begin
    if (level_start || walk) begin
      fok_level_sum <= fok_level_sum_n;
    end
  end

  always_ff @(posedge clk) begin
    if (walk) begin
      fok_same_firm <= fok_same_firm_n;
    end
  end

  always_ff @(posedge clk) begin
    if (range_load || scan) begin
      fok_row     <= fok_row_n;
      fok_covered <= fok_covered_n;
    end
  end

  always_ff @(posedge clk) begin
    if (scan) begin
      fok_mask  <= fok_mask_n;
      fok_part  <= fok_part_n;
      fok_pair  <= fok_pair_n;
      fok_entry <= fok_entry_n;
      fok_quad  <= fok_quad_n;
    end
  end

endmodule
