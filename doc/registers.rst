=========
Registers
=========

1 Design
========

The register block (``hsm_csr``) is an APB4 completer with 32-bit
registers at 12-bit byte addresses. It holds the settings of every unit,
gives indirect windows into the 16 session tables and the instrument table,
and counts engine events in 64-bit counters. The register header
``sw/hsm_regs.h`` gives every offset, field mask and reset value below. The
table windows are placed in ``hsm_csr_tables`` and the counters in
``hsm_csr_counters``, both inside ``hsm_csr``.

A write below 0x200 is decoded in its setup phase, takes effect at the end
of that cycle and completes in the first access cycle. Each register
merges the byte strobes over its own value. Every other transfer decodes
its address in the setup phase into one select flop for each of the 103
64-bit values and 38 registers that can be read, ORs the selected values
in the first access cycle and completes in the second, so it takes exactly
one wait state. The setup phase thus holds only compares of the address
with constants, and the wait state only the OR of the selected values. A table command (SESS_CMD or INSTR_CMD of 1 or
2) holds PREADY low until the table has acknowledged. PREADY and PSLVERR
are low in every reset cycle. PPROT is ignored. Writes honour PSTRB per
byte. Unused bits read as zero and ignore writes.

A transfer completes with PSLVERR and no effect in the following cases:

* an address that is not in the map, or not 32-bit aligned;
* INSTR_CMD written with 2 while the engine is not stopped;
* INSTR_CMD written with 2 for an entry that the router refuses under the
  instrument table rules;
* KILL_SESSION written while an earlier kill request is still pending;
* KILL_SESSION written while MIRROR_CTRL.MODE is STANDBY;
* MIRROR_CTRL or MIRROR_IDLE written outside the rules of section 6.

A write to a read-only register is ignored without error, and a
write-only register reads as zero.

The engine is stopped when CTRL.RUN is low and the sequencer, the router,
the merger, every ingress port, the mirror unit (``mir_idle_state``) and
the digest unit (``digest_idle``) report idle. STATUS.IDLE shows exactly
this condition. The journal writer is not part of it, because it may still
be writing records after everything else has drained, and JRN_COMMIT shows
its progress.

2 Register Map
==============

The register map, with offsets, fields, access and reset values, is given
in the Hongshui-ME Interface specification, section "Registers", and in
``sw/hsm_regs.h``. ID holds a block code and a version of the register map,
and the following table gives its fields.

.. table:: ID fields

   ======== ============= ======= ==============================================
   Bits     Field         Value   Meaning
   ======== ============= ======= ==============================================
   31:16    block code    0x4853  Identifies the block
   15:8     major         1       Major version of the register map
   7:0      minor         1       Minor version of the register map
   ======== ============= ======= ==============================================

ID therefore reads 0x48530101 for version 1.1, the release that adds
implied spread matching. STATUS reads 5 (IDLE and JRN_IDLE) after reset,
because STATUS.JRN_IDLE is set while the journal holds no record, buffered
or in flight. NEXT_SEQ, JRN_COMMIT and JRN_STATUS show unit status and
read 0 after reset because the units reset their own values.

3 Settings
==========

Every setting drives its ``hsm_cfg_if`` signal directly from the register.
The pulses of the block last one cycle and follow the write by one cycle,
so a mirror pulse is seen together with the new MIRROR_CTRL.MODE. The
following table gives them.

.. table:: Pulses

   ================ =========================================================
   Pulse            Cause
   ================ =========================================================
   seq_base_load    Write to SEQ_BASE_HI while the engine is stopped. The
                    sequencer takes {SEQ_BASE_HI, SEQ_BASE_LO}
   jrn_retry        Write to JRN_RETRY with bit 0 set and PSTRB[0] high
   mir_detach       MIRROR_CTRL write taken as a detach (section 6)
   mir_failover     MIRROR_CTRL write taken as a failover (section 6)
   ================ =========================================================

