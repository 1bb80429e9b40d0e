==============================
Output merger (hsm_out_merger)
==============================

1. Design
=========

The output merger turns the events of the lanes and of the direct path into
the execution-report and market-data streams, in the sequence order of the
messages that caused them. The router writes one order entry per sequenced
message into the merger's order FIFO. The entry names the sources that will
answer the message: the direct path, a set of lanes, or both. The merger
pops one entry at a time and drains each named source up to that source's
end mark before it moves on.

The datapath has five stages. Incoming entries and events are queued in the
order FIFO and in one event FIFO per source. The drain selector takes up
to two events per cycle from the source being drained. A report queue and a
market-data queue then decouple the two channels, so a fill that needs two
report beats does not hold up the market-data channel. Each channel forms
its beat, numbers it and places it in a two-entry output buffer that drives
the AXI4-Stream port.

For the hot-standby mirror the merger reports every message whose output
beats have all been taken, and on a primary it holds each message back
until mirror out has taken its record (section 9).

The following table gives the parameters of the merger. Both queue depths
are reduced only for the formal proof (``doc/verification.rst``, Formal).

.. table:: Parameters

   ==================== ========= ==================================================
   Parameter            Default   Meaning
   ==================== ========= ==================================================
   ``NUM_LANES``        4         Lanes, 1 in the layout build
   ``EVENT_FIFO_DEPTH`` 16        Event FIFO entries per source, a power of two from 2
   ``ORDER_DEPTH``      256       RAM entries of the order FIFO, a power of two from 2
   ``FINISH_DEPTH``     8         Messages loaded but not yet reported finished
   ==================== ========= ==================================================

2. Ports
========

The ports are listed in the following table. Every interface uses the
modport named in the table.

.. table:: Ports

   ============ =============================== ============================================
   Port         Type                            Use
   ============ =============================== ============================================
   ``clk``      input                           Clock, 600 MHz
   ``rst_n``    input                           Synchronous reset, active low
   ``order``    ``hsm_order_if.merger``         One ``order_entry_t`` per message
   ``direct``   ``hsm_event_if.merger``         Events of the direct path
   ``lanes``    ``hsm_event_if.merger`` [NUM]   Events of each lane
   ``report``   ``hsm_axis_if.source``          Execution reports, 256 bits
   ``md``       ``hsm_axis_if.source``          Market data, 256 bits
   ``mirror``   ``hsm_mirror_if.merger``        ``gate``, ``taken_seq`` in;
                                                ``finished_valid``,
                                                ``finished_seq`` out
   ``cfg``      ``hsm_cfg_if.merger``           ``merger_idle`` status
   ``stat``     ``hsm_stat_if.merger``          Counter strobes
   ============ =============================== ============================================

3. Drain rule
=============

The sources are numbered for the drain as follows. Source 0 is the direct
path and source *l* + 1 is lane *l*. An entry's pending set is loaded from
its ``direct`` bit and ``lanes`` mask, and the merger always drains the
lowest pending source. This gives the order direct path first, then the
masked lanes in ascending order.

Every event taken from the drained source is passed to the channels. An
event with ``last`` set removes its source from the pending set. When the
last pending source delivers its end mark, the entry is finished and the
next entry is loaded in the same cycle, so consecutive messages follow
without a gap. A source not in the pending set is never read, even when its
FIFO holds events of later messages. A lane left out of a broadcast mask is
therefore simply skipped.

The selector takes the two oldest events of the drained source together
when the first is not an end mark and both channel queues have room for
what the pair adds to them. A pair therefore never spans two sources or two
messages, and the older event always enters its channel queue first. One
event per cycle is not enough, because a message gives about 2.3 events on
average at 20% crossing and a message arrives every second cycle.

An event of kind ``EVT_NONE`` is taken like any other event and gives no
beat. Event kinds above ``EVT_IMPLIED_TOP`` are treated as ``EVT_NONE``,
and the checker flags them. An entry whose pending set is empty (no direct bit
and no lane inside ``NUM_LANES``) finishes at once with no output. Mask
bits at and above ``NUM_LANES`` are ignored.

4. Event to beat mapping
========================

Each event gives zero, one or two report beats and zero or one market-data
beat. The following table gives the beats of each event kind.

