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

The instrument table holds 1,024 entries. Lane, lane-local index, band base,
reference price, kind and the two links with their valid bits sit in one
single-port RAM of 1,024 words of 97 bits. The configured flag, the lane,
the phase and a relation flag of every instrument sit in flops, which load
by rows of 32 entries with one enable a row, so that a row rests behind one
clock gate. The relation flag is set while either link of the entry is
valid, which is the case for a configured spread and for an outright that
is a leg. The lane is held both there and in the
RAM, because the all-instruments walk needs the lane enable of every entry
at once. The flops are reset, the flags to zero, the lanes to 0 and the
phases to CLOSED, so the table must be loaded again after reset. The
relation flags are cleared too, so reset ends every relation. The RAM
is not cleared. A window read of an entry that has not been written since
reset therefore returns configured 0 and phase CLOSED with undefined RAM
fields. No output of the engine depends on those fields, because every
message that uses them is rejected with UNKNOWN_INSTRUMENT by an
unconfigured entry, and the walk reads the RAM only for configured entries.
Keeping the phase in flops lets a phase change, and the end of an
all-instruments walk, update the table without a RAM write.

The band test of the band stage is placed in ``hsm_router_band``, the
checks and the plan of the issue stage in ``hsm_router_plan``, and the walk
with its lookahead of usable flags, phases and relation flags in
``hsm_router_walk`` and ``hsm_router_look``. Each of them is combinational
except the walk and the lookahead registers, and none adds a cycle. The
table window, with the rules of spreads and the relation writes to the
lanes, is placed in ``hsm_router_table`` (section 8).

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
   lanes[n]       hsm_lane_cmd_if   Commands to lane n and writes of its table and
                  .router           relation copies
   order          hsm_order_if      One order entry per message to the merger
                  .router
   direct         hsm_event_if      Events of the direct path
                  .source
   instr_table    hsm_table_if      Table window from the register block
                  .unit             (ADDR_W 10, DATA_W 100)
   cfg            hsm_cfg_if        lane_enable in, router_idle and instr_status
                  .router           out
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
                        usable (LANE_DISABLED)                       every usable lane. The owning lane
                                                                     gets UNCROSS instead when the
                                                                     phase enters OPEN from another
                                                                     phase, and PHASE when an
                                                                     instrument in a relation leaves
                                                                     OPEN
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
carries ``last`` set except the UNCROSS and PHASE commands of a walk. The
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
   PHASE          local_instr, instrument, base, match clear (the instrument leaves OPEN)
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
   of the pass give an UNCROSS command. When the new phase is not OPEN, the
   scan runs up to the last instrument in a relation that left OPEN in the
   direct pass, and every such instrument on the lane of the pass gives a
   PHASE command. Each pass ends with END. When the scan finds nothing to
   do, because no instrument enters OPEN or no instrument in a relation
   leaves it, a pass is only the END command.
3. Commit. The new phase is written to every configured instrument on a
   usable lane in one cycle.

The usable flag of an entry is its configured flag ANDed with the bit of
its lane flop in the router's register of LANE_ENABLE, which is clear for
lanes at or above NUM_LANES. The walk reads the usable flag, phase and
relation flag of its index from registers. The walk keeps the index and the index plus one
in registers of their own. In every cycle the entries at both are
registered, and the move of the index in that cycle selects one of them,
or entry 0 after a restart, so the 1,024-way selections start and end in
flops and stay out of the RAM enable. A table write makes these registers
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
instrument entering OPEN. A walk out of OPEN adds the same for the
instruments in a relation that leave OPEN, and nothing when there are
none. Cycles lost to backpressure come on top.
``router_walk_gaps`` holds a walk to this figure plus 8 cycles of pipeline
and 4 a lane, with every output ready.

8 Table Window
==============

The register block reaches the table through ``instr_table``, and
``hsm_router_table`` serves it. A request gets the RAM in the cycle in
which it is raised, ahead of the pipeline and the walk. A message pop, a
walk read or a reference write that wants the RAM in a cycle in which the
window holds it waits one cycle. A read returns ``{configured, link_valid,
link1, link0, kind, phase, ref_price, base, local_index, lane}`` with
``ack`` one cycle after the request, whatever the outputs do. The
configured flag, phase and relation flag of the window address are
followed in registers every cycle, not taken on the grant, so that the
grant stays out of the 1,024-way selection. The address is held while the
request is up, so one cycle after the grant they show the entry as it
stood in the grant cycle. The register block allows writes only while the
engine is stopped, so a write never meets a message in flight.