A write to JRN_CONSUMER_HI sets ``jrn_consumer_load`` in the cycle after
the write, together with the new ``jrn_consumer``. The flag stays set until
a cycle in which the journal clock runs, which is while ACTIVITY[0] is set
or STATUS.JRN_IDLE is clear, and the journal takes the value in that cycle.
A value written while the journal sleeps is therefore taken when it wakes.

A write to KILL_SESSION raises ``kill_req`` for the port in bits 11:8 of the
session and sets ``kill_session``. The request stays high until that port
raises its ``kill_ack``, once it has injected the kill. Only one kill is
pending at a time, so a second KILL_SESSION write before that completes
with PSLVERR. A standby refuses every KILL_SESSION write, because
an injected kill would exist on the standby alone.

4 Activity Enables
==================

PORT_ENABLE, LANE_ENABLE and the three bits of ACTIVITY drive
``hsm_cfg_if`` directly. A port is stopped by its ingress unit, as the
ingress specification describes. The other units are stopped at the top
level and in the journal writer as the following table gives.

.. table:: Disabled units

   ===================== ==================================================
   Enable                Disabled unit
   ===================== ==================================================
   LANE_ENABLE[l]        The lane sees no command valid and offers no
                         event, and its clock stops, with its RAMs.
   ACTIVITY[0] journal   ``journal_ready`` falls at once, so the sequencer
                         stalls. The writer finishes every burst it holds,
                         retries included, and then its clock stops.
   ACTIVITY[1] reports   RPT_TVALID and the merger's report ready are held
                         low, so the merger stalls.
   ACTIVITY[2] market    MD_TVALID and the merger's market-data ready are
   data                  held low, so the merger stalls.
   ===================== ==================================================

Each clock is stopped by an ``hsm_clock_gate``, a latch-based gate model
that stands for the library cell. The gate is open while ``rst_n`` is low,
so a disabled unit still takes the synchronous reset. A lane clock also
runs in the cycle of an instrument table write to that lane and the cycle
after it, because the lane writes its table copy one cycle after the
request. A beat that a channel already offers stays offered until it is
taken, even after its enable clears, so a stream never withdraws TVALID.

The following table gives the rule for changing each enable.

.. table:: Changing an enable

   ============== ===========================================================
   Enable         Rule
   ============== ===========================================================
   PORT_ENABLE    Any time, with the effect given in the ingress section of
                  the specification.
   LANE_ENABLE    Only while the engine is stopped (STATUS.IDLE), because
                  the router leaves a disabled lane out of every broadcast.
                  The block does not enforce this.
   ACTIVITY       Set at any time, which is how a run stalled at a disabled
                  unit resumes. Cleared only while the engine is stopped.
                  Clearing a bit at another time also loses nothing,
                  because the journal drains first and an offered beat
                  stays offered, but the stall then falls at no defined
                  message.
   ============== ===========================================================

A disabled unit loses nothing and stalls the engine behind it.

5 Table Windows
===============

A session table command uses SESS_INDEX to pick the port (bits 11:8) and
the entry (bits 7:0). Command 2 writes SESS_DATA0 to SESS_DATA3 and
SESS_FLAGS into the entry, and command 1 reads the entry into the same
registers. The instrument table works the same way with INSTR_INDEX,
INSTR_BASE, INSTR_REF, INSTR_INFO and INSTR_LEGS. A command sets the
request of the table in the cycle after the setup phase and holds it until
the table
acknowledges, and PREADY follows the acknowledge by one cycle. A table
command therefore takes at least one wait state. The index and data
registers are copied into the request as it is set, so the request fields
keep their values between commands. Commands 0 and 3 complete at once and
do nothing. The router grants an instrument command its table RAM in the
cycle of the request, so an instrument read takes the same wait states
while messages flow as while the engine is stopped, whatever the
backpressure on the outputs. A write of an entry in a relation or of a new
spread waits for the checks and writes of the router, and the wait states
of each case are given in the Interface specification, section "Register
access timing".

