// ============================================================================
// hsm_mirror_digest_crc.sv : CRC-64 of one beat a cycle
// ============================================================================

module hsm_mirror_digest_crc
  import hsm_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic [BEAT_W-1:0] data,
    output logic              term_valid,
    input  logic              restart,
    input  logic              zero,
    input  logic              drop,
    output logic [ CRC_W-1:0] crc
);

  // ==========================================================================
  // Transition matrices
  // ==========================================================================

  // One bit of the serial CRC, most significant bit first
  function automatic logic [CRC_W-1:0] crc_step(logic [CRC_W-1:0] state);
    return {state[CRC_W-2:0], 1'b0} ^ (state[CRC_W-1] ? CRC64_POLY : '0);
  endfunction

  // Row r lists the beat bits that reach state bit r when a beat is shifted
  // in from state zero. Beat bit j enters with j beat bits after it.
  function automatic logic [CRC_W-1:0][BEAT_W-1:0] data_rows();
    logic [CRC_W-1:0][BEAT_W-1:0] rows;
    logic [CRC_W-1:0]             column;
    for (int r = 0; r < CRC_W; r++) begin
      rows[r] = '0;
    end
    column = CRC64_POLY;
    for (int j = 0; j < BEAT_W; j++) begin
      for (int r = 0; r < CRC_W; r++) begin
        rows[r][j] = column[r];
      end
      column = crc_step(column);
    end
    return rows;
  endfunction

  // Row r lists the state bits that reach state bit r over one beat of zeros
  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_rows();
    logic [CRC_W-1:0][CRC_W-1:0] rows;
    logic [CRC_W-1:0]            column;
    for (int r = 0; r < CRC_W; r++) begin
      rows[r] = '0;
    end
    for (int i = 0; i < CRC_W; i++) begin
      column    = '0;
      column[i] = 1'b1;
      for (int j = 0; j < BEAT_W; j++) begin
        column = crc_step(column);
      end
      for (int r = 0; r < CRC_W; r++) begin
        rows[r][i] = column[r];
      end
    end
    return rows;
  endfunction

  localparam logic [CRC_W-1:0][BEAT_W-1:0] DATA_ROWS = data_rows();
  localparam logic [CRC_W-1:0][CRC_W-1:0] STATE_ROWS = state_rows();

  // ==========================================================================
  // Data term, a stage ahead
  // ==========================================================================

  logic [CRC_W-1:0] term;
  logic [CRC_W-1:0] term_next;

  always_comb begin
    for (int r = 0; r < CRC_W; r++) begin
      term_next[r] = ^(data & DATA_ROWS[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else if (term_valid || load || drop) begin
      term_valid <= load && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (load && !drop) begin
      term <= term_next;
    end
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  logic [CRC_W-1:0] state_next;

  always_comb begin
    for (int r = 0; r < CRC_W; r++) begin
      state_next[r] = (^(crc & STATE_ROWS[r])) ^ term[r];
    end
  end

  // A restart takes the term alone, because each interval starts from zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= '0;
    end else if (zero || drop) begin
      crc <= '0;
    end else if (term_valid) begin
      crc <= restart ? term : state_next;
    end
  end

endmodule
