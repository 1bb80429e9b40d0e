=========
Registers
=========

1 Design
========

The register block (``hsm_csr``) is an APB4 completer with 32-bit
registers at 12-bit byte addresses. It holds the settings of every unit,
gives indirect windows into the 16 session tables and the instrument table,
and counts engine events in 64-bit counters. The register header
``sw/hsm_regs.h`` gives every offset, field mask and reset value below.

A transfer is decoded in its setup phase, and its write takes effect at the
end of that cycle. PREADY is high in the first access cycle for every
transfer except a table command (SESS_CMD or INSTR_CMD of 1 or 2), which
holds PREADY low until the table has acknowledged. PREADY is low during
reset. PPROT is ignored. Writes honour PSTRB per byte. Unused bits read as
zero and ignore writes.

A transfer completes with PSLVERR and no effect in the following cases:

* an address that is not in the map, or not 32-bit aligned;
* INSTR_CMD written with 2 while the engine is not stopped;
* KILL_SESSION written while an earlier kill request is still pending.

A write to a read-only register is ignored without error, and a
write-only register reads as zero.

The engine is stopped when CTRL.RUN is low and the sequencer, the router,
the merger and every ingress port report idle. STATUS.IDLE shows exactly
this condition. The journal writer is not part of it, because it may still
be writing records after everything else has drained, and JRN_COMMIT shows
its progress.

2 Register Map
==============

The register map, with offsets, fields, access and reset values, is given
in the Hongshui-ME Interface specification, section "Registers", and in
``sw/hsm_regs.h``. STATUS reads 1 once every unit reports idle after
reset. NEXT_SEQ, JRN_COMMIT and JRN_STATUS show unit status and read 0
after reset because the units reset their own values.

3 Settings
==========

Every setting drives its ``hsm_cfg_if`` signal directly from the register.
The two pulses of the block last one cycle and follow the write by one
cycle. The following table gives them.

.. table:: Pulses

   ================ =========================================================
   Pulse            Cause
   ================ =========================================================
   seq_base_load    Write to SEQ_BASE_HI while the engine is stopped. The
                    sequencer takes {SEQ_BASE_HI, SEQ_BASE_LO}
   jrn_retry        Write to JRN_RETRY with bit 0 set and PSTRB[0] high
   ================ =========================================================

A write to KILL_SESSION raises ``kill_req`` for the port in bits 11:8 of the
session and sets ``kill_session``. The request stays high until that port
raises its ``kill_ack``. Only one kill is pending at a time. The ingress
units do not inject the kill yet, so a second KILL_SESSION write fails with
PSLVERR until they do.

LANE_ENABLE must change only while the engine is stopped, because the
router leaves a disabled lane out of every broadcast. The block does not
enforce this.

4 Table Windows
===============

A session table command uses SESS_INDEX to pick the port (bits 11:8) and
the entry (bits 7:0). Command 2 writes SESS_DATA0 to SESS_DATA3 and
SESS_FLAGS into the entry, and command 1 reads the entry into the same
registers. The instrument table works the same way with INSTR_INDEX,
INSTR_BASE, INSTR_REF and INSTR_INFO. A command sets the request of the
table in the cycle after the setup phase and holds it until the table
acknowledges, and PREADY follows the acknowledge by one cycle. A table
command therefore takes at least one wait state. Commands 0 and 3 complete
at once and do nothing.

An instrument write is refused unless the engine is stopped. A session
write is allowed during traffic and takes effect at no defined sequence
number. The local index of an instrument must be below the lane size of the
build (256 full size, 64 reduced), which the block does not check.

The following table gives how the window registers map onto the table
words.

.. table:: Table words

   ============ ============= ===========================================
   Table        Word bits     Registers
   ============ ============= ===========================================
   Session      127:0         SESS_DATA3 to SESS_DATA0
   Session      130           SESS_FLAGS[0] configured
   Session      129           SESS_FLAGS[1] enabled
   Session      128           SESS_FLAGS[2] killed
   Instrument   1:0           INSTR_INFO[1:0] lane
   Instrument   9:2           INSTR_INFO[9:2] local index
   Instrument   41:10         INSTR_BASE
   Instrument   73:42         INSTR_REF
   Instrument   75:74         INSTR_INFO[11:10] phase
   Instrument   76            INSTR_INFO[12] configured
   ============ ============= ===========================================

5 64-Bit Values
===============

NEXT_SEQ, JRN_COMMIT and the counters are read as LO then HI. Reading LO
latches the HI half of the same pair, and a later read of that HI returns
the latched half, so the two reads give one consistent value. A HI read of
any other pair returns its current high half. Each counter counts its low
half in one 32-bit adder, and the high half takes an increment prepared
in advance when the low half wraps, so a pair read at the moment of a wrap
is exact. Each ``hsm_stat_if`` event is registered before it is counted,
so a read in the setup phase of cycle s returns the events of the cycles
before s - 1.

6 Verification
==============

The unit testbench (``dv/unit/csr``) drives APB transfers with random gaps
and strobes against a register model written from the map above, and
answers the table requests with models that acknowledge after 0 to 6
cycles. A bound checker (``hsm_csr_chk``) asserts PREADY low after a reset
cycle, PREADY only in an access phase, held table requests, one kill
request at a time and single-cycle pulses. The following table gives the
tests.

.. table:: Register tests

   ============== ==================================================================
   Test           Content
   ============== ==================================================================
   csr_regs       Reset value of every register, 400 random writes with strobes and
                  read-back, every setting output, STATUS and the stopped condition,
                  seq_base_load and jrn_retry pulses, 300 unmapped or unaligned
                  accesses, kill requests
   csr_tables     300 session and 200 instrument window commands with random
                  acknowledge delays, refused instrument writes while running or not
                  idle, unknown commands
   csr_counters   Random events on every counter with LO and HI reads, counters
                  preloaded near a wrap of the low half, reads at every distance
                  from a wrap
   csr_reset      Reset during a table command 20 times, then an access in the first
                  cycle after reset and a full read-back of the reset values
   ============== ==================================================================

All tests pass on seeds 1 to 3, with no wait state on any transfer but the
table commands. The counter preload writes the counter flops from the
testbench, because a real wrap takes 2^32 events.
