==================
Instrument Router
==================

1 Design
========

The router (``hsm_router``) takes each sequenced message from the
sequencer, checks it against the instrument table and writes the
resulting work for the output merger and the lanes. Every message gives
exactly one order FIFO entry, the events of the direct path and the
commands of each lane it names. All of it is written in the merger's drain
order before the next message is issued.

The instrument table holds 1,024 entries. Lane, lane-local index, band base
and reference price sit in one single-port RAM of 1,024 words of 74 bits.
The configured flag, the lane and the phase of every instrument sit in
flops, which load by rows of 32 entries with one enable a row, so that a
row rests behind one clock gate. The lane is held both there and in the
RAM, because the all-instruments walk needs the lane enable of every entry
at once. The flops are reset, the flags to zero, the lanes to 0 and the
phases to CLOSED, so the table must be loaded again after reset. The RAM
is not cleared. A window read of an entry that has not been written since
reset therefore returns configured 0 and phase CLOSED with undefined RAM
fields. No output of the engine depends on those fields, because every
message that uses them is rejected with UNKNOWN_INSTRUMENT by an
unconfigured entry, and the walk reads the RAM only for configured entries.
Keeping the phase in flops lets a phase change, and the end of an
all-instruments walk, update the table without a RAM write.

The band test of the band stage is placed in ``hsm_router_band``, the
checks and the plan of the issue stage in ``hsm_router_plan``, and the walk
with its lookahead of usable flags and phases in ``hsm_router_walk`` and
``hsm_router_look``. Each of them is combinational except the walk and the
lookahead registers, and none adds a cycle.

2 Ports
=======

The following table gives the ports.

.. table:: Router ports

   ============== ================= ==================================================
   Port           Modport           Use
   ============== ================= ==================================================
   clk, rst_n     input             Clock and synchronous active-low reset
   in             hsm_seq_if        Sequenced messages. router_ready is low when the
                  .router           input FIFO is full
   lanes[n]       hsm_lane_cmd_if   Commands to lane n and writes of its table copy
                  .router
   order          hsm_order_if      One order entry per message to the merger
                  .router
   direct         hsm_event_if      Events of the direct path
                  .source
   instr_table    hsm_table_if      Table window from the register block
                  .unit             (ADDR_W 10, DATA_W 77)
   cfg            hsm_cfg_if        lane_enable in, router_idle out
                  .router
   ============== ================= ==================================================

The parameters are NUM_LANES (1 to 4) and LANE_INSTRUMENTS (at most 256).
Lanes at or above NUM_LANES never receive a command, whatever
LANE_ENABLE holds. LANE_ENABLE is taken through a register of the router,
so a change reaches the checks one cycle later.

3 Pipeline
==========

A message passes through the stages in the following table. Each stage
holds one message.

.. table:: Pipeline stages

   ======== ====================================================================
   Stage    Work
   ======== ====================================================================
   Input    Two-entry FIFO. A message enters when the sequencer fires.
   Read     Table RAM read
   Band     RAM word registered, configured flag and phase read from the
            flops at the registered instrument, level and band check
   Issue    Checks, then the order entry and one event or command per cycle
            into the output registers
   Output   One register each for the order and direct streams, and an
            8-entry command queue for each lane
   ======== ====================================================================

The issue stage takes a new message every second cycle, so the router
sustains one message per two cycles when every output is ready. From the
cycle a message is released to the first cycle its first output is valid
takes 5 cycles. A message that needs no table (cancel, mass cancel, kill,
a reject from ingress) passes the same stages without a RAM access.

A set-phase or set-reference message holds the following messages in the
input FIFO until it has updated the table, so every message reads the
table as its predecessors in sequence order left it.

4 Routing Rules
===============

A message with a nonzero verdict is rejected on the direct path with that
verdict as its reason. For the other messages, the checks of the following
table are made in the order given and the first failing one is the reason
of a direct REJECT event. A lane is usable when it is below NUM_LANES and
its LANE_ENABLE bit is set.