An instrument write is refused unless the engine is stopped. A session
write is allowed during traffic and takes effect at no defined sequence
number. The local index of an instrument must be below the lane size of the
build (256 full size, 64 reduced), which the block does not check.

The rules of spreads and relations are checked by the router, which holds
the table. The block refuses an instrument write itself only while the
engine is not stopped, with code RUNNING and no table access. Every other
write goes to the router, which returns its outcome on ``instr_status`` of
``hsm_cfg_if`` with the acknowledge. The block completes the write with
PSLVERR when the outcome is not OK and keeps the outcome in INSTR_STATUS
until the next write of 2. The codes and rules are given in the Interface
specification, section "Registers". The link valid bits of INSTR_INFO are
read-only and change only with a read, so a write of INSTR_INFO leaves them
as the last read left them. A write sends link valid 0 to the router,
which sets the links itself.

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
   Instrument   76            INSTR_INFO[13] kind
   Instrument   86:77         INSTR_LEGS[9:0] link 0
   Instrument   96:87         INSTR_LEGS[25:16] link 1
   Instrument   98:97         INSTR_INFO[15:14] link valid, read only
   Instrument   99            INSTR_INFO[12] configured
   ============ ============= ===========================================

6 Mirror Registers
==================

The mirror registers set the role of the engine in a hot-standby pair and
report the link and the digest compare. MIRROR_CTRL and MIRROR_IDLE drive
the ``mir_*`` settings of ``hsm_cfg_if`` from their registers, and the
status registers show the values that the mirror and digest units return,
without a register in between. The mode rules are placed in
``hsm_csr_mirror`` inside ``hsm_csr``. The following table gives the
registers.

.. table:: Mirror registers

   ====== ===================== ====== ====== ==================================== =====
   Offset Register              Access Bits   Field                                Reset
   ====== ===================== ====== ====== ==================================== =====
   0x0C0  MIRROR_CTRL           RW     1:0    MODE: 0 OFF, 1 PRIMARY, 2 STANDBY    0
   0x0C0  MIRROR_CTRL           RW     4      QUIET                                0
   0x0C0  MIRROR_CTRL           RW     12:8   INTERVAL, log2 of the records in an  8
                                              interval, 2 to 16
   0x0C4  MIRROR_IDLE           RW     15:0   Cycles without a release that close  64
                                              an interval, at least 3
   0x0C8  MIRROR_STATUS         RO     9:0    Status fields, next table            0
   0x0CC  MIRROR_FAIL_INTERVAL  RO     31:0   Number of the first interval that    0
                                              mismatched
   0x0D0  MIRROR_FAIL_FIRST_LO  RO     31:0   Its first sequence number, low half  0
   0x0D4  MIRROR_FAIL_FIRST_HI  RO     31:0   Its first sequence number, high half 0
   0x0D8  MIRROR_FAIL_LAST_LO   RO     31:0   Its last sequence number, low half   0
   0x0DC  MIRROR_FAIL_LAST_HI   RO     31:0   Its last sequence number, high half  0
   0x0E0  MIRROR_LAST_COMPARED  RO     31:0   Number of the last interval compared 0
   ====== ===================== ====== ====== ==================================== =====

The following table gives the fields of MIRROR_STATUS. LINK_ERROR, its
cause and the two mismatch bits are sticky until reset.

.. table:: MIRROR_STATUS fields

   ===== ============= ============================================================
   Bits  Field         Meaning
   ===== ============= ============================================================
   0     LINK_ERROR    The standby has seen a link error
   3:1   LINK_CAUSE    The first link error: 0 none, 1 unknown kind, 2 boundary
                       out of order, 3 digest out of order, 4 boundary sequence
                       number differs
   4     MISMATCH_RPT  An interval's execution reports differed
   5     MISMATCH_MD   An interval's market data differed
   6     COMPARED      At least one interval has been compared
   7     IN_FLIGHT     A record accepted from mirror in is not yet released
   8     HELD          A standby with QUIET set holds an output beat
   9     STARTED       A message was released or a record taken since reset
   ===== ============= ============================================================

