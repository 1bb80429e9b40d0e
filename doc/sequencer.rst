==================
Sequencer
==================

1 Design
========

The sequencer (``hsm_sequencer``) merges the heads of the 16 port FIFOs into
one global sequence. It keeps a 16 x 16 comparison matrix of the port heads
in registers, picks the head with the smallest key, and releases it when the
time rule or the horizon rule allows. A released message takes the next
64-bit sequence number and the late flag and is held in an output register
until the journal writer and the router both take it. On a hot-standby
(MIRROR_CTRL.MODE STANDBY) the sequencer releases nothing, and the records
from mirror in take its numbers and raise its frontier (section 7).

Every head is compared with every other head in the cycle it becomes visible,
and the winner (the row that beats all others) is found and released in the
next cycle. A pop changes only one head, so one message is released every two
cycles under load (300 M messages/s at 600 MHz).

Every control register is reset, and every register has an enable that
is true only in cycles in which its value can change. The checker ``hsm_sequencer_chk`` is bound to the unit and
holds its concurrent assertions.

2 Ports
=======

The unit has the following ports.

==========  ====================  =============================================
Port        Type                  Use
==========  ====================  =============================================
clk         input                 Clock
rst_n       input                 Synchronous reset, active low
tod         input [63:0]          Time of day in ns, never decreasing
ports[16]   hsm_port_if           Port heads, watermarks, active, pop, frontier
out         hsm_seq_if            Sequenced message to journal and router,
                                  with its ordering timestamp
mirror      hsm_mirror_if         standby, replay_valid, replay_port, replay
                                  in; next_seq out
cfg         hsm_cfg_if            run, hold_window, seq_base, seq_base_load,
                                  next_seq, seq_idle
stat        hsm_stat_if           released, late, late_port, stall strobes
==========  ====================  =============================================

The port side must present its next head in the cycle after a pop and hold
a head stable until it is popped. On re-enable, the watermark must be raised
to ``frontier_ts`` no later than the cycle in which ``active`` rises.

3 Key and comparison
====================

The key of a head on port p is ``{key_ts, (p - key_ts[3:0]) mod 16}``, 68
bits, and the smaller key goes first. Two ports never have equal keys, so
ties at the same nanosecond rotate by port. A comparator compares the eight
timestamp bytes in parallel and merges their results in a three-level tree,
and the ranks are compared beside it. Keys are therefore exact over the full
64-bit range and no comparison wraps. Two heads with equal timestamps share
their low four bits, so in the matrix the rank order of each port pair is a
fixed function of those bits and needs no subtraction.

The matrix keeps one bit for each of the 120 port pairs. Each bit, and the
per-head flags below, is computed from the port interface in every cycle
that both heads are valid and registered.

4 Release rule
==============

The winner W is the valid head whose row beats every other valid head. It is
released when all of the following hold:

* ``cfg.run`` is set;
* the engine is not a standby (``mirror.standby`` low);
* the output register is empty, and the journal and the router are both
  ready;
* no release happened in the previous cycle (the matrix does not yet show the
  new head of the popped port);
* the time rule or the horizon rule holds.

The time rule holds when ``tod - key_ts >= hold_window``. It is evaluated as
``key_ts <= tod - hold_window``, where the limit is built over three
register stages (the time of day as it arrives, the low half with its
borrow, then the high half) and compared per head in the compare stage. An
old limit is safe because the time of day never decreases, so it only
delays releases. Before ``tod`` reaches ``hold_window`` the limit
is invalid and the time rule never holds.

The borrow of the low half resets set, so the limit stays invalid from
reset until the first sample of the time of day has passed every stage.
The decrement of the upper half follows that half one cycle later. When the
upper half leaves zero while the borrow is set, the decrement still holds
all ones for that cycle, so the limit is also held invalid while the borrow
is set and the decrement is all ones. A head due in that cycle is released
one cycle later. After any other step of the upper half the stale
decrement gives a lower limit for one cycle, which can delay a head in the
same way.

``hold_window`` enters the limit at the low-half stage, so a new window
reaches the time rule after three cycles in which a port is active. Until
then a release can still use the window of any of those cycles. The
interface specification lets HOLD_WINDOW take effect at no defined message,
and no message is lost or released twice while it changes.

A message is popped only into an empty output register with both readies
high. The mirror lowers the readies to hold a release back (section 7), and
a popped message must be offered until it is taken, so a pop in the cycle of
a transfer would leave the mirror no way to refuse it. This changes only the
cycle after a stall. Under load the release interval stays two cycles, and
the top-level test ``top_performance`` measures 300.0 M messages/s.

The horizon rule holds when the key of W is below the horizon of every other
active port. Non-empty ports are covered by the matrix. The horizon of an
empty active port is ``{watermark, (p - watermark[3:0]) mod 16}``, and these
keys are reduced by a pipelined minimum. Inactive ports have an infinite
horizon.

5 Horizon pipeline
==================

