// ============================================================================
// hsm_csr_chk.sv : APB completer, table window and mirror checks
// ============================================================================

module hsm_csr_chk
  import hsm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic                           pready,
    input logic                           pslverr,
    input logic [          NUM_PORTS-1:0] sess_req,
    input logic [          NUM_PORTS-1:0] sess_ack,
    input logic                           sess_write,
    input logic [          SESSION_W-1:0] sess_index,
    input logic                           instr_req,
    input logic                           instr_ack,
    input logic                           instr_write,
    input logic [            INSTR_W-1:0] instr_index,
    input logic [          NUM_PORTS-1:0] kill_req,
    input logic [          NUM_PORTS-1:0] kill_ack,
    input logic                           seq_base_load,
    input logic                           jrn_retry,
    input logic                           run,
    input logic                           stopped,
    input logic [                    1:0] mir_mode,
    input logic                           mir_quiet,
    input logic [MIR_INTERVAL_LOG2_W-1:0] mir_interval,
    input logic [         MIR_IDLE_W-1:0] mir_idle,
    input logic                           mir_detach,
    input logic                           mir_failover,
    input logic                           mir_started,
    input logic                           mir_in_flight
);

  // ==========================================================================
  // APB completer
  // ==========================================================================

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else $error("PREADY or PSLVERR high in reset");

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
      {pready, sess_req, instr_req, kill_req, seq_base_load, jrn_retry, mir_mode, mir_detach,
       mir_failover}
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

  // ==========================================================================
  // Mirror settings
  // ==========================================================================

  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mir_mode != 2'd3)
  else $error("mirror mode 3");

  a_interval_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mir_interval >= 5'd2) && (mir_interval <= 5'd16))
  else $error("mirror interval %0d outside 2 to 16", mir_interval);

  a_idle_min :
  assert property (@(posedge clk) disable iff (!rst_n) mir_idle >= 16'd3)
  else $error("mirror idle %0d below 3", mir_idle);

  a_detach_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mir_detach |=> !mir_detach)
  else $error("mir_detach longer than one cycle");

  a_failover_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) mir_failover |=> !mir_failover)
  else $error("mir_failover longer than one cycle");

  a_detach_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(mir_detach && mir_failover))
  else $error("detach and failover together");

  // A primary leaves only for OFF, and exactly then detach pulses
  a_primary_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_mode == MIR_PRIMARY |=> (mir_mode inside {MIR_PRIMARY, MIR_OFF}) &&
      (mir_detach == (mir_mode == MIR_OFF)))
  else $error("primary left other than by detach");

  a_detach_from_primary :
  assert property (@(posedge clk) disable iff (!rst_n) mir_mode != MIR_PRIMARY |=> !mir_detach)
  else $error("mir_detach without a primary to detach");

  a_detach_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_mode == MIR_PRIMARY |=> !mir_detach || ($stable(mir_quiet) && $stable(mir_interval)))
  else $error("detach changed more than the mode");

  // A standby leaves only by failover, with RUN low and no record in
  // flight, and failover clears QUIET
  a_standby_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_mode == MIR_STANDBY |=> mir_failover == (mir_mode != MIR_STANDBY))
  else $error("standby left without failover, or failover without a mode change");

  a_failover_from_standby :
  assert property (@(posedge clk) disable iff (!rst_n) mir_mode != MIR_STANDBY |=> !mir_failover)
  else $error("mir_failover without a standby");

  a_failover_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mir_mode == MIR_STANDBY) && (run || mir_in_flight) |=> mir_mode == MIR_STANDBY)
  else $error("failover taken with RUN high or a record in flight");

  a_failover_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_mode == MIR_STANDBY |=> !mir_failover || (!mir_quiet && $stable(mir_interval)))
  else $error("failover left QUIET set or changed INTERVAL");

  // Leaving OFF needs a stopped engine that has not started
  a_off_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mir_mode == MIR_OFF) && (!stopped || mir_started) |=> mir_mode == MIR_OFF)
  else $error("OFF left while running or after the engine started");

  // Settings other than the mode change only while stopped
  a_settings_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stopped |=> $stable(mir_interval) && $stable(mir_idle) &&
      ($stable(mir_quiet) || mir_failover))
  else $error("mirror setting changed while not stopped");

endmodule
