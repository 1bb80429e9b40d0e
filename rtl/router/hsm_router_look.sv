// ============================================================================
// hsm_router_look.sv : walk lookahead of usable flags and phases
// ============================================================================

module hsm_router_look
  import hsm_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [NUM_INSTRUMENTS-1:0]      usable,
    input  logic [NUM_INSTRUMENTS-1:0][1:0] phase,
    input  logic [        INSTR_W-1:0]      index,
    input  logic [        INSTR_W-1:0]      index_ahead,
    input  logic                            advance,
    input  logic                            restart,
    input  logic [NUM_INSTRUMENTS-1:0]      related,
    input  logic                            flag_write,
    output logic                            look_usable,
    output logic [                1:0]      look_phase,
    output logic                            look_related,
    output logic                            look_valid
);

  logic       here_usable;
  logic [1:0] here_phase;
  logic       here_related;
  logic       ahead_usable;
  logic [1:0] ahead_phase;
  logic       ahead_related;
  logic       walk_advanced;
  logic       walk_restarted;

  // The walk reads the usable flag and phase of its index from registers,
  // so the 1,024-way selections end in flops and not in the RAM enable.
  // Each cycle the entries at the index and at the index plus one, both
  // walk registers, are registered, and the move of the index in that cycle
  // picks one of them, or entry 0 after a restart. A table write makes
  // them stale for one cycle, in which the walk waits. LANE_ENABLE changes
  // only while the engine is stopped, so it needs no such wait.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      here_usable    <= 1'b0;
      here_phase     <= PHASE_CLOSED;
      here_related   <= 1'b0;
      ahead_usable   <= 1'b0;
      ahead_phase    <= PHASE_CLOSED;
      ahead_related  <= 1'b0;
      walk_advanced  <= 1'b0;
      walk_restarted <= 1'b0;
      look_valid     <= 1'b0;
    end else begin
      if (usable[index] != here_usable) begin
        here_usable <= usable[index];
      end
      if (phase[index] != here_phase) begin
        here_phase <= phase[index];
      end
      if (related[index] != here_related) begin
        here_related <= related[index];
      end
      if (usable[index_ahead] != ahead_usable) begin
        ahead_usable <= usable[index_ahead];
      end
      if (phase[index_ahead] != ahead_phase) begin
        ahead_phase <= phase[index_ahead];
      end
      if (related[index_ahead] != ahead_related) begin
        ahead_related <= related[index_ahead];
      end
      if (advance != walk_advanced) begin
        walk_advanced <= advance;
      end
      if (restart != walk_restarted) begin
        walk_restarted <= restart;
      end
      if (look_valid == flag_write) begin
        look_valid <= !flag_write;
      end
    end
  end

  assign look_usable  = walk_restarted ? usable[0] : walk_advanced ? ahead_usable : here_usable;
  assign look_phase   = walk_restarted ? phase[0] : walk_advanced ? ahead_phase : here_phase;
  assign look_related = walk_restarted ? related[0] : walk_advanced ? ahead_related : here_related;

endmodule