The minimum tree samples the watermark keys of the empty active ports and
reduces them in four register stages (8, 4, 2 and 1 nodes), with one 68-bit
comparison per stage. The set of sampled ports travels with the tree. The
result is compared with every head in the compare stage, so a watermark
sample reaches a release decision five cycles later.

Because a watermark never decreases, an old minimum is a lower bound and is
safe, provided it covered every port that is now empty. Horizon releases are
therefore blocked in two cases:

* a port was empty and active in the compare stage but is not in the sampled
  set used there (it has emptied, or become active, since the sample);
* a port becomes active in the release cycle itself.

A port that empties, or one that is re-enabled, thus blocks horizon releases
for five cycles. The leaf level of the tree rests while no head is waiting,
and so does the time limit while no port is active. Each level above the
leaves keeps loading until the last sample has passed it, so the tree and
its sampled set settle on that sample within four cycles.
Both then hold older values, which only delay releases.

6 Late flag and frontier
========================

The frontier is the largest key released so far, and it is reset to zero.
Each head's key is compared with the frontier in the compare stage. A
released message is late when its key is below the frontier, except that an
injected message is never late. When the released key is not below the
frontier it becomes the new frontier. The frontier timestamp is sent to every
port as ``frontier_ts``.

A message that enters its port with ``key_ts > tod - hold_window`` is never
late, except on a port re-enabled with its watermark raised to the frontier
timestamp, where a message keyed at exactly that timestamp can be late by
port rank.

7 Hot-standby mirror
====================

The mirror unit sits between the output register and the journal and
router. On a primary it lowers both readies while mirror out has no room
for the record, so a release waits as it waits for the journal. On a
standby (``mirror.standby`` high) no head is popped, whatever CTRL.RUN is.
The records from mirror in are released to the journal and the router by
the mirror unit instead, and each record taken there pulses
``mirror.replay_valid`` with its port and its ordering timestamp. The
sequencer treats every such record as one of its own releases, as the
following table gives.

.. table:: Standby record in the sequencer

   ================== ========================================================
   State              Update on ``mirror.replay_valid``
   ================== ========================================================
   Sequence number    Steps by one, so NEXT_SEQ and ``mirror.next_seq``
                      follow the records
   Release frontier   Raised to the record's key, ``{key_ts, (port -
                      key_ts[3:0]) mod 16}``, when that key is above the
                      frontier, with the key order of section 3
   Counter strobes    None, so CNT_RELEASED and CNT_LATE do not move
   ================== ========================================================

Records come at most every second cycle and never in a cycle with a pop.
After failover the next release therefore takes the number after the last
record, and a head whose key is below the largest record key is late.

8 Output, sequence numbers and status
=====================================

The output register loads on a release with the message, the port, the
injected and firm fields, ``msg.late`` and the sequence number, and stays
unchanged until ``out.fire``. It is masked while ``rst_n`` is low. Beside
the message the output carries its ordering timestamp (``out.key_ts``),
which the mirror puts into the record.

The sequence number counter is loaded from ``cfg.seq_base`` on
``cfg.seq_base_load`` and steps once per release and once per standby
record. It is built as four
16-bit pieces, and each piece steps when every piece below it is all ones,
so no carry crosses more than one piece in a cycle. The status and
counter outputs are listed in the following table.

==================  ===========================================================
Output              Meaning
==================  ===========================================================
cfg.next_seq        Sequence number of the next release, also
                    ``mirror.next_seq``
cfg.seq_idle        No port head is waiting and the output register is empty
stat.released       Strobe one cycle after each release
stat.late           Strobe one cycle after each late release (never for an
                    injected message)
stat.late_port      Port of that release, valid with stat.late
stat.stall_journal  journal_ready low while a message waits in the output
                    register or a due winner in front of an empty one,
                    whatever router_ready is, per cycle
stat.stall_router   The same for router_ready, whatever journal_ready is
==================  ===========================================================

9 Timing and latency
====================

Every register stage holds at most one key comparison, built from parallel
byte compares, or one 32-bit addition. The pop of the port FIFO is decided
in the release cycle, because the FIFO shows its next head only in the
cycle after a pop and a registered pop would give one release every three
cycles. The decision is kept short instead. Each row forms its own pop from registered matrix bits (a 16-input
AND with its time and horizon flags), and the empty-port block is registered
one cycle ahead. Only two terms arrive late: the rising ``active`` of a port
and the journal and router readies. They enter at the last gates of
every row.

The window subtraction ``tod - hold_window`` selects between the upper bits
and their decrement on the borrow of the low 13 bits, so both run in
parallel.

The port FIFO keeps its total count in a register of its own, so the
``active`` of a port reaches the sequencer from flops through the idle
logic of the port. The sequence number steps in 16-bit pieces (section 8),
and only the leaf level of the horizon tree takes the rest enable in the
same cycle, so that net reaches eight nodes and not fifteen. The matrix
bits share one clock gate (``u_compare_gate``), open while any head is
visible and in reset, because each bit holds unless both of its heads are
valid and synthesis would build one ungated enable a bit. The per-head
flags keep the same enable without a gate of their own. The counter
strobes come from
the release register and the output register, one cycle after the
release, so no path runs from the port handshakes into the register block.