A write reads the entry in the grant cycle and registers the command and
whether it makes a new spread (kind 1 with the configured flag set). In
the next cycle the followed relation flag tells whether the entry holds a
relation. A write of an entry in no relation that is not a new spread then
acknowledges with outcome OK, one cycle after the request as in release
1.0, and writes the RAM word with both links clear and the flags in the
cycle after the acknowledge. Every table write is made one cycle after it
is decided, so the row decode of the flags and the RAM enable start from
registers. The register block raises no request in that cycle. Every
other write runs the sequence of the following table and is acknowledged
9 cycles after the request, whatever its outcome, so its length does not
depend on the rules. The rules and their codes are those of the Interface
specification, section "Registers".

.. table:: Write sequence of an entry in a relation or a new spread

   ===== =========================================================================
   Cycle Work
   ===== =========================================================================
   0     Grant, RAM read of the entry
   1     Entry, configured flag, phase and relation flag registered
   2     RAM read of the front leg (link 0 of the entry in a relation, INSTR_LEGS
         link 0 of a new spread). Removal and lock compares of the entry
   3     Front word registered with its configured flag and phase, RAM read of
         the back leg
   4     Back word registered with its configured flag and phase
   5     Rules checked, outcome registered, front base less back base
   6     Entry write decided when accepted, with its lane copy write. Spread
         base subtracted
   7     Entry written. Front leg write decided on an added or removed spread.
         Offset saturated to 12 bits
   8     Front leg written. Back leg write decided likewise
   9     Back leg written. ``ack`` with ``instr_status``, relation write and
         slot count of the lane
   ===== =========================================================================

An accepted new spread is written with link 0 the front leg, link 1 the
back leg and both valid. Each leg takes the spread in its first free link.
A removed spread is written as the register block gives it with both links
clear, and each leg clears the link that names it. A write of an entry in
a relation that is not a removal changes only the reference price, and the
entry keeps its links. The router keeps, for each lane, the count of
instruments that hold a relation slot, 0 to 64. An added spread adds
itself and each leg that had no link, and a removed one takes off itself
and each leg left with no link. The count is cleared by reset.

Every accepted write also pulses ``cfg_write`` on the lane named by the
entry, when that lane is below NUM_LANES, with the local index, the
instrument and the base, in the cycle of the RAM write. An added or removed
spread pulses ``cfg_relation`` on the lane of the spread one cycle after
the acknowledge cycle, with ``cfg_rel`` as the following table gives it.
Each lane has its own registers for these fields, which change only with a
write to that lane. Two relation writes are at least 12 cycles apart,
because a relation write comes 10 cycles after the grant of its sequence
and the register block raises the next request no earlier than 3 cycles
after an acknowledge.

.. table:: Relation write fields

   ============== ==================================================================
   Field          Value
   ============== ==================================================================
   add            1 for a new spread, 0 for a removal
   spread_local   Local index of the spread (new entry, or the entry before removal)
   front_local,   Local indices of the legs
   back_local
   spread, front, Instrument numbers of the spread and its legs
   back
   spread_base,   Bases of the three entries
   front_base,
   back_base
   offset         base(front) - base(back) - base(spread), taken exactly in 34 bits
                  and saturated to -2,048 to 2,047
   ============== ==================================================================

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
by field, together with the lane table-copy writes, the relation writes
and the order in which the items leave. The model also holds the rules of
the instrument table. It gives the outcome of every window write, the
links it leaves in the entry and its legs and the fields of each relation
write, with the offset taken in 64-bit arithmetic and saturated. A bound
checker (``hsm_router_chk``) asserts output
stability, items loaded in drain order with each source closed before the
next one starts, one order entry per message in release order and a closed
source for every entry. The testbench checks the drain order as the issue
stage loads each item, because transfers of different sources may pass one
another at the ports. The checker also asserts that every window read is
acknowledged in the cycle after it is raised, that every window write is
acknowledged within 9 cycles, that a table write never meets a message in
the pipeline and that two relation writes to a lane are at least 8 cycles
apart. The testbench checks the acknowledge of every write at exactly 1 or
9 cycles after the request, and the covergroup ``router_refusal_cg`` counts
every refused write by its code once the design has returned the code of
the model. SLOTS is reached only here, because only this testbench has
lanes of more than 64 instruments in a coverage build. The following table
gives the tests.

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
   router_relations      Directed writes that give every outcome code but RUNNING: a chain
                         of 32 spreads that fills the 64 slots of a lane, removals that
                         free slots, legs that are equal, the spread itself, unconfigured,
                         on another lane or a spread, OPEN spreads and legs, a leg of two
                         spreads, legs already joined in either order, offsets beyond and
                         at both ends of the 12-bit range, each locked field of a leg and
                         of a spread, and reference-only writes. Then phase commands of
                         single changes and of walks out of OPEN, removals refused while
                         OPEN, and removals that clear the links of a leg. The test names
                         the outcome of every write, which must also agree with the model
   router_relations      Twelve rounds of 60 random writes of spreads, outrights, removals
   _random               and changed entries over 40 instruments on lanes 0 and 1, each
                         followed by random single phase changes, walks and traffic, and a
                         read-back of the table
   router_one_lane       The random, walk, reset, phase_disabled, window_wait, relations
                         and relations_random tests with NUM_LANES 1 and
                         LANE_INSTRUMENTS 64
   ===================== ====================================================================

