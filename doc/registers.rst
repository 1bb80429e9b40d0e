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

The following table gives the map. Reset values are 0 unless given.

.. table:: Register map

   ======= ================== ====== ========== ===========================================
   Offset  Name               Access Reset      Fields
   ======= ================== ====== ========== ===========================================
   0x000   ID                 RO     0x48534D45 Block identifier
   0x004   CTRL               RW     0          [0] RUN
   0x008   STATUS             RO     note 1     [0] IDLE, [1] JRN_ERROR
   0x00C   PORT_ENABLE        RW     0          [15:0] one bit per port
   0x010   LANE_ENABLE        RW     0          [3:0] one bit per lane, bits at or above
                                                NUM_LANES read as 0
   0x014   HOLD_WINDOW        RW     0          [12:0] ns
   0x018   MAX_QUANTITY       RW     0xFFFF     [15:0]
   0x020   SEQ_BASE_LO        RW     0          Sequence number of the next release, bits
                                                31:0
   0x024   SEQ_BASE_HI        RW     0          Bits 63:32. A write while stopped loads
                                                the sequencer
   0x028   NEXT_SEQ_LO        RO     note 2     Next sequence number, bits 31:0
   0x02C   NEXT_SEQ_HI        RO     note 2     Bits 63:32
   0x030   JRN_BASE_LO        RW     0          [31:12] ring base address bits 31:12
   0x034   JRN_BASE_HI        RW     0          [15:0] ring base address bits 47:32
   0x038   JRN_PAGES_LOG2     RW     0          [4:0] ring of 2^n pages
   0x03C   JRN_IDLE_FLUSH     RW     64         [15:0] idle cycles before a partial burst
   0x040   JRN_COMMIT_LO      RO     note 2     Records committed, bits 31:0
   0x044   JRN_COMMIT_HI      RO     note 2     Bits 63:32
   0x048   JRN_CONSUMER_LO    RW     0          Records read by software, bits 31:0
   0x04C   JRN_CONSUMER_HI    RW     0          Bits 63:32. A write applies both halves
   0x050   JRN_STATUS         RO     note 2     [0] ERROR, [7:4] FAILED bursts
   0x054   JRN_RETRY          WO     ..         [0] write 1 to retry failed bursts
   0x060   KILL_SESSION       WO     ..         [11:0] session to kill
   0x080   SESS_INDEX         RW     0          [11:0] session, [11:8] is its port
   0x084   SESS_DATA0         RW     0          Session entry bits 31:0
   0x088   SESS_DATA1         RW     0          Session entry bits 63:32
   0x08C   SESS_DATA2         RW     0          Session entry bits 95:64
   0x090   SESS_DATA3         RW     0          Session entry bits 127:96
   0x094   SESS_FLAGS         RW     0          [0] configured, [1] enabled, [2] killed
   0x098   SESS_CMD           WO     ..         [1:0] 1 read entry, 2 write entry
   0x0A0   INSTR_INDEX        RW     0          [9:0] instrument
   0x0A4   INSTR_BASE         RW     0          Band base price, signed
   0x0A8   INSTR_REF          RW     0          Reference price, signed
   0x0AC   INSTR_INFO         RW     0          [1:0] lane, [9:2] local index,
                                                [11:10] phase, [12] configured
   0x0B0   INSTR_CMD          WO     ..         [1:0] 1 read entry, 2 write entry
   0x100   CNT_RELEASED       RO     0          Messages released, LO at +0, HI at +4
   0x108   CNT_LATE           RO     0          Late messages
   0x110   CNT_STALL_JOURNAL  RO     0          Cycles a release waited for the journal
   0x118   CNT_STALL_ROUTER   RO     0          Cycles a release waited for the router
   0x120   CNT_REPORTS        RO     0          Execution reports sent
   0x128   CNT_REJECTS        RO     0          Reject reports sent
   0x130   CNT_FILLS          RO     0          Fills
   0x138   CNT_MD_UPDATES     RO     0          Market-data updates sent
   ======= ================== ====== ========== ===========================================

Note 1: STATUS is computed from the unit status, so after reset it reads
1 once every unit reports idle. Note 2: these registers show unit status
and read 0 after reset only because the units reset their own values.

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