.. table:: Checks and results

   ==================== ============================================ ===================================
   Message              Checks in order (reason)                     Result when accepted
   ==================== ============================================ ===================================
   Add                  configured (UNKNOWN_INSTRUMENT); table lane  ADD to the table lane
                        usable (LANE_DISABLED); phase not CLOSED,
                        and in PREOPEN or HALTED neither IOC, FOK
                        nor post-only (PHASE); limit price in the
                        band (OUT_OF_BAND)
   Cancel               order ID lane usable (UNKNOWN_ORDER)         CANCEL to the order ID lane
   Replace              configured (UNKNOWN_INSTRUMENT); table lane  REPLACE to the table lane
                        usable (LANE_DISABLED); table lane equal to
                        the order ID lane (INSTRUMENT_MISMATCH);
                        phase not CLOSED (PHASE); new price in the
                        band (OUT_OF_BAND)
   Mass cancel          none                                         MASS_ACK, then MASS_CANCEL to every
                                                                     usable lane
   Set phase, one       configured (UNKNOWN_INSTRUMENT); table lane  CONTROL_ACK and PHASE, then END to
                        usable (LANE_DISABLED)                       every usable lane, or UNCROSS to
                                                                     the owning lane when the phase
                                                                     enters OPEN from another phase
   Set phase, all       none                                         Walk, see section 7
   Set reference        configured (UNKNOWN_INSTRUMENT); table lane  CONTROL_ACK and REFERENCE, no lane
                        usable (LANE_DISABLED)
   Kill                 none                                         CONTROL_ACK, then MASS_CANCEL with
                                                                     kill set and session scope to
                                                                     every usable lane
   Control, action 3    always fails (BAD_FIELD)
   Other types          always fails (UNKNOWN_TYPE)
   ==================== ============================================ ===================================

The level of a limit price is ``price - base``, computed on signed 32-bit
values without wrap, and the price is in the band when the level is 0 to
255. The band stage takes the low 8 bits of the level from an 8-bit
subtraction and tests the upper 25 bits of the difference for zero without
a carry chain. The upper bits of ``price + ~base + c`` (c the carry out of
the low byte) are all zero exactly when each bit of their sum equals the
carry that the bits below it would give, which for an all-zero sum is the
OR of the two operand bits below. A market add takes level 255 for a buy and 0 for a sell and has no
band check. The scope bit is ignored for set reference. The last two rows
cannot occur behind a working ingress unit and are there to keep the
router total.

The order entry carries the sequence number and late flag of the message,
``direct`` set when the direct path has events and ``lanes`` set for every
lane that gets commands.

5 Output Contents
=================

Fields not named in the following tables are zero. Every lane command
carries ``last`` set except the UNCROSS commands of a walk. The
``match`` bit is set when the instrument's phase is OPEN.

.. table:: Lane command fields

   ============== ==============================================================================
   Command        Fields
   ============== ==============================================================================
   ADD            local_instr, instrument, base, ref_price, side, market, tif, post_only, stp,
                  level, quantity, display, order_id (message field, for a reject), session,
                  firm, priv_firm, client_id, match
   CANCEL         instrument, side and quantity (from the message, for a reject), order_id,
                  session, firm, priv_firm, client_id
   REPLACE        local_instr, instrument, base, ref_price, side (from the message, for a
                  reject), post_only, stp, level, quantity, order_id, session, firm, priv_firm,
                  client_id, match
   MASS_CANCEL    mass_scope, mass_target (order_id[11:0] of the message), kill, session, firm,
                  priv_firm, client_id
   UNCROSS        local_instr, instrument, base, ref_price, match set
   END            last only
   ============== ==============================================================================

.. table:: Direct event fields

   ============== ==============================================================================
   Event          Fields
   ============== ==============================================================================
   REJECT         reason, side, instrument, session, order_id (bits 25:0 of the message field),
                  quantity, client_id
   CONTROL_ACK    session, instrument, client_id
   MASS_ACK       session, client_id
   PHASE          instrument, phase (the new phase)
   REFERENCE      instrument, price (the new reference price)
   ============== ==============================================================================

6 Drain Order and Flow Control
==============================

The merger drains the direct path first and then the lanes of the entry in
ascending order, each up to its end mark. The issue stage loads events and
commands in the same order, one a cycle, and every source of a message gets
its end mark before the next source starts. The order entry is loaded no
later than the first event or command of its message. An item waits only
for room in its own output, the direct register or the queue of its lane.
Items already loaded for other sources drain on their own, so a message for
an idle lane is not held behind a command that waits for a busy one.

The drain order is what keeps the router and the merger free of deadlock.
When the issue stage waits on an item, every item before it in drain order
is already in an output register or queue. The merger works on the oldest
source that has not ended. If that source is the one the item waits for, the
merger empties it and room appears. Otherwise all of the merger's current
source has been loaded, and everything ahead of it in the lane's path
belongs to sources the merger has already finished, so that lane makes
progress and the merger moves on. Writing two sources of one message
piecewise would break this, because the merger would wait for the end mark
of one source while the router waits for room on another.

Every output holds its valid and data until ready. Nothing is dropped.

The lane queues are 8 entries deep. A lane takes about four cycles for a
command that does not cross and two more for each fill, so a run of
messages for one instrument fills its lane's command FIFO within a few
messages. With 8 entries the router never held a release in the
top-level throughput test (uniform instruments over four lanes, 20%
crossing, no output backpressure), whereas the single output register held
releases in about 1% of the cycles once the merger was fast enough.