.. table:: Beats per event

   =================== ====================================== ==================
   Event               Report beats                           Market-data beat
   =================== ====================================== ==================
   ``EVT_ACK``         ``RPT_ACK``                            none
   ``EVT_REJECT``      ``RPT_REJECT``                         none
   ``EVT_FILL``        ``RPT_FILL`` aggressor, then resting   ``MD_TRADE``
                       (uncross: bid, then offer)
   ``EVT_CANCELLED``   ``RPT_CANCELLED``                      none
   ``EVT_REPLACED``    ``RPT_REPLACED``                       none
   ``EVT_LEVEL``       none                                   ``MD_LEVEL``
   ``EVT_AUCTION``     none                                   ``MD_AUCTION``
   ``EVT_CONTROL_ACK`` ``RPT_CONTROL_ACK``                    none
   ``EVT_MASS_ACK``    ``RPT_MASS_ACK``                       none
   ``EVT_PHASE``       none                                   ``MD_PHASE``
   ``EVT_REFERENCE``   none                                   ``MD_REFERENCE``
   ``EVT_IMPLIED``     ``RPT_FILL`` of the event's order      ``MD_TRADE``
   ``EVT_IMPLIED_TOP`` none                                   ``MD_IMPLIED``
   ``EVT_NONE``        none                                   none
   =================== ====================================== ==================

Every beat carries ``global_seq`` and ``late`` from the order entry and its
own ``channel_seq``. Any field not listed below is zero, whatever the event
held there. The following table gives the report fields taken from the
event.

.. table:: Report fields by type

   ==================== ==========================================================
   Report               Fields copied from the event
   ==================== ==========================================================
   Ack, Replaced        session, instrument, side, order_id, quantity[15:0],
                        client_id
   Reject, Cancelled    as Ack, and reason
   Fill, aggressor      aggressor = 1, session, side, order_id, instrument,
                        quantity[15:0], price, leaves
   Fill, resting        aggressor = 0, contra_session as session, inverted side,
                        contra_order_id as order_id, instrument, quantity[15:0],
                        price, contra_leaves as leaves
   Uncross fill, bid    as Fill, aggressor, but with aggressor = 0
   Uncross fill, offer  as Fill, resting
   Implied fill         aggressor, session, side, order_id, instrument,
                        quantity[15:0], price, leaves, and implied = 1
   Control ack          session, instrument, client_id
   Mass ack             session, client_id
   ==================== ==========================================================

The following table gives the market-data fields taken from the event.

.. table:: Market-data fields by type

   ============== =====================================================
   Update         Fields copied from the event
   ============== =====================================================
   Level          side, instrument, price, quantity
   Trade          side, instrument, price, quantity, auction
   Implied trade  side, inverted when aggressor is 0, instrument, price,
                  quantity, and implied = 1
   Auction        side, instrument, price, quantity, client_id[31:0] as
                  imbalance
   Phase          instrument, phase
   Reference      instrument, price
   Implied top    the pair (``event_implied_pair``) as beat bits 237:133
   ============== =====================================================

An uncross fill is an ``EVT_FILL`` with ``auction`` set. Its main fields
hold the bid and its contra fields the offer, so the bid's report comes
first, and both reports carry aggressor 0. Its trade update carries the
event's side, which the lane sets to 0, and ``auction`` 1. The trade update
of every other fill carries ``auction`` 0.

The trade update of a fill is queued in the same cycle as its two reports.
It can leave before, between or after them, because the two channels are
independent.

An implied fill reaches the merger as one ``EVT_IMPLIED`` per order, the
aggressor (``aggressor`` 1) first and then its two source orders
(``aggressor`` 0). Each event gives one fill report with the implied bit
(report bit 252) set and one trade update with the implied bit (update bit
243) set and ``auction`` 0. The trade of a source order carries the
opposite of the order's side, so each of the three trades shows the side
of the incoming order on its own instrument. An ``EVT_IMPLIED_TOP`` gives
one implied top update laid out as ``md_implied_t``, whose pair is the low
105 bits of the event. Both implied bits are zero on every other beat.

5. Channel numbering
====================

Each channel counts its own beats in a 64-bit ``channel_seq``. The first
beat after reset carries 0 and each further beat on that channel carries
one more. The number is assigned when the beat enters the output buffer,
and beats leave that buffer in order, so the numbers on the port are
consecutive. The counter is built as two 32-bit halves. The upper half
takes a precomputed increment, which is refreshed the cycle after it is
used, because a second carry is 2^32 beats away.

6. Flow control and latency
===========================