The failure registers are loaded once, at the first mismatch, and hold
until reset. They are therefore plain registers and do not use the latch of
section 7. Status and counters can be read in every mode.

A MIRROR_CTRL write is judged on the value after the byte strobes are
merged. With M the mode held and N the mode written, the first row of the
following table that matches the write decides it.

.. table:: Mirror write rules

   ============= ================================== ==================================
   Write         Taken when                         Effect
   ============= ================================== ==================================
   Detach        M is PRIMARY and N is OFF, at any  MODE becomes OFF, QUIET and
                 time                               INTERVAL are kept, ``mir_detach``
                                                    pulses
   Failover      M is STANDBY, N is PRIMARY or OFF, MODE becomes N, QUIET clears,
                 CTRL.RUN is low and                INTERVAL is kept,
                 MIRROR_STATUS.IN_FLIGHT is clear   ``mir_failover`` pulses
   Setting       Any other MIRROR_CTRL write, when  MODE, QUIET and INTERVAL take the
                 the engine is stopped, N is not 3, written value
                 INTERVAL is 2 to 16, and N equals
                 M or M is OFF with STARTED clear
   MIRROR_IDLE   The engine is stopped and the      The register takes the value
                 value is at least 3
   KILL_SESSION  MODE is not STANDBY and no kill    Section 3
                 is pending
   ============= ================================== ==================================

A write that no row takes completes with PSLVERR and changes nothing. A
change from PRIMARY to STANDBY is therefore always refused, and leaving OFF
after the first message needs a reset of the engine. Failover does not wait
for STATUS.IDLE, because a standby with QUIET set lets its held beats leave
only after the failover. MIRROR_IDLE values below 3 are refused, because an
idle close after every record at full rate would need more than one link
beat a cycle.

7 Counters and 64-Bit Values
============================

NEXT_SEQ, JRN_COMMIT and the counters are read as LO then HI. Reading LO
latches the HI half of the same pair, and a later read of that HI returns
the latched half, so the two reads give one consistent value. One latch
serves every pair, so a HI read of any other pair than the last LO read
returns its current high half. Each counter counts its low half in one
32-bit adder, and the high half takes an increment prepared in advance
when the low half wraps, so a pair read at the moment of a wrap is exact.
Each event is registered before it is counted, and a read takes its value
in its wait state, so a read whose setup phase is in cycle s returns the
events of the cycles before s. Every counter is cleared by ``rst_n``.

The event registers of all counters load under one enable, which is set
while any event is present or registered, so they share one clock gate that
stays shut while no event is pending. Each counter has an ``hsm_clock_gate``
of its own, opened by its registered event and by reset, so its 97 flops
are clocked only on the cycles in which it counts. Synthesis would
otherwise turn the conditional increment into toggle flops with one enable
a bit, which it leaves without a clock gate. The prepared increment of the
high half is therefore refreshed at the first step after a wrap rather
than in the cycle after it.

In the heartbeat test of ``make activity`` (one-lane netlist, 512 cycles,
no events) no counter or event flop of the block is clocked. The 14 flops
of the block that are clocked in every cycle are one-bit flags of the
transfer control, the table requests, the pulses and CTRL.RUN, because
synthesis gives a register of one bit no clock gate. That run predates the
mirror registers, whose two pulse flops are one-bit flags of the same kind
and have not been measured.

The following table gives the source of each port and lane counter. The
lane events are counted at the top level when the merger takes them from
the lane.

.. table:: Counter sources

   ============== ============================================================
   Counter        Source
   ============== ============================================================
   ACCEPTED       ``queued_accepted`` of the port, one a message queued
   REJECTED       ``queued_rejected`` of the port
   THROTTLED      ``queued_throttled`` of the port
   LATE           Sequencer ``late`` with ``late_port`` equal to the port
   ADDS           Lane event EVT_ACK taken by the merger
   CANCELS        Lane event EVT_CANCELLED taken by the merger
   FILLS          Lane event EVT_FILL, or EVT_IMPLIED with ``aggressor`` set,
                  taken by the merger
   UNCROSSES      Lane event EVT_AUCTION taken by the merger
   RESTING        Order store occupancy, registered
   FREE_SLOTS     ``LANE_SLOTS`` less the registered occupancy
   ============== ============================================================