7 All-Instruments Walk
======================

A set-phase message with the scope bit set walks the table and stalls the
router meanwhile. It changes only the instruments that are configured and
whose lane is usable. An instrument on a lane that is disabled or absent
keeps its phase and gets no PHASE event, because that lane could not run
the uncross that an entry into OPEN needs. The walk runs in three parts.

1. Direct pass. Indices 0 to 1,023 are scanned in the flops, one per
   cycle. The CONTROL_ACK event comes first, followed by one PHASE event per
   configured instrument on a usable lane whose phase changes, in ascending
   order. One event is held back until the next is found, so the last one
   carries ``last``.
2. Lane passes, one per usable lane in ascending order. When the new phase
   is OPEN, indices are scanned again from 0 up to the last instrument that
   changed phase in the direct pass, and every configured instrument on a
   usable lane that is not yet OPEN is read from the RAM. Those on the lane
   of the pass give an UNCROSS command. Each pass ends with END. When the
   new phase is not OPEN, or no instrument changed phase, a pass is only
   the END command.
3. Commit. The new phase is written to every configured instrument on a
   usable lane in one cycle.

The usable flag of an entry is its configured flag ANDed with the bit of
its lane flop in the router's register of LANE_ENABLE, which is clear for
lanes at or above NUM_LANES. The walk reads the usable flag and phase of
its index from registers. The walk keeps the index and the index plus one
in registers of their own. In every cycle the entries at both are
registered, and the move of the index in that cycle selects one of them,
or entry 0 after a restart, so the 1,024-way selections start and end in
flops and stay out of the RAM enable. A window write makes these registers
stale for one cycle, in which the walk waits.

The lane passes of an OPEN walk read the same instruments as the direct
pass changed, because the table and LANE_ENABLE are written only while the
engine is stopped. A pass therefore ends at the last of them, which keeps
a walk that opens a few low-numbered instruments short. Without the bound,
a lane that owns nothing to open would scan all 1,024 indices with no
output.

A walk takes about 1,025 cycles for the direct pass and two cycles for
each usable lane. When the new phase is OPEN, each usable lane adds one
cycle per index up to the last instrument entering OPEN and two more per
instrument entering OPEN. Cycles lost to backpressure come on top.
``router_walk_gaps`` holds a walk to this figure plus 8 cycles of pipeline
and 4 a lane, with every output ready.

8 Table Window
==============

The register block reaches the table through ``instr_table``. A request
gets the RAM in the cycle in which it is raised, ahead of the pipeline and
the walk, and ``ack`` follows one cycle later, whatever the outputs do. A
message pop, a walk read or a reference write that wants the RAM in that
cycle waits one cycle. A read returns ``{configured, phase, ref_price, base, local_index,
lane}``. The configured flag and phase of the window address are followed
in registers every cycle, not taken on the grant, so that the grant stays
out of the 1,024-way selection. The address is held while the request is
up, so at ``ack`` they show the entry as it stood in the grant cycle. A write sets the configured flag and the phase and writes the RAM
word. It also pulses ``cfg_write`` on the lane named by the entry, when that
lane is below NUM_LANES, with the local index, the instrument and the base,
one cycle after the RAM write. Each lane has its own register for these
fields, which changes only with a write to that lane. The register block allows writes only while
the engine is stopped, so a write never meets a message in flight.

The read stage and the walk may find their outputs full after their RAM
word has arrived. In the first cycle of such a wait the word is taken into
a register of its own (``word_q``), and the stage uses that copy until it
moves on, so a window read may replace the RAM output in the meantime.
Without the copy the window had to wait for the stage, which under output
backpressure had no bound. The read stage and the walk share the register,
because no message leaves the input FIFO while a walk is in the pipeline,
so they never wait on the RAM together.

``router_idle`` is high when the input FIFO, every stage and every output
register are empty.

9 Verification
==============

The unit testbench (``dv/unit/router``) drives random sequenced messages of
every type and verdict against a randomly loaded table, with random
backpressure on the order, direct and lane streams and on the journal side
of the release handshake. A model written from the rules above predicts
every order entry, direct event and lane command, which are compared field
by field, together with the lane table-copy writes and the order in which
the items leave. A bound checker (``hsm_router_chk``) asserts output
stability, items loaded in drain order with each source closed before the
next one starts, one order entry per message in release order and a closed
source for every entry. The testbench checks the drain order as the issue
stage loads each item, because transfers of different sources may pass one
another at the ports. The checker also asserts that every window request
is acknowledged in the cycle after it is raised and that a window write
never meets a message in the pipeline. The following table gives the
tests.