Every input is ready while its FIFO has room, and ``ready`` is low while
``rst_n`` is low. Each output holds ``tvalid`` and ``tdata`` until
``tready``, and ``tlast`` is 1 on every beat. No ``tready`` reaches the
drain selector, because both channel queues and both output buffers
report their room from registered counts.

With no backpressure, the merger moves up to two events per cycle, one
report beat per cycle and one market-data beat per cycle. A fill takes two report
cycles. The market-data channel keeps running while the report channel
expands a fill, until the report queue is full. The event FIFO of a source
that is not being drained fills up and then holds its producer. That
source resumes when the merger reaches it.

The following table gives the unloaded latency. A cycle count *n* means
that a transfer accepted in cycle *c* shows ``tvalid`` high in cycle
*c* + *n*.

.. table:: Latency

   ================================================== ======
   Path                                               Cycles
   ================================================== ======
   Event accepted, its order entry already loaded     3
   Order entry accepted after its events              6
   ================================================== ======

The event path is one cycle each for the event FIFO, the channel queue and
the output buffer. An order entry normally reaches the merger well before
its lane events, so the longer order FIFO path is hidden. It shows only
for direct-path answers that arrive together with their entry.

7. Storage
==========

The following table gives the queues of the merger. Arrays over 4,096 bits
are placed in RAM through the RAM wrappers, and smaller ones are flops.

.. table:: Queues

   ====================== ======= ===== =========================
   Queue                  Entries Bits  Implementation
   ====================== ======= ===== =========================
   Order FIFO             258     70    ``hsm_fifo_ram``, 256 in RAM
   Event FIFO per source  16      245   ``hsm_out_merger_fifo``
   Report queue           4       291   ``hsm_out_merger_fifo``
   Market-data queue      4       180   ``hsm_out_merger_fifo``
   Report output buffer   2       257   ``hsm_fifo_flop``, beat and fill mark
   Market-data output     2       256   ``hsm_fifo_flop``
   buffer
   Gate candidates        2       70    Registers
   Finished numbers       8       64    ``hsm_fifo_flop``
   Channel marks          2 × 8   8     ``hsm_fifo_flop``, one per channel
   ====================== ======= ===== =========================

The report queue keeps only the event fields that report beats use. The
market-data queue holds the update already reduced to beat bits 243:133,
placed as in the beat. The pair of an implied top update lies in the same
bits, so every update type is formed into its beat alike.
``hsm_out_merger_fifo`` is a flop FIFO with a power-of-two depth that shows
its two oldest entries and can take or give two entries in a cycle. The
two oldest entries are copies held in output registers, loaded from the
storage, from the register behind them or from the inputs, so the drain
selector reads flops and not a 16-way selection. Its room flags come from
the registered count, so a pop never frees room in the same cycle. Both channel queues hold four entries so that a pair can enter
while two items still wait.

8. Status and counters
======================

``cfg.merger_idle`` is high when every queue is empty, no entry is
being drained or waits in a gate candidate register, and no finished strobe
is owed. It is registered, so it follows the queues by one cycle,
and it is 1 out of reset. The counter strobes are registered one cycle
after the transfer on the port. The following table gives them.

.. table:: Counter strobes

   ======================== ===============================================
   Strobe                   Pulses for
   ======================== ===============================================
   ``stat.report``          every report beat transferred
   ``stat.reject``          every ``RPT_REJECT`` beat transferred
   ``stat.reject_reason``   the reason of that reject, held until the next
   ``stat.fill``            the first report beat of every fill (one per
                            fill, also for an uncross fill) and the report
                            of the aggressor of every implied fill
   ``stat.md_update``       every market-data beat transferred
   ======================== ===============================================

The first beat of a fill, and the aggressor's report of an implied fill,
carries a mark beside it in the output buffer, because both beats of an
uncross fill have aggressor 0. The fill strobe counts that mark, so an
implied fill counts once.

``cfg.run`` is not used. The merger drains whatever it holds whether the
engine runs or not, so that the engine can reach idle after a stop.

9. Hot-Standby Mirror
=====================

9.1 Finished strobes
--------------------

The merger gives one strobe (``mirror.finished_valid`` with
``finished_seq``) for every loaded order entry, in sequence order, once
every report and market-data beat of that message has been taken at the
merger's outputs. The digest unit closes an interval on these strobes. Each
channel counts the beats queued for each entry and the beats its port has
taken, and an entry is reported once both channels have passed its mark and
every earlier entry has been reported. A message with no beat is reported
behind the message before it.

