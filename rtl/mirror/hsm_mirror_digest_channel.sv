// ============================================================================
// hsm_mirror_digest_channel.sv : one output channel's interval CRC and count
// ============================================================================

module hsm_mirror_digest_channel
  import hsm_pkg::*;
#(
    parameter int SLOTS = 4,
    parameter int PTR_W = $clog2(SLOTS) + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   take,
    input  logic [     BEAT_W-1:0] beat,
    input  logic [      SEQ_W-1:0] slot_last  [SLOTS],
    input  logic [      PTR_W-1:0] head,
    input  logic [      PTR_W-1:0] tail,
    input  logic                   close,
    input  logic                   clear,
    output logic                   close_ready,
    output logic [      CRC_W-1:0] head_crc,
    output logic [MIR_BEATS_W-1:0] head_beats,
    output logic [      PTR_W-1:0] position
);

  localparam int SLOT_INDEX_W = $clog2(SLOTS);

  typedef struct packed {
    logic [CRC_W-1:0]       crc;
    logic [MIR_BEATS_W-1:0] beats;
  } result_t;

  // ==========================================================================
  // CRC engine
  // ==========================================================================

  logic                   term_valid;
  logic                   restart;
  logic                   zero;
  logic [      CRC_W-1:0] crc;
  logic [MIR_BEATS_W-1:0] beats;
  logic [      SEQ_W-1:0] term_seq;

  hsm_mirror_digest_crc u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (take),
      .data      (beat),
      .term_valid(term_valid),
      .restart   (restart),
      .zero      (zero),
      .drop      (clear),
      .crc       (crc)
  );

  // Global sequence number of the beat in the term stage
  always_ff @(posedge clk) begin
    if (take) begin
      term_seq <= beat[2*SEQ_W-1:SEQ_W];
    end
  end

  // ==========================================================================
  // Interval of the beat in the term stage
  // ==========================================================================

  // The channel accumulates the interval at position, which runs from the
  // boundary queue head to its tail (the interval not yet bounded). Beats
  // come in sequence order, so a beat after the last sequence number of its
  // position ends that interval on this channel and of every later bounded
  // one it passes. Their results wait in the slots for the close. The
  // compares run side by side, each against its slot register, and take
  // the order from the sign of the difference, as the numbers wrap.
  logic    [       PTR_W-1:0] window;
  logic    [       SLOTS-1:0] passed;
  logic    [       PTR_W-1:0] advance;
  logic    [SLOT_INDEX_W-1:0] offset    [SLOTS];
  result_t                    result    [SLOTS];
  logic    [       SLOTS-1:0] done;
  logic    [SLOT_INDEX_W-1:0] head_slot;

  assign window = tail - position;

  always_comb begin
    advance = '0;
    for (int s = 0; s < SLOTS; s++) begin
      offset[s] = SLOT_INDEX_W'(s) - position[SLOT_INDEX_W-1:0];
      passed[s] = term_valid && (PTR_W'(offset[s]) < window) && seq_before(slot_last[s], term_seq);
      advance   = advance + PTR_W'(passed[s]);
    end
  end

  assign restart     = passed[position[SLOT_INDEX_W-1:0]];
  assign head_slot   = head[SLOT_INDEX_W-1:0];

  // The head closes from its slot once the channel has passed it, or else
  // from the running state once no beat is left in the term stage
  assign close_ready = done[head_slot] || ((position == head) && !term_valid);
  assign head_crc    = done[head_slot] ? result[head_slot].crc : crc;
  assign head_beats  = done[head_slot] ? result[head_slot].beats : beats;
  assign zero        = close && !done[head_slot];

  // ==========================================================================
  // Position, count and slot results
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      position <= '0;
      beats    <= '0;
    end else if (zero) begin
      position <= position + 1'b1;
      beats    <= '0;
    end else if (term_valid) begin
      position <= position + advance;
      beats    <= restart ? MIR_BEATS_W'(1) : beats + 1'b1;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        done[s] <= 1'b0;
      end else if (passed[s] || (close && (head_slot == SLOT_INDEX_W'(s)))) begin
        done[s] <= passed[s];
      end
    end

    // A passed interval other than the running one had no beat here
    always_ff @(posedge clk) begin
      if (passed[s]) begin
        result[s] <= (offset[s] == '0) ? {crc, beats} : '0;
      end
    end
  end

endmodule