.. table:: Router tests

   ===================== ====================================================================
   Test                  Content
   ===================== ====================================================================
   router_random         3,000 messages in three segments, each with a new LANE_ENABLE and
                         table load, window reads during traffic, table read back at the end
                         of each segment
   router_walk           All-instruments walks to OPEN, PREOPEN, HALTED and CLOSED over 700
                         instruments, with 35% ready on every output, lanes 1 and 2 only,
                         and no lane
   router_walk_gaps      Walks to OPEN on four lanes where enabled lanes own no instrument
                         to open ahead of lanes that do, and the walk duration (section 7)
   router_mass_disabled  Mass cancels and kills with lane 2 disabled
   router_phase_disabled Set-phase and set-reference messages for instruments on a disabled
                         lane, on an absent lane and unconfigured, then walks to OPEN with
                         lane 1 disabled and again once it is enabled. Phases and reference
                         prices are read back through the window and compared with values
                         the test derives itself
   router_reset          Reset in mid-traffic twice, and a message in the first cycle after
                         reset
   router_rate           Release-to-output latency and the sustained rate of adds, cancels
                         and replaces
   router_window_wait    Window reads timed from the request during traffic whose outputs
                         are held not ready for long spells, and during walks to OPEN with
                         at most 26% ready, at least 20 of them on a stalled read stage and
                         20 on a walk evaluation. Every acknowledge must come in the cycle
                         after the request, and the static fields are compared with the
                         model
   router_one_lane       The random, walk, reset, phase_disabled and window_wait tests with
                         NUM_LANES 1 and LANE_INSTRUMENTS 64
   ===================== ====================================================================

Every test of the table passes in ``make test T='router_*'``, which runs
16 tests on seeds 1 and 2. The rate test measures 5 cycles of latency and
1,999 messages in 3,994 cycles. The window test on seed 1 made 7,005 timed
reads, 615 of them on a stalled read stage and 506 on a walk evaluation,
and every one was acknowledged in the cycle after its request. The same
test fails on the router without the word copy, whose window waited 2 or
more cycles for a stalled stage.

10 Timing
=========

The router meets 600 MHz at the slow corner before layout in ``make
synth``, which builds it alone at full size with 30 percent of the period
for each port (README, Synthesis). Six choices keep its paths inside one
cycle.

* The band check has no carry chain (section 4).
* The configured flag and phase of a message are read in the band stage
  from the registered instrument. Their band-stage registers load whenever
  the band stage is free, not on the read-stage advance, whose fan-out of
  some 250 flops would otherwise reach into the 1,024-way selection.
* The lane enables of the table lane and of the order ID lane are looked
  up in the band stage and registered, so LANE_ENABLE stays off the checks
  and the lane queue writes. LANE_ENABLE itself passes through a register
  of the router.
* The walk and the table window read their flags and phase from
  registers, and the walk holds the index plus one in a register (sections
  7 and 8).
* The usable flag of an entry is formed from flops alone.
* The window grant is formed from the request and the acknowledge flop
  alone. The stall of the read stage or the walk only loads the RAM word
  copy (section 8).

The following table gives the router alone at full size, built by
``make synth`` on the release tree. ``make synth SYNTH_UNITS='hsm_router:1'``
gave the same figures when the RAM word copy was added. Slack is before
repair, and the estimate is the synthesis estimate of the layout.

.. table:: Router synthesis at full size

   ======= ====== ========== ============= ===========================================
   Cells   Flops  Slack (ps) Estimate (ps) Latest path in the estimate
   ======= ====== ========== ============= ===========================================
   69,557  15,184 +101       +11           LANE_ENABLE register of the router to the
                                           usable lookahead of the walk
   ======= ====== ========== ============= ===========================================

The worst path before repair runs from the window address port, which
starts at 500 ps under the port budgets, through the 1,024-way phase
selection into ``table_phase_q``. The next runs from the issue stage
through the wait of the walk into the load enable of ``word_q`` (+107 ps).
Before the copy was added the same command gave 71,064 cells, 14,877
flops, +162 ps before repair and +36 ps in the estimate. Synthesis sizes
for the time that is left, so these slacks move by some tens of
picoseconds between runs. The figures below predate the copy and were not
measured again.

The lane flops add 2,048 flops to the table. In the whole engine at the
one-lane size, as the synthesis step of ``make pnr`` builds it, the worst
router endpoint had 162 ps of slack before repair and no router path
failed. Built alone at the one-lane size with the port budgets of ``make
synth``, the router meets the estimate by 28 ps but misses by 92 ps before
repair on paths from the ``instr_table.req`` and ``order.ready`` ports into
the phase flops, which start at 500 ps under those budgets. In the whole
engine these ports are driven by flops of the register block and the
merger.