At most ``FINISH_DEPTH`` (8) messages can be loaded and not yet reported.
A further entry waits to load. Without output backpressure a message is
reported a few cycles after its last beat has been taken, so the limit
holds loads back only while the outputs are backpressured.

9.2 Record-taken gate
---------------------

While ``mirror.gate`` is set (MODE PRIMARY), an order FIFO entry starts to
drain only when its sequence number is below ``mirror.taken_seq``, the
number of the oldest record that mirror out has not yet taken. No beat of a
message therefore leaves before its record has left on mirror out. "Below"
is taken in wrap order, on the sign of the 64-bit difference, because the
sequence number wraps from 2^64 - 1 to 0.

With the gate set, entries pass through two candidate registers, where a
registered compare checks each against ``taken_seq``. An entry whose record
has been taken reaches the drain about two cycles later than with the gate
open. The two registers keep one entry a cycle, because the second is
compared while the first loads, so the throughput is unchanged. Without
backpressure on mirror out a record is taken a few cycles after its
release, ahead of the first lane event of its message. With the gate open
the head of the order FIFO loads directly and the drain sees no added
cycle.

10. Reset
=========

A low ``rst_n`` empties every queue, clears the current entry and sets
both channel sequence numbers to 0. While it is low, ``order.ready``,
``direct.ready``, every ``lanes[l].ready``, ``report.tvalid`` and
``md.tvalid`` are low. The ready and valid outputs are gated with
``rst_n`` directly, so they are also low in the first reset cycle, before
the queue counts have been cleared. A transfer offered in the first cycle
after reset is accepted.

11. Assertions
==============

The checker ``hsm_out_merger_chk`` is bound into every instance. The
following table gives its properties.

.. table:: Checker properties

   ============================ ===================================================
   Property                     Holds that
   ============================ ===================================================
   ``a_report_stable``          a report beat holds its data until ``tready``
   ``a_md_stable``              a market-data beat holds its data until ``tready``
   ``a_report_channel_seq``     report channel numbers run 0, 1, 2, ...
   ``a_md_channel_seq``         market-data channel numbers run 0, 1, 2, ...
   ``a_quiet_in_reset``         both ``tvalid`` are low in reset
   ``a_entry_seq_increasing``   each loaded entry has a later ``seq`` than the
                                one before it, since reset or the last
                                SEQ_BASE load
   ``a_entry_load_when_free``   an entry is loaded only when the previous one is
                                finished
   ``a_mask_in_range``          no entry names a lane that is not built
   ``a_single_pop``             at most one source is read per cycle
   ``a_pair_in_one_source``     a second event is taken only beside a first one
                                that is not an end mark
   ``a_pop_drained_source``     a source is read only while it is drained
   ``a_lowest_source``          a source is read only when no lower source is
                                pending
   ``a_known_kind``             every event taken has a defined kind
   ``a_one_last_per_source``    a source gives one end mark per entry
   ``a_every_source_ends``      an entry finishes only after exactly one end mark
                                from each of its sources
   ``a_take_oldest``            every event taken is the oldest unread event of
                                its source
   ``a_report_due``             report beats leave in the order their events were
                                taken, each with the beats of section 4 and the
                                ``global_seq`` of its entry, none lost or
                                repeated, and the implied bit set exactly on
                                the reports of ``EVT_IMPLIED``
   ``a_md_due``                 the same for market-data beats, the implied bit
                                set exactly on the trades of ``EVT_IMPLIED``
   ``a_gate_load``              with the gate set, an entry loads only when its
                                sequence number is below ``taken_seq`` in wrap
                                order
   ``a_gate_drain``             with the gate set, an event is taken only for a
                                message below ``taken_seq`` in wrap order
   ``a_taken_monotonic``        ``taken_seq`` never falls while the gate is set,
                                except on a SEQ_BASE load
   ``a_finish_in_order``        each strobe names the oldest finished entry not
                                yet reported
   ``a_finish_after_beats``     no beat of a reported message is still due
   ``a_finish_all_reported``    the finish logic is idle only when every
                                finished entry has been reported
   ``a_finish_single``          no strobe is repeated
   ============================ ===================================================

The checker ``hsm_out_merger_fifo_chk`` is bound into every
``hsm_out_merger_fifo``. It holds that the count stays within the depth,
that no write exceeds the room and no read exceeds the count, that a second
entry moves only with the first, and that the head is stable while it is
not read.