Every test of the table passes in ``make test T='router_*'``, which runs
22 tests on seeds 1 to 3. The rate test measures 5 cycles of latency and
1,999 messages in 3,994 cycles, as in release 1.0. The window test on seed
1 made 6,834 timed reads, 600 of them on a stalled read stage and 482 on a
walk evaluation, and every one was acknowledged in the cycle after its
request. The same test fails on the router without the word copy, whose
window waited 2 or more cycles for a stalled stage. The directed relation
test gives 134 accepted writes, 7 LEGS, 3 LEG_FULL, 2 SAME_LEGS, 4 SLOTS, 8
LOCKED and 4 OPEN, and 18 phase commands. The random relation test on seed
1 gives 422 accepted writes, 134 LEGS, 8 LEG_FULL, 3 SAME_LEGS, 125 LOCKED,
28 OPEN, 93 phase commands and 72 uncrosses. The directed test fails when
the slot check leaves out the spread's own slot or when a walk sends
UNCROSS in place of PHASE. ``router_random`` and the random relation test
fail when an instrument in no relation gets a phase command on a single
change.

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
  7 and 8). The legs of a spread write take their flags from registered
  indices, and the offset of a relation is taken one subtraction a cycle.
* The usable flag of an entry is formed from flops alone.
* The window grant is formed from the request and the state of the window
  sequence alone. The stall of the read stage or the walk only loads the
  RAM word copy (section 8).

The following table gives the router alone at full size, built by
``make synth SYNTH_UNITS='hsm_router:1'`` with the relation fields and the
write sequence. Slack is before repair, and the estimate is the synthesis
estimate of the layout. Synthesis sizes for the time that is left, so
these slacks move by some tens of picoseconds between runs.

.. table:: Router synthesis at full size

   ======= ====== ========== ============= ===========================================
   Cells   Flops  Slack (ps) Estimate (ps) Latest path in the estimate
   ======= ====== ========== ============= ===========================================
   86,275  17,531 +33        +3            Front base less back base of the relation
                                           offset, into ``diff_q``
   ======= ====== ========== ============= ===========================================

The same 33-bit subtraction is also the worst path before repair. On the
release tree the command gave 69,557 cells, 15,184 flops, +101 ps before
repair and +11 ps in the estimate. The RAM word grew from 74 to 97 bits,
which takes a third column of 2,048 x 39 macros, and the flops grew by the
relation flags, the lookahead relation flags, the registers of the write
sequence and the relation registers of each lane. A first form of the
sequence made its table writes in the cycle in which it decided them and
took the command, the new-spread test, the spread base and the lane of
the slot count from the window ports, which start at 500 ps under the
port budgets. It missed by 140 ps before repair into the phase flops. The
writes are therefore made one cycle after they are decided, and those four
are registered.

The lane flops add 2,048 flops to the table. In the whole engine at the
one-lane size, as the synthesis step of ``make pnr`` builds it, the worst
router endpoint had 162 ps of slack before repair and no router path
failed. Built alone at the one-lane size with the port budgets of ``make
synth``, the router meets the estimate by 28 ps but misses by 92 ps before
repair on paths from the ``instr_table.req`` and ``order.ready`` ports into
the phase flops, which start at 500 ps under those budgets. In the whole
engine these ports are driven by flops of the register block and the
merger.
