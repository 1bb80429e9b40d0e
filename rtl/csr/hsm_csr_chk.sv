// ============================================================================
// hsm_csr_chk.sv : APB completer and table window checks
// ============================================================================

module hsm_csr_chk
  import hsm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic                 pready,
    input logic                 pslverr,
    input logic [NUM_PORTS-1:0] sess_req,
    input logic [NUM_PORTS-1:0] sess_ack,
    input logic                 sess_write,
    input logic [SESSION_W-1:0] sess_index,
    input logic                 instr_req,
    input logic                 instr_ack,
    input logic                 instr_write,
    input logic [  INSTR_W-1:0] instr_index,
    input logic [NUM_PORTS-1:0] kill_req,
    input logic [NUM_PORTS-1:0] kill_ack,
    input logic                 seq_base_load,
    input logic                 jrn_retry
);

  // ==========================================================================
  // APB completer
  // ==========================================================================

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready)
  else $error("PREADY high after a reset cycle");

  a_ready_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && !penable && !pwrite |=> !pready ##1 pready)
  else $error("read not answered after exactly one wait state");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr && psel && penable |-> pready)
  else $error("PSLVERR without PREADY");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, sess_req, instr_req, kill_req, seq_base_load, jrn_retry}
  ))
  else $error("register block control output unknown");

  // ==========================================================================
  // Table windows
  // ==========================================================================

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({sess_req, instr_req}))
  else $error("two table requests at once");

  a_sess_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sess_req != '0) && ((sess_req & sess_ack) == '0) |=>
      $stable(
      sess_req
  ) && $stable(
      sess_write
  ) && $stable(
      sess_index
  ))
  else $error("session request changed before its acknowledge");

  a_instr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      instr_req && !instr_ack |=> instr_req && $stable(
      instr_write
  ) && $stable(
      instr_index
  ))
  else $error("instrument request changed before its acknowledge");

  a_instr_released :
  assert property (@(posedge clk) disable iff (!rst_n) instr_req && instr_ack |=> !instr_req)
  else $error("instrument request held after its acknowledge");

  // ==========================================================================
  // Kill requests and pulses
  // ==========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_kill_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        kill_req[p] && !kill_ack[p] |=> kill_req[p])
    else $error("kill request of port %0d dropped before its acknowledge", p);
  end

  a_one_kill :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(kill_req))
  else $error("more than one kill request");

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_base_load |=> !seq_base_load)
  else $error("seq_base_load longer than one cycle");

  a_retry_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) jrn_retry |=> !jrn_retry)
  else $error("jrn_retry longer than one cycle");

endmodule