12. Message ordering model
==========================

12.1 Scope
----------

The message model ``model/order.m`` (Murphi, checked with rumur) follows
every message from its port to the two output channels. It holds two ports,
two lanes and queues of depth one everywhere: port FIFOs, the router input,
the order FIFO, the direct FIFO, each lane command FIFO and lane event FIFO,
and both output registers. Port 0 sends two messages and port 1 one.
Timestamps range over 0 and 1 with a hold window of 1, and time advances
freely up to 2. The lanes are either both enabled or lane 0 is disabled,
which makes the merger skip the lowest lane.

The message kinds are an add to one lane, a mass cancel (direct path and
every enabled lane) and an all-instruments phase change. The phase change
writes two direct events and, to each enabled lane, one uncross command and
an end command, so the router writes several commands per lane in drain
order. An add to a disabled lane is answered on the direct path alone. An
add gives an acknowledgement and a fill, and a fill gives two reports and a
trade. The router may write the order entry at any point of its message.

A message that a state does not expect is an error. A lane rejects a
command that interleaves two messages or goes back in sequence order, and
the merger rejects an event of another message at the head of the source
it drains.

12.2 Properties and results
---------------------------

The following table gives the properties checked.

.. table:: Model properties

   ==================================================== ==========================
   Property                                             Where checked
   ==================================================== ==========================
   A message that arrives inside the window is never    sequencer release rule
   released after a larger key
   Every queued message is released exactly once        invariant
   Order entries are drained in sequence order          merger entry pop
   Beats of each channel leave in sequence order, and   each output channel
   inside a message in drain order
   Every expected beat arrives once (none lost, none    output channels and final
   duplicated)                                          rule
   No deadlock                                          stuck-state detection
   ==================================================== ==========================

The following table gives the runs. The deadlock detection is set to
``stuck``, and the single rule that fires once everything is answered keeps
the final state from counting as stuck.

.. table:: Model runs

   ========================================== ============ ========== ========================
   Configuration                              States       Time       Result
   ========================================== ============ ========== ========================
   As committed                               13,700,589   83-105 s   no error
   Walk fed to lanes in turns (``PIECEWISE``  9,193        under 1 s  deadlock, as expected
   1, ``WALK_UNCROSS`` 4, one message)
   ========================================== ============ ========== ========================

The second run confirms that the model can find the deadlock of a router
that feeds the lanes of a table walk in turns. Lane 1 fills while the
merger still waits for the end mark of lane 0, which the router cannot
write. A release rule that ignores the window and the horizons was also
tried and gave the in-window ordering error at once.

The model first ran with four messages and three timestamps, and it was
stopped after ten minutes at 90 million states. It was cut to the size
above. It leaves out the following: more than three messages in flight,
timestamps beyond 1, ingress rejects other than an add to a disabled lane,
kills and replaces (they follow the same paths as mass cancels and adds),
injected messages, journal stalls, port enables, and heartbeats from a
port that still has messages to send.

12.3 Findings and choices
-------------------------

The checked design raised no counterexample. The following points were
settled while writing it and hold for the RTL.

* The merger may finish a message before the router has retired it. The
  router's own completion is not a condition of the drain.
* The order entry may be written before, between or after the commands of
  its message. The merger only needs it before it drains the message.
* The merger must accept ``EVT_NONE`` with ``last`` after other events of
  the same message, as a lane that closes a table walk with an end command
  gives.
* A disabled lane is left out of the mask, and the merger must never read a
  source outside the pending set. Such a source may hold events of a later
  message.

Each of the last two points, and the piecewise deadlock pattern seen from
the merger's side, is a directed test (section 13).

12.4 Running the model
----------------------

The model is run from the repository root with the following commands.

.. code-block:: sh

   mkdir -p build/model_order
   rumur --deadlock-detection stuck model/order.m -o build/model_order/order.c
   cc -O2 -mcx16 -o build/model_order/order build/model_order/order.c -lpthread
   build/model_order/order

13. Verification
================

The unit testbench ``dv/unit/merger/tb_merger.sv`` drives random order
entries and independent random event streams on all five sources, with
random gaps, and random ``tready`` on both outputs. Its reference and
message generator are classes in ``tb_merger_pkg.sv``. The reference
computes the expected beats from sections 3 to 5 and checks every beat
field by field, both channel numbers and the counter strobes. A watchdog stops a
run that exceeds 400,000 cycles or gives no output for 20,000 cycles while
beats are due. The following table gives the tests.