``make synth`` builds the unit alone at 600 MHz in the ASAP7 slow corner
(RVT cells, ideal clock, 30 percent of the period for each input and
output, before layout). The README gives its cells, flops and worst slack.
The worst paths run from ``head_valid`` through the rest enable into the
leaf level of the horizon tree and from a port head into the matrix
registers. The whole engine at the one-lane size is timed by ``make pnr``.

The following table gives the latency in cycles, counted from the cycle in
which the head is first visible (or in which it becomes due by time) to the
cycle in which it is popped and loaded into the output register. The output
is visible one cycle later. The figures were measured by the unit tests
``seq_latency``, ``seq_rate``, ``seq_empty_arrival`` and ``seq_tod_wrap``.

===================================================  ========  ==========
Case                                                 Bound     Measured
===================================================  ========  ==========
Horizon release, no empty active port constrains     1         1
Horizon release after a port empties or re-enables   5         not measured
Horizon release of a head that arrives at an         5         1 and 5
empty port
Time release after the head becomes due              4         4
Time release where the upper half of ``tod``         5         5
leaves zero with the window borrow set
Release interval with all 16 ports full              2         2
===================================================  ========  ==========

A time release reads the time of day through three limit stages and the
per-head flag. ``seq_tod_wrap`` sets the time of day so that its head
passes the time test in a known cycle, at 2^30 ns and at 2^32 ns, and
checks that the second release comes exactly one cycle later than the
first. ``seq_latency`` prints 3 for the same kind of release, because it
derives the due cycle from the arrival cycle and the time step instead of
observing it.

Note that a head arriving at a port that was empty also waits for the
horizon minimum when the sampled minimum still holds that port's own
watermark leaf. It is then released by the horizon rule 5 cycles after it
is first visible, not 1, even when no other port constrains it, so it waits
at most four extra cycles. Order and late flags are not affected. The test
``seq_empty_arrival`` checks both ends exactly. With every other port
disabled after reset the minimum holds no leaf and the head is popped after
1 cycle. With the other ports active and silent, their watermarks far
ahead, it is popped after exactly 5.

10 Verification
===============

A Murphi model of the release pipeline (2 ports, FIFOs of depth 2, two
messages, timestamps 0 and 1, windows 0 and 1, the four-stage horizon tree)
explores 875,688 states in about 80 seconds with no error. The checks and
what the model leaves out are listed beside it. Faults seeded into the model
gave the counterexamples below, and each is a directed unit test.

=============================================  ===============================
Fault                                          Unit test
=============================================  ===============================
No block for an empty port missing from the    seq_cex_empty_after_reset,
sampled set (after reset, or after emptying)   seq_cex_emptied
Release in the cycle after a pop               seq_cex_after_pop
Sampled set taken from the wrong stage         seq_cex_emptied
No block in the cycle a port becomes active    seq_cex_reenable
Late flag not compared with the frontier       seq_late_pair
=============================================  ===============================

The unit testbench checks every release against a model of the release rule
(the horizon of every other active port or the time rule at the release
cycle, the late flag against its own frontier, order within each port,
sequence numbers and counters) and that no message entering inside the
window is late. ``seq_standby`` holds heads waiting in standby while
records take numbers and raise the frontier, and checks that the heads
below the largest record key leave late after standby ends. The checker
holds that a pop goes only into an empty output register with both readies
high, that nothing is popped in standby, and that a record comes only in
standby and never with a pop.

The SymbiYosys proofs at four ports are described in the verification
document (Formal Proofs). ``seq_bound`` proves that the smallest head is
popped within 5 cycles once it passes a release test, for the time rule and
the horizon rule alike, while the engine runs, both sinks are ready, no
port becomes active and the time of day advances by less than 2^24 ns a
cycle. The bound holds over the whole range of the time of day, including
the cycle in which its upper half leaves zero. A time release reaches it
when the upper half steps while the window borrow is set, which costs one
cycle (section 4). A change of the hold window restarts the count of the
time rule. A head older than 8,191 ns, which passes the time rule under
every window, is popped within 5 cycles however the window changes.
``seq_once`` proves that every pop leaves the output register exactly once
with any window. The unit test ``seq_hold_changes`` draws a new window in
every cycle under random traffic, and its model accepts a time release
under the smallest window of the last four cycles.

11 Choices
==========

The following choices were made where the rules leave room.

* Port heads feed the comparators directly from the port interface, because
  a local copy would add a cycle and give one release every three cycles.
* The horizon minimum includes only empty active ports. Its own port set is
  carried with it, so that a block covers exactly the ports the minimum
  missed.
* The frontier is updated without a comparison: a key that is not below the
  frontier is the new maximum.
* The stall strobes also count a due winner held in front of an empty
  output register, because a pop needs both readies. A cycle with both
  readies low counts in both.
* Pops and the output are gated by ``rst_n``, because the synchronous reset
  of the registers takes effect one cycle after ``rst_n`` falls.