The five mirror counters follow the engine counters, and each counts one
strobe of ``hsm_stat_if`` as the following table gives.

.. table:: Mirror counters

   ====== ============== ============== ================================================
   Offset Counter        Strobe         Event
   ====== ============== ============== ================================================
   0x140  MIR_RECORDS    mir_record     A record released to mirror out (PRIMARY), or
                                        released from mirror in (STANDBY)
   0x148  MIR_INTERVALS  mir_interval   An interval closed by the digest unit
   0x150  MIR_COMPARED   mir_compared   An interval compared, equal or not
   0x158  MIR_DISCARDED  mir_discard    A mirror-in beat discarded, in OFF or
                                        PRIMARY, still queued at failover, or after
                                        LINK_ERROR
   0x160  MIR_DROPPED    mir_dropped    An own digest without a partner dropped at
                                        failover
   ====== ============== ============== ================================================

The order store counts a slot from its allocation to its release. An add
that has taken a slot is therefore counted in RESTING from its
acknowledgment until it rests or its slot is freed, and when the lane is
idle RESTING equals the orders in the book. The counters of a lane that
the build does not have are not built and read 0.

8 Verification
==============

The unit testbench (``dv/unit/csr``) drives APB transfers with random gaps
and strobes against a register model written from the map above, and
answers the table requests with models that acknowledge after 0 to 7
cycles, the longest session read of a port under traffic included. Its
counter model counts the events it drives with the lag given in section 7,
and checks every LO and HI read against the values of the
cycle in which the read takes its value and the latch rule. The testbench
also runs as a one-lane build (``tb_csr_one_lane``) to check that the lanes
the build does not have read 0. A bound checker (``hsm_csr_chk``) asserts
PREADY and PSLVERR low in every reset cycle, PREADY only in an access phase, a read
answered after exactly one wait state, held table requests, one kill
request at a time and single-cycle pulses. For the mirror it asserts that
MODE is never 3, INTERVAL and MIRROR_IDLE stay in range, a primary leaves
only for OFF and exactly then with ``mir_detach``, a standby leaves only
with ``mir_failover`` and never while CTRL.RUN is high or a record is in
flight, failover clears QUIET, detach and failover keep INTERVAL, OFF is
left only while stopped and before STARTED, and no other mirror setting
changes unless the engine is stopped. The mirror write rules of the
testbench model are written from section 6. The following table gives the
tests.

.. table:: Register tests

   ============== ==================================================================
   Test           Content
   ============== ==================================================================
   csr_regs       Reset value of every register, 400 random writes with strobes and
                  read-back (MIRROR_CTRL and MIRROR_IDLE judged by the rule model),
                  every setting output, STATUS and the stopped condition,
                  seq_base_load and jrn_retry pulses, the consumer load held while
                  the journal sleeps and taken once when it wakes, 300 unmapped or
                  unaligned accesses, kill requests
   csr_tables     300 session and 300 instrument window commands with random
                  acknowledge delays, a third of the instrument writes refused by
                  the table with a random code, INSTR_STATUS and PSLVERR of every
                  write, INSTR_LEGS and the read-only link valid bits, refused
                  instrument writes while running (RUNNING) or not idle, unknown
                  commands
   csr_counters   Random events on every engine, port and lane counter and random
                  RESTING values, 1,500 LO then HI reads, 300 interleaved pairs, a
                  LO read of one kind of pair between the LO and HI of another,
                  counters preloaded near a wrap of the low half, reads at every
                  distance from a wrap
   csr_reset      Reset during a table command 20 times with events counting, then
                  in the first cycle after reset a setting read, a setting write, a
                  KILL_SESSION write, a port counter read or a change to STANDBY
                  with a refused kill and a failover, and a full read-back of the
                  reset values, the mirror settings moved off reset beforehand
   csr_mirror     Reset values, every MODE with every INTERVAL and QUIET, each
                  write rule taken and refused with PSLVERR and no effect: MODE 3,
                  INTERVAL 0, 1, 17 and 31, MIRROR_IDLE 0 and 2 (also by strobes),
                  writes while running or with the mirror or digest unit busy,
                  OFF to PRIMARY or STANDBY after STARTED, PRIMARY to STANDBY,
                  detach while running, failover refused with RUN high or a record
                  in flight and taken while not stopped, KILL_SESSION in STANDBY,
                  the pulses and the mode they show, every status field and failure
                  register against its input, the five mirror counters against the
                  strobes driven, and 600 random writes under random inputs
   csr_timing     Wait states of every register, unmapped access and table command
                  against table models that acknowledge after 0 to 7 cycles, an
                  instrument write refused by the table at every delay, and
                  INSTR_CMD while running against an acknowledge in the cycle after
                  the request, as the router gives it
   csr_router     The block and the router together (one lane): outright writes in 2
   _window        wait states, spread writes, refusals and removals in 10, a write
                  while running in 0, INSTR_STATUS, INSTR_LEGS and the link valid
                  bits after reads, and the relation writes with values the test
                  works out itself
   ============== ==================================================================