.. table:: Unit tests

   =========================== =================================================================
   Test                        Content
   =========================== =================================================================
   ``merger_random_*``         2,000 or 5,000 random messages, up to 6 events per source,
                               rates and backpressure changed every 200 messages
   ``merger_reset_*``          random traffic with two resets in mid-traffic, each followed by
                               a transfer on the order, direct and lane 0 inputs in the first
                               cycle after reset
   ``merger_directed``         latency of both paths, lane 1 backed up behind the end mark of
                               lane 0 with 60 events, a skipped lane 0 that holds a later
                               message, entries held back behind their events and the reverse,
                               then random messages of up to 20 events per source
   ``merger_implied_1``        2,000 random messages as above, with implied fill events (mostly
                               in groups of three) and implied top events among the lane events
   ``merger_implied_2``        random traffic and resets as above, with the same implied events
   ``merger_implied_directed`` two implied fills with their level and top events under each kind
                               of backpressure, counting implied reports, implied trades, top
                               updates and fill strobes, then 100 such fills on lanes 0 and 1 in
                               turn, which must keep the market-data channel busy (600 beats in
                               at most 608 cycles), then random messages with implied events
   ``merger_gate_*``           random traffic as ``merger_random_*`` (``merger_gate_2`` with
                               resets) with the gate set and records taken at a random rate,
                               held back for 150 to 300 cycles every 500 messages. Every
                               beat must belong to a taken record, and the finished strobes
                               must come in order, after the last beat of each message and
                               for every message
   ``lib_count64``             the channel counter (``hsm_count64``) across six carries into
                               the upper half, with the lower half forced close to its carry
   =========================== =================================================================

Every test passes in the simulator, and the four ``tb_merger`` variants
also pass when the testbench is built with Verilator.

Fields that must be zero are filled with random values in every event, so
a missing zero shows as a mismatch. Eight faults placed in the RTL by hand
(drain order, resting side, data held on backpressure, valid in reset, end
mark ignored, fill strobe, reason dropped, quantity width) were each caught
by these tests. Eight more in the implied paths (source trade side, implied
bit of the report, implied bit of the trade, implied bit of the aggressor's
trade only, fill mark on every implied report, pair moved by one bit,
aggressor bit forced, contra leaves reported) were each caught by the three
``merger_implied`` tests.

14. Implementation
==================

``make synth`` builds the merger alone at full size for the slow corner at
600 MHz, before layout, with 30 percent of the period for each port. The
following table gives the result of that run with the implied events.

.. table:: Synthesis at full size (``make synth``)

   ====================== ==================================================
   Item                   Value
   ====================== ==================================================
   Cells                  110,815
   Registers              26,407
   Worst setup slack      +27 ps before repair, from the count of the
                          market-data output buffer into the low half of
                          the market-data channel counter (``hsm_count64``)
   Layout estimate        +35 ps, from the pending set into the market-data
                          queue
   RAM macros             4 register files of 128 x 64 (order FIFO)
   ====================== ==================================================

The release tree gave 110,045 cells, +45 ps before repair and +39 ps in
the estimate. The merger without the implied paths, with the wider event
and on the same machine as the table, gave 109,179 cells, +24 ps before
repair on the same path and +61 ps in the estimate, into the report port.
The estimate path moved to the market-data queue because the pair of an
implied top update is selected in front of it. Before an earlier round of
RTL changes the same run met by 106 ps before repair and by 83 ps in the
estimate.

The two-wide FIFO (``hsm_out_merger_fifo``) loads its output registers on
compares of the registered count against each fill level, and the pushes
and pops of the cycle only select among those results. A compare on the
next count would put its adder after the pair decision and on the enable
of every output register bit. The whole engine at the one-lane size, as
``make pnr`` synthesizes it, had its worst merger path 105 ps short of the
clock before repair with the compare on the next count, into the second
output register of the report queue, and meets it by 89 ps with the
compares on the registered count. The event FIFOs hold their two oldest
entries in output registers, so the drain selector starts from flops. The
order FIFO keeps its count in a register whose steps are formed ahead of
the pop.

Most registers are the five event FIFOs (19,600 bits and two output
registers of 245 bits each). They stay in flops
because each is just under 4,096 bits. A 128-entry FIFO in RAM would hold
eight times as many events in four register-file macros per source, at the
cost of two more cycles on the event path.