The tests ``csr_regs``, ``csr_regs_seed2``, ``csr_tables``, ``csr_counters``,
``csr_counters_seed2``, ``csr_reset``, ``csr_reset_seed2``,
``csr_regs_one_lane``, ``csr_counters_one_lane``, ``csr_timing``,
``csr_timing_one_lane``, ``csr_mirror``, ``csr_mirror_seed2`` and
``csr_router_window`` pass (``make test T='csr_*'``). ID is expected from
its fields in section 2. Every transfer takes the wait states given in
section 1 exactly. The counter preload writes
the counter flops from the testbench, because a real wrap takes 2^32
events. No committed test changes an enable at the top level. A hand run
of the top-level random matching test on one and four lanes, with ACTIVITY
cleared to a random value and set again 60 times during 3,000 messages,
passed its scoreboard.

The block was synthesized by ``make synth SYNTH_UNITS='hsm_csr:1'`` (slow
corner, ``syn/hsm_unit.sdc``, 1,667 ps clock) with INSTR_LEGS and
INSTR_STATUS, before the mirror registers were added. It has not been
synthesized since. The following table gives the result.

.. table:: Synthesis of hsm_csr

   ========================== ===================
   Figure                     Value
   ========================== ===================
   Cells                      45,891
   Registers                  9,954
   Area                       6,178.8 um2
   Worst slack before repair  0 ps at a latch,
                              +73 ps at a flop
   Slack, layout estimate     +88 ps
   ========================== ===================

On the release tree the block had 45,669 cells, 9,904 registers, +66 ps
at a flop and +108 ps in the estimate. The worst endpoints are the enable
latches of the resting count gates (``u_resting_gate``), whose enables
arrive from the ``lane_resting`` inputs after the latch opens. The report gives a latch
that borrows time a slack of 0, and synthesis holds the latch model of
``hsm_clock_gate`` in this run.

The slack before repair takes wires by fan-out alone, before any buffering.
Its worst flop path is the prepared increment of the high half of a
counter, which synthesis builds as a 32-bit ripple chain because it meets
the clock. An earlier form, which registered the address in the setup phase
and decoded it in the wait state, missed by 123 ps before repair through
the select tree of the read mux, whose nets fanned out to up to 79 pins,
and met the layout estimate by 4 ps. It had 45,422 cells and 9,462
registers.

The unit budgets split the session window read between the ports and this
block. In ``make pnr-synth`` (one
lane, ``syn/hsm.sdc``) the worst path into ``sess_data_q`` ran from the
throttle of a port through its read data and met the clock by only 29 ps
before repair. Each port now registers its read data, and the worst path
into ``sess_data_q`` starts at the APB address with 498 ps to spare.
