===========================================
Hongshui-ME Matching Engine: Verification
===========================================

.. sectnum::

Testbench
=========

The top-level testbench drives ``hsm_top`` through its flat ports only. It is
written in plain SystemVerilog classes with virtual interfaces and clocking
blocks, so it runs in the simulator for the tests and also builds under
Verilator for coverage. Bulk stimulus draws from seeded xorshift generators
rather than ``randomize()``. The reference model was written from the
interface specification without reading the RTL, and it defines its own
field layouts from the specification's bit tables.

The random message mix is set by shares of one roll per message. A roll
that falls in the mass-cancel share draws a mass cancel only 30% of the
time and otherwise falls through to the phase-change and reference-change
shares. A stream with ``control_percent`` 0 therefore still carries
reference changes unless ``mass_percent`` is 0 too. The shares are left as
they are, because every seeded stream of the test lists depends on them.

The following table lists the components.

.. table:: Testbench components

   ========================== ================================================
   Component                  Function
   ========================== ================================================
   ``hsm_tb_top``             Clock, interfaces, ``hsm_top``, cycle watchdog
   ``hsm_tb_system_if``       Reset and time core (ns from cycles at 600 MHz,
                              5/3 ns a cycle, with forward jumps)
   ``hsm_tb_port_driver``     One per ingress port, presents each message at
                              its scheduled arrival time and logs the
                              handshake cycle and time of day
   ``hsm_tb_traffic``         Gateway model: sessions, monotonic timestamps,
                              skew and jitter inside or beyond the window,
                              heartbeats, silent ports, malformed messages
   ``hsm_tb_dram``            AXI4 write subordinate with random AWREADY,
                              WREADY and B delays, injected SLVERR responses
                              and protocol checks
   ``hsm_tb_apb``             APB4 requester, register and table loading
   ``hsm_tb_output_monitor``  Report and market-data sinks with random TREADY
                              and stability checks
   ``hsm_tb_journal_monitor`` Rebuilds the record stream from completed
                              bursts, checks the consumer pointer
   ``hsm_tb_sequencer_model`` Ingress checks, ordering keys, release check
   ``hsm_tb_book_model``      Router, lanes and merger: every report, update,
                              order ID and channel sequence number
   ``hsm_tb_coverage``        Covergroups on port-level and model events
   ========================== ================================================

The tests use the reduced size (``LANE_INSTRUMENTS`` 64, ``LANE_SLOTS``
4,096) with one lane, or four lanes where the file list
``dv/tests/hsm_tb_l4.f`` is named. ``top_auction_open_all`` runs at the full
size of four lanes of 256 instruments and 32,768 slots
(``dv/tests/hsm_tb_full.f``).

Reference Model
===============

Sequencer model
---------------

The ingress model replays the handshakes of each port in port order. It
applies the checks in the specification's order, keeps the port watermark,
and gives each queued message its verdict, ordering timestamp, key, firm
and firm privilege. The time of day of the check is taken as the value at
the handshake. Stimulus keeps timestamps far from the 2^30 ns limit, so the
few cycles between handshake and check never change a verdict.

Each session's port state (configured, enabled, killed, throttle interval,
depth and ``tat``) starts unconfigured after a reset and changes by the
table writes of the testbench, applied between the handshakes in the order
of the write cycles. A test makes such a write while the session's port is
quiet, because a write during traffic takes effect at no defined message.
The throttle check keeps ``tat`` exactly in 70-bit signed arithmetic. An
accepted in-band kill sets the target's killed flag in port order.

A KILL_SESSION kill has no handshake, so its place in the port order is
taken from the journal. The records of one port keep the port's own order,
so the number of the port's records ahead of the injected record gives its
place among the queued beats, and among heartbeats it goes where the
watermark equals its timestamp. The place must follow every beat accepted
before the write and precede every beat accepted more than 16 cycles after
it (``kill_inject_cycles``). The model then queues the kill as specified,
with the watermark as its timestamp, the injected bit set and no check, and
never flags it late.

The journal gives the release order. The model checks that every queued
message appears exactly once, computes the late flag of each record from its
own release frontier, and compares every record with the queued message
with ``verdict`` and ``late`` filled in. A message that entered its port
no later than HOLD_WINDOW after its timestamp, less the ingress allowance
(``ingress_latency_ns``, 12 ns, the 6-cycle ingress latency rounded up),
must never be late, so the release order of such messages equals their key
order. A message that entered its port after a message with a larger key
had already produced its first report must be late.

Book model
----------

The book model processes the released stream and produces the expected
execution reports and market-data updates, each with its channel sequence
number. It holds per lane the slot table, generations, never-used counter,
free queue and transient counter, so every order ID is predicted. Levels are
FIFO queues of order records, and icebergs refresh at the tail. The model
covers router checks, phases, price-time matching, market, IOC, FOK with the
self-trade pre-check, post-only, STP in all three modes, replace with and
without priority, mass cancel and kill in slot order, and the uncross.

The uncross forms the demand and supply of all 256 levels of the band from
the open quantities and picks the level by the four rules of the
specification. It then allocates the volume head of the best bid level
against head of the best offer level, for the smaller of their shown parts
and the volume left, and refreshes an iceberg at the tail of its level. It
publishes the auction update, each fill as the bid's report, the offer's
report and a trade update with the auction flag, and the level updates in
the specified order. After the allocation the model checks that every
order of the side with the smaller total at the uncross price has filled in
full, and so has every better-priced order of the other side unless those
orders alone exceed the volume. The model reads two points of the
specification as follows. When one fill removes both orders, the bid's slot
enters the free queue before the offer's. The auction flag is set in trade
updates only, never in the auction update itself.

After every message the model checks that no instrument in OPEN is crossed
and that filled plus open plus cancelled equals the original quantity of
every order touched. A replace adds its change of open quantity to the
original quantity. At the end of a test every order is checked again.

Implied spread model
--------------------

The book model holds the instrument table as the router holds it: the
configured flag, kind, legs, phase and reference price of every entry. Lane,
local index and base are taken from the configuration, because they cannot
change while an entry holds a relation. Spread entries are written through
the INSTR registers only, as software writes them. Before each write the
environment works out the outcome from the table rules of the implied spread
specification, in their order, with the phases that the stimulus has set
in-band, and checks INSTR_STATUS and PSLVERR against it. An accepted write
goes into the stimulus model at once and into the checking model from the
sequence number that NEXT_SEQ shows while the engine is stopped.

The model keeps a phase flag per instrument, as the lane does. The flag is
set when the uncross of the instrument ends and cleared when an instrument
in a relation leaves OPEN. A relation is active while the flags of its three
instruments are set.

Implied levels are computed from the best levels of the two source books and
the saturated offset of the relation. The sweep takes at each step the best
of the real opposite level and the implied price of each active relation of
the instrument, the real level first at equal price and the lower spread
number first among relations. A real level is swept whole before the next
step, because real fills cannot change a source book. An implied fill takes
the smallest of the aggressor's remainder and the shown parts of both source
heads. It gives the three fill reports and the three trades in the
specified order, and an iceberg head is refreshed at the back of its level.
Self-trade prevention compares the aggressor with both heads before the
fill. FOK orders see real liquidity only. A post-only add or replace in OPEN
is rejected when it reaches the real or the implied opposite best, and this
includes a replace that keeps its place, because a resting order can lie
through an implied cross.

A source level that a fill or an STP cancel empties is published at once. A
source level that keeps orders is noted once per run, however often the run
changes it, and published with its total of that moment when the run ends.
A run ends before the sweep starts a real level and when the sweep stops,
which puts these updates ahead of the cancel or the level update of the
remainder. The notes come out by the spread number of their relation and
then by source. A noted level that a later step of the run empties has had
its update already and is skipped.

After every message, and for a broadcast after the part of each enabled
lane, the model computes the implied top of every instrument and side of the
lane that holds a relation. Every top that differs from the last one
published is published, in ascending instrument order and bid before ask,
two to a beat. Comparing after every message gives the same beats as the
triggers of the specification, because a top changes only with a source
best price, a source best total or the activity of a relation.

The check that no book is crossed in OPEN covers real books only, because
the books of a relation may imply a cross among resting orders. The model
reads three points of the specification as follows. The two source orders
of an implied fill free their slots in source order. The phase flags of a
new relation start clear, which the table rules allow because none of its
instruments is OPEN when it is written. A top without a price keeps its
instrument and side, with level and quantity 0.

The following table gives the table helpers of the environment.

.. table:: Instrument table helpers

   =========================== ================================================
   Helper                      Function
   =========================== ================================================
   ``strip_tables``            Eight strips of four outrights with their three
                               consecutive spreads and one outright without
                               spreads, 64 instruments outside OPEN on the
                               lanes of the build. Leg step and band shift
                               differ per strip, so some spreads trade at
                               negative prices and the level offset differs.
   ``write_entry``             One INSTR_CMD write of an entry, with
                               INSTR_STATUS and PSLVERR checked against the
                               rules
   ``write_spread``            A new spread on its front leg's lane, with its
                               band centred on base(front) - base(back)
   ``remove_spread``           The spread entry written with configured clear
   ``read_entry``              An INSTR_CMD read, links and link-valid bits
                               included
   ``expected_table_status``   The outcome that the rules give for a write now
   =========================== ================================================

The scoreboard decodes an implied top beat (type 6) into its two tops and
compares each field. The implied flag of fill reports (bit 252) and of trade
updates (bit 243) is compared with the other fields of the beat. The
covergroups in the following table cover implied matching.

.. table:: Implied matching covergroups

   ===================== ============================ ==================================
   Covergroup            Sampled at                   Bins
   ===================== ============================ ==================================
   ``implied_fill_cg``   Book model, every implied    aggressor as spread, front leg or
                         fill                         back leg, crossed with its side
   ``implied_stp_cg``    Book model, every STP        mode, by same-firm head (first,
                         firing at source heads       second or both)
   ``implied_tie_cg``    Book model, every sweep      real level ahead of an implied
                         step at a tied price         price, two relations at one price
   ``implied_top_cg``    Received implied top beats   one or two tops, with and without
                                                      a price
   ``top_cause_cg``      Book model, every message    message, barrier, mass cancel,
                         that publishes tops          kill
   ``table_refusal_cg``  Implied tests, every         RUNNING, LEGS, LEG_FULL,
                         refused INSTR_CMD write      SAME_LEGS, LOCKED, OPEN
   ===================== ============================ ==================================

A refused table write is sampled with the code that the rules give, after
the environment has checked INSTR_STATUS against it. SLOTS has no bin,
because it needs more than 64 instruments on a lane, which only the
full-size build has, and ``make coverage`` leaves that build out.
``top_implied_table_slots`` checks it there.

Scoreboard
----------

Every execution report, market-data update and journal record is compared
bit for bit with the model, and a mismatch is printed field by field. The
comparison runs after the engine drains, because the release order is only
known once the journal holds it. A test fails on any mismatch, protocol
error, watchdog expiry or failed directed check.

Test Plan
=========

Each use case and corner case of the requirements has a test in
``dv/tests/tests.list``. The following table gives them with their cover
points and their status on the integrated design. A failing test stays in
the list and is tracked as a known issue. Each line of
``dv/known_issues.txt`` names the test, the runs it concerns (``all``,
``test`` or ``coverage``) and the failure it excuses, as a pattern that
every failing line of the test's log must match. The failure is excused
only when the last failing line is the bench's TEST FAILED verdict. Any
other failure of a listed test, a run that ends before its verdict, a
simulator killed by a signal, a time-out or a build error fails ``make
test``, ``make coverage`` and CI. A test listed twice or a line with an
unknown run fails every run, and a line that names no test fails every run
of the whole test list.

.. table:: Tests

   ============================ ================================== ================================= =================
   Test                         Requirement                        Cover points                      Status
   ============================ ================================== ================================= =================
   top_smoke_types              Every message and report type      message, report and update types  pass
   top_smoke_rejects            Every reject reason except         reject reasons                    pass
                                THROTTLED and NO_FREE_SLOT
   top_random_matching_s1..s5   Use case 1, five seeds, 20%        fills per order, levels swept,    pass
                                crossing, backpressure             cancel reasons, port full
   top_random_matching_l4       Use case 1 on four lanes           as above                          pass
   top_fair_sequencing          Use case 2, late arrivals, a port  late flags, time jump past 2^31   pass
                                silent across a 2^31 ns jump
   top_replay                   Use case 3                         report, update, journal identity  pass
   top_reset_traffic            Reset in mid-traffic, first-cycle  ``reset_cg``, every bin busy      pass
                                access, random start state
   top_performance              Targets 1 to 3                     printed figures                   pass
   top_review_reject_timestamp  Rejected message keeps its         no late flag under two orders     pass
                                timestamp
   top_review_replace_lane      Replace naming another lane        INSTRUMENT_MISMATCH               pass
   top_review_cancel_transient  Cancel of a transient ID           UNKNOWN_ORDER                     pass
   top_review_journal_consumer  Journal stalls at the consumer     no overwrite, no loss             pass
   top_review_fok_stp           FOK with STP and same-firm or      FOK cancels                       pass
                                iceberg quantity in range
   top_journal_error_retry      Two failing bursts outstanding,    JRN_STATUS, JRN_COMMIT            pass
                                then retry
   top_corner_store             Exhausted store, stale cancel      NO_FREE_SLOT, ``slot_cg``,        pass
                                after reuse and after IOC churn    ``lookup_cg`` stale
   top_corner_sweep             Sweep of 256 levels with STP       ``sweep_stp_cg`` inner STP in a   pass
                                                                   sweep of all 256 levels
   top_corner_silent_port       A port whose heartbeats stop       ``release_cg`` stopped            pass
   top_corner_mass_refill       Empty mass cancel, then an add     free-queue allocation             pass
                                from the free queue
   top_corner_mass_full         Mass cancel of 3,996 orders, the   MASS cancels, priority kept       pass
                                other session keeps its place
   top_corner_fok_hidden        FOK equal to visible plus hidden   ``fok_cg``, every outcome with    pass
                                quantity, one more, visible only   and without hidden quantity
   top_corner_order_ids         Cancel and replace naming a slot   ``lookup_cg`` beyond, empty,      pass
                                beyond LANE_SLOTS, an empty slot   transient
                                and a transient ID
   top_corner_kill_throttle     Kill and throttle on one session,  ``kill_cg`` throttled bins,       pass
                                in-band and by KILL_SESSION,       ``throttle_cg`` mass cancel and
                                throttled mass cancel and control  control
   top_auction                  Use case 4, two opens, a halt, an  auction updates                   pass
                                all-instruments close and reopen
   top_auction_no_cross         No cross, one side empty, empty    zero-volume auction updates       pass
                                book
   top_auction_ties             Tied volume, tied imbalance,       ``price_rule_cg`` imbalance and   pass
                                reference inside the tie, outside  reference, every reference place
                                the band and outside the crossed
                                range
   top_auction_edges            Crossing at levels 0 and 255,      uncross price at the band edges   pass
                                market orders resting in PREOPEN
   top_auction_iceberg          Hidden quantity decides the        uncross fills, iceberg refresh    pass
                                price, refresh during allocation,
                                same-firm orders with STP set
   top_auction_boundary         Phase change between orders 1 ns   PHASE reject before the open      pass
                                apart and at its own timestamp on
                                another port, halt and reopen
   top_auction_reopen           HALTED reopen, PREOPEN and HALTED  book not crossed after the open   pass
                                through CLOSED to OPEN, OPEN to
                                OPEN
   top_auction_store_full       Uncross on a lane whose store is   NO_FREE_SLOT, free-queue order    pass
                                exhausted, volume past 2^24
   top_auction_lane_disabled    Lane outside the walk mask, four   LANE_DISABLED, no uncross on the  pass
                                lanes                              lane
   top_auction_walk_gaps        All-instruments opens in which     end of every lane's walk          pass
                                some enabled lanes have nothing
                                to open, four lanes
   top_auction_open_all         All-instruments open of 1,024      output backpressure               pass
                                random books at the full size
   top_auction_random_s1..s3    Phase changes mixed into random    uncrosses with volume             pass
                                traffic, one lane
   top_auction_random_l4        As above on four lanes             as above                          pass
   top_auction_replay           Use case 3 on a stream with phase  report, update, journal identity  pass
                                changes
   top_phase_lane_single        Set-phase, set-reference, add,     LANE_DISABLED, phase and          pass
                                replace and cancel for a disabled  reference kept
                                lane, then the lane enabled again
   top_phase_lane_open_all      All-instruments open with a lane   phase kept on the disabled lane,  pass
                                off that holds crossed call books  uncross once enabled
   top_phase_lane_random_s1..s2 Random phase changes, LANE_ENABLE  segments with lanes off           pass
                                drawn between segments
   top_phase_lane_absent        Set-phase, set-reference and adds  LANE_DISABLED, no phase update    pass
                                for an instrument on a lane that
                                the build does not have
   top_kill_session             Use case 5, kill                   KILL cancels                      pass
   top_kill_queued              In-band and APB kills while the    SESSION_KILLED, KILL cancels      pass
                                target's orders wait in the port
                                queue
   top_kill_mass_adjacent       Kill and mass cancel of one        MASS and KILL cancels             pass
                                session in adjacent sequence
                                numbers, in both orders
   top_kill_empty               Kills of sessions without orders,  kill released below the frontier  pass
                                of an unconfigured session and on
                                a disabled port
   top_kill_rejected            Kill without the control           NO_PRIVILEGE, BAD_FIELD           pass
                                privilege, kill of another port's
                                session, a self-kill
   top_kill_pending             Second KILL_SESSION while the      PSLVERR                           pass
                                first waits at a full queue, a
                                third once it is in
   top_kill_reenable            SESS_FLAGS clears the killed flag  killed flag read back             pass
                                after an in-band and an APB kill
   top_kill_first_cycle         KILL_SESSION in the first cycle    kill injected after reset         pass
                                after a reset that hits a kill
                                scan and a pending KILL_SESSION
   top_review_kill_watermark    Review case S3, and an APB kill    no TS_BEHIND, kill never late     pass
                                on a port behind the frontier
   top_throttle_edges           Empty, full and one-token buckets, THROTTLED, tat read back          pass
                                refill cap, widest fields, tat
                                near 2^64, a throttled kill
   top_throttle_random_s1..s3   Use case 5, throttle with random   THROTTLED, tat read back          pass
                                rates, bursts and time jumps
   top_counters                 Every counter after random         counters read during traffic      pass
                                traffic with kills and throttles
                                on four lanes
   top_kill_full_store          Use case 5, kill of 4,096 orders,  KILL cancels, priority kept       pass
                                the other session keeps its place
   top_mass_full_store          Use case 5, mass cancel of 4,096   MASS cancels, priority kept       pass
                                orders, as above
   top_activity_stall           Journal, report and market-data    stall and release, nothing lost   pass
                                enables cleared under traffic
   top_hot_instrument           Lane rate and fill bound, one      printed figures                   pass
                                instrument
   top_sram_accesses            Target 3, lane SRAM accesses per   printed figures                   fail, target
                                add and cancel                                                       missed
   top_activity_heartbeats      Target 3, heartbeats only with     printed figures, implied tops of  pass
                                two strips of spreads, RAM part    the spreads, nothing released in
                                (``make activity`` runs it on the  the window
                                netlist for the flops)
   top_apb_timing               Register access timing, every      wait states per register group,   pass
                                register group and both table      session hold-off under line rate,
                                windows, session hold-off bound,   INSTR_CMD read at 2 wait states
                                instrument reads with both         with the outputs or the journal
                                outputs held for 4,000 cycles,     held, entries equal to the
                                during an all-instruments walk     model's table, every output after
                                and with the journal held          release
   top_apb_timing_l4            The same on four lanes             as above                          pass
   top_apb_id                   ID after reset, after a write and  block code 0x4853, version 1.1    pass
                                while running
   top_idle_lane_disabled       Invalid buses hold, a lane         idle cycles of every waived bus   pass
                                disabled by LANE_ENABLE beside     of the disabled lane
                                three working lanes
   top_seq_wrap_primary, _l4    PRIMARY with SEQ_BASE 2^64 - 8,    every output across the wrap,     pass
                                24 resting adds                    NEXT_SEQ, records on mirror out
   top_seq_wrap_off             OFF with SEQ_BASE 2^64 - 4, then   merger checks across the wrap and pass
                                a lower SEQ_BASE loaded while      after a lower load
                                stopped and a second wrap
   top_seq_base_writes          SEQ_BASE written while running     NEXT_SEQ kept while running,      pass
                                and loaded again while stopped     loaded while stopped
   top_apb_reset_pready         PREADY at power-up and in every    PREADY low with ``rst_n`` low,    pass
                                cycle of resets of 1 to 3 cycles   access after reset
                                that fall in an access
   top_auction_reset_hold       Reset after an uncross, tables     no checker fires after the reset  pass
                                loaded again, traffic
   ============================ ================================== ================================= =================

The port disable and re-enable rule is tested only at unit level
(``ingress_enable``, ``seq_reenable``).

Implied spread matching
-----------------------

The implied spread tests run on the strip table or on a few hand-set
relations, and every beat is compared with the model through the
scoreboard. Each directed test also checks its outputs against values
worked out by hand, once on the beats at the ports and once on the
model's beats, so that a disagreement of the model shows apart from a
design fault. The following table gives the tests with their status on
this tree.

.. table:: Implied spread tests

   =============================== ============================================ ========
   Test                            Content                                      Status
   =============================== ============================================ ========
   top_implied_in_out              Implied in and out with spread, front-leg     pass
                                   and back-leg aggressors, buy and sell, every
                                   report, leaves and trade side
   top_implied_priority            Real fills before implied at equal price,     pass
                                   two spreads of one outright with the lower
                                   spread first, equal tops summed
   top_implied_strip               A new best bid of the middle leg of two       pass
                                   spreads changes four tops, which go to none
                                   on cancel
   top_implied_stp                 Each STP mode mid-sweep on the first and      pass
                                   the second source and on both heads
   top_implied_stp_heads           Cancel aggressor and cancel both when both    pass
                                   source heads belong to the aggressor's firm
   top_implied_source_levels       Source level updates: several fills at one    pass
                                   pair of levels, runs ended by a real level,
                                   the limit and an IOC remainder, a level
                                   emptied mid-run, both emptied by one fill
   top_implied_source_stp          Source level updates with STP cancel          pass
                                   aggressor, cancel resting (level kept and
                                   emptied) and cancel both
   top_implied_source_alternate    One run alternating between two relations     pass
                                   of an outright, kept levels by spread
                                   number and source
   top_implied_fill_counter        Lane FILLS and CNT_FILLS over APB after       pass
                                   three real and four implied fills
   top_implied_iceberg             Iceberg at the first and the second source    pass
                                   head refreshed at the back
   top_implied_band_edges          Levels 0 and 255 of each band and one tick    pass
                                   beyond, negative spread prices
   top_implied_fok                 FOK on real liquidity only, filled from real  pass
                                   or cancelled when only implied would cover
   top_implied_post_only           Post-only add and replace rejected by         pass
                                   implied liquidity, one tick short rests
   top_implied_post_only_cross     Replaces at their own price through an        pass
                                   implied cross
   top_implied_order_types         Market, IOC and crossing replace take         pass
                                   implied liquidity
   top_implied_halt_reopen         A leg halted (tops to none) and reopened      pass
                                   with its uncross, also through an
                                   all-instruments walk
   top_implied_mass_kill           Mass cancel and kill over related books,      pass
                                   tops once at the end
   top_implied_table               Every refused table write with INSTR_STATUS   pass
                                   and PSLVERR, rule order, reference-only
                                   write, links read back, removal
   top_implied_table_slots         Full size: 64 relation slots a lane, SLOTS,   pass
                                   slots returned on removal
   top_implied_review_i1           Design review finding I1, back to back, with  pass
                                   a stall and with the outputs held
   top_implied_review_i2           Finding I2, activation total and removal      pass
   top_implied_review_i5           Finding I5, an order resting through an       pass
                                   implied price outside its band
   top_implied_random_s1 to s3,    3,000 random messages of every type on the    pass
   top_implied_random_l4           strip table with leg phase changes
   top_implied_replay              The spread stream under two backpressure,     pass
                                   DRAM and jitter settings, identical outputs
   top_implied_figure_throughput   Release rate of the spread mix on four lanes  pass
   top_implied_figure_hot          Hot strip outright in two spreads             pass
   top_implied_figure_latency      Acknowledgement and first implied fill        pass
   top_implied_figure_cycles       Cycles of implied fills and of commands with  pass
                                   relations
   top_implied_figure_sram         Lane SRAM accesses of adds and cancels with   pass
                                   relations
   long_implied_random_s1 to s5    200,000 random messages on the strip table,   pass
                                   ``make test-long``, s5 on four lanes
   =============================== ============================================ ========

The hot strip outright meets its figure on this tree. On the release 1.1
tree ``make test-long JOBS=2`` ran the five long runs, two at a time, in 324 to
540 s each beside other simulations, and all passed. They gave 4,938 to
6,248 implied fills a seed, each equal to the model's, among 27,747 to
31,602 fills and 14,139 to 14,866 phase updates. Running all five at once on the
8-core machine beside other simulations ran out of memory.

Hot-standby mirror
------------------

The pair testbench (``dv/tb/hsm_tb_pair_top.sv``) joins a primary and a
standby ``hsm_top`` through a link model with random stream backpressure
and delay, a finite depth, cut and hold, and fault injection (a flipped
record bit, an unknown kind, a shifted boundary), and delays the published
counts at random without letting them fall. Both engines are loaded with
the same tables and settings before the first message. The primary is
checked against the reference model as in every top-level test. At the end
of a run the environment checks every record on the link against the
journal and the model's sideband, every boundary, and every digest's CRC
and beat counts recomputed from the primary's checked outputs whose
sequence numbers lie in its interval, taken in wrap order, and that the
digests together hold every output beat. With QUIET
clear the standby's beats equal the primary's, with QUIET set none leave
before failover, and the standby's journal and session entries equal the
primary's. After a failover the model is continued from the mirrored
records (throttle state, kills, the watermark raised to the frontier and
late flags) and checks the old and the new primary. ``+MIRROR_OFF`` runs
the same streams with both engines OFF, to tell a mirror fault from an
engine fault. The following table gives the pair tests.

.. table:: Pair tests

   =============================== ============================================ ========
   Test                            Case                                         Result
   =============================== ============================================ ========
   top_mirror_off                  OFF discards and counts mirror-in beats and  pass
                                   sends nothing
   top_mirror_refused_writes       Every refused mirror write gives PSLVERR     pass
                                   and no effect
   pair_random_s1 to s5            2,000 random messages of every type on the   pass
                                   strip table with kills and throttles,
                                   INTERVAL 2 to 8, QUIET on two seeds
   pair_replay                     One stream under two backpressure and        pass
                                   jitter settings, identical outputs
   pair_interval_2, _16            Smallest and largest interval                pass
   pair_idle_close                 Idle closes, one after the merger finished   pass
   pair_queue_full                 Boundary queue full with standby outputs     pass
                                   held and QUIET clear
   pair_flip_bit                   One flipped record bit: mismatch in exactly  pass
                                   that interval with its sequence numbers
   pair_link_error_kind, _seq      Unknown kind and wrong boundary sequence     pass
                                   number: LINK_ERROR, standby drains
   pair_failover_sessions          Killed and throttled sessions and late       pass
                                   arrivals before failover
   pair_failover_quiet, _s2        Failover with the primary's outputs          pass
                                   backpressured and QUIET set, the held beats
                                   leaving the new primary from the next
                                   channel number
   pair_primary_reset, _s2         Primary reset at every phase of an interval  pass
                                   at INTERVAL 2, then failover, one reset
                                   with the journal's BVALID high
   pair_out_backpressure_reset     Mirror-out backpressure, primary reset       pass
   pair_link_cut                   Link cut before failover                     pass
   pair_detach_stuck               Detach with mirror in held not ready         pass
   pair_reset_standby, _primary    Reset of one engine alone in mid-traffic     pass
                                   with an access in the first cycle after
   pair_throughput                 Rate and latency of a PRIMARY on four        pass
                                   lanes, QUIET standby keeping up
   pair_link_rate                  Link beats a cycle at INTERVAL 2 and         listed
                                   MIRROR_IDLE 3 at full rate
   pair_seq_wrap_standby, _l4      SEQ_BASE 2^64 - 10, 40 records, every        pass
                                   interval compared equal across the wrap
   pair_seq_wrap_random            SEQ_BASE 2^64 - 200, 600 random messages on  pass
                                   four lanes at INTERVAL 5, outputs held
                                   across the wrap so that boundaries past it
                                   meet earlier beats, every digest against
                                   the checked beats, no mismatch
   pair_detach_hold                Detach with random mirror-out ready, bus     pass
                                   equal to the last transfer while TVALID is
                                   low
   pair_failover_first_digest      First digest of a new primary, with          pass
                                   replayed records and with held beats of an
                                   earlier interval, against a CRC-64 of the
                                   checked beats
   pair_standby_reset_replay       One-cycle standby reset 0 to 23 cycles       pass
                                   into a replay, then a checked run
   long_pair_random_s1 to s5       200,000 messages, ``make test-long``         not run
   =============================== ============================================ ========

The listed tests are in ``dv/known_issues.txt``. The received-digest queue
was never seen full in a pair test, because the boundary queue fills first,
so its stall is covered only by the digest unit bench (``digest_full``).
The mirror and digest units have their own benches (``dv/unit/mirror``
and ``dv/unit/digest``), each with a model written beside it, and the
digest bench checks its CRC against a bit-serial CRC-64/ECMA-182 of its
own.

Session protection and counters
-------------------------------

The kill and throttle tests compare every journal record, report and
update with the model. ``top_throttle_edges`` also checks each verdict
against one worked out by hand from the token rule, and the throttle tests
read ``tat`` of every throttled session back through the session window
after the run. The counter tests read every port, lane and engine counter
(LO then HI) after the engine drains and compare it with the value counted
from the model's journal records, reports and updates. The stall counters
have no model value and are only checked for monotonic growth. While
traffic runs, the tests read every counting register again and again, and
a value must never fall or exceed its final value. Counts stay below 2^32
at the top level, so a torn read cannot be seen there, and the register
unit test covers the wrap of the low half.

The full-store tests fill lane 0 with the victim's orders, every 32nd
order at the same level coming from another session, and put the victim's
remaining orders on lane 1, so the victim holds ``LANE_SLOTS`` orders in
all. After the kill or mass cancel a market sell order sweeps lane 0, and
the other session's orders must fill best level first and within a level
in their original order. The suite runs them at 4,096 slots on four lanes.
``long_kill_full_store`` and ``long_mass_full_store`` in
``dv/tests/long.list`` run them at the full size (32,768 slots on each of
four lanes), where the victim holds 32,768 orders and the other session
1,024. Both pass, with one cancel report for each of the 32,768 orders and
the other session's 1,024 orders filled in their original order. A run
takes five to seven minutes.

``top_activity_stall`` clears the enable of the journal, then of the
report channel, then of the market-data channel, each while the engine is
stopped, and sends traffic. After 3,000 cycles nothing may have left
through the disabled unit. The enable is then set again under traffic, and
every output must match the model.

The tests read the specification as follows where it leaves a choice.
CNT_FILLS and the lane FILLS count one per fill (one trade update), not per
report, and one per implied fill, which gives three trade updates.
``top_implied_fill_counter`` checks the implied case. A KILL_SESSION kill
waits for room when its port queue is full, so a second write in that time
completes with PSLVERR. After a reset the killed flag set by a
KILL_SESSION kill can be read through SESS_FLAGS before any table write. An ACTIVITY enable may be set again while the
engine is stalled at that unit, since the stall lasts until it is.

Price search unit
-----------------

The price search ``hsm_auction`` has its own testbench in
``dv/unit/auction``. It presents level quads in the specified order with
random idle cycles, holding each quad and ``side_end`` until it is taken,
and compares every result with a brute-force model that evaluates all 256
levels in 64-bit arithmetic. The monitor checks ``busy`` and both
``quad_ready`` windows with the two-cycle turn between them in every
cycle, that ``result_valid`` comes exactly 16 cycles after the second
``side_end`` is taken, and that the count from ``start`` equals
``Na + Nb + 20`` plus the idle cycles inside the windows, as the unit
specification states them.
The model also names the rule that decided each price, so the directed
books fail if they stop reaching their case. The following table gives the
tests.

.. table:: Price search tests

   ======================== ============================================= ==========
   Test                     Stimulus                                      Status
   ======================== ============================================= ==========
   auction_directed         Empty and one-sided books, adjacent levels,   pass
                            each tie rule, references outside the band
                            and at the 34-bit limits, crossing at levels
                            0 and 255, totals of 2^33 − 1 on every level
   auction_random_s1, s2    3,000 random books each: sparse, dense,       pass
                            one-sided, near the width limit, wide
                            crossing, apart, tiny totals, band edges
   auction_random_nogap     2,000 random books with no idle cycles        pass
   auction_reset            Reset while quads are fed, result fields 0    pass
                            in reset, start in the first cycle after it,
                            then 21 books
   ======================== ============================================= ==========

In ``auction_random_nogap`` the longest uncross, a book of 64 quads on
both passes, took 148 cycles from ``start`` to ``result_valid``, as the
unit specification states.

The model still applies the fourth rule of the price (the lower price),
although no book lets it decide (see Coverage, Price rule).

Bus hold checks
---------------

The requirement that invalid buses hold their value is checked by the
bound checker ``hsm_hold_chk``. It takes a valid, a data bus of ``WIDTH``
bits and a ``LATENCY`` that delays the valid of a RAM read request to the
cycle of its result. Its assertion ``a_hold`` states the rule: from the
cycle after the first cycle with the (delayed) valid high since reset
ended, in every cycle with the valid low the data equal the data of the
cycle before. The comparison is a case equality, so data that stay
unknown pass. The binds are in ``rtl/top/hsm_hold_bind.sv``, which
``rtl/hsm_chk.f`` lists, so every top-level test runs them. Of the unit
benches only the register bench reads that file.

The following table gives the buses checked in every top-level test.

.. table:: Buses checked in every top-level test

   ============================== ========================== ================================
   Bus                            Valid                      Data
   ============================== ========================== ================================
   Every ``hsm_fifo_flop`` and    ``out_valid``              ``out_data``
   ``hsm_fifo_ram`` head
   ``rpt_t*``, ``md_t*`` and the  ``tvalid``, or a beat       ``tdata``, ``tlast``
   merger streams behind them     waiting behind a closed
                                  channel enable
   ``jrn_aw*``                    ``jrn_awvalid``            id, addr, len, size, burst
   ``jrn_w*``                     ``jrn_wvalid``             data, strb, last
   ``apb_prdata``                 PSEL, PENABLE, PREADY and  ``apb_prdata``
                                  not PWRITE
   Sequencer to journal, router   ``valid``                  ``data``
   Router to merger order FIFO    ``valid``                  ``entry``
   Router direct events           ``valid``                  ``evt``
   Instrument table read,         ``ack`` of a read          ``rdata``, of a session read its
   session table read                                        flags and token state
   Instrument table request       ``req``                    write, addr, wdata
   Session table request          ``req`` of any port        write, addr, wdata of port 0,
                                                             which every port shares
   Lane table copy fields         ``cfg_write`` of the lane  ``cfg_local``, ``cfg_instrument``,
                                                             ``cfg_base``
   Settings with a load strobe    ``jrn_consumer_load``,     ``jrn_consumer``,
                                  any ``kill_req``           ``kill_session``
   Sequence base                  setup cycle of a write to  ``seq_base``, one cycle later
                                  SEQ_BASE_LO or
                                  SEQ_BASE_HI
   Mirror out                     ``mir_out_tvalid`` low     ``tdata`` and ``tuser`` equal to
                                  after a transfer           the last transfer
                                  (``a_out_hold`` of the
                                  mirror checker)
   Counter strobes                ``late``, ``reject``       ``late_port``, ``reject_reason``
   Order store allocation         ``alloc_valid``            ``alloc_entry``
   Port head to sequencer         ``head_valid``             ``head``
   Router to lane                 ``valid``                  ``cmd``
   Lane to merger                 ``valid``                  ``evt``
   Lane FIFO to matcher           ``in_valid``               ``in_cmd``
   Matcher to ladder forward      ``forward_best``           instr, side, value
   Trailing stage                 ``post_valid``             ``post``
   Sweep result                   ``done``                   remaining, stopped, refused
   Uncross to price search        ``quad_valid`` or          side, index, totals
                                  ``side_end``
   Price search reference,        ``start``,                 ``ref_level``, price, volume,
   result                         ``result_valid``           imbalance, flags
   Other requests and results of  each request, one cycle    its fields
   the lane's book ports and the  later for a result
   engine ports
   ============================== ========================== ================================

Seven fixes made these buses hold, each by a register that loads only on a
transfer. An ``hsm_fifo_flop`` that empties leaves its read pointer on the
entry just taken and steps past it with the next push, which holds the
report, market-data, lane event and lane command buses. The best-price
fields of the matcher's trailing stage load only with a best write, which
holds the forward bus to the ladder. The sequencer keeps the port of the
last late release for ``late_port``. The order store shows the entry last
taken on ``alloc_entry`` while no slot is free. The register block copies
the window registers into the session and instrument table requests as a
request starts (139 and 87 flops), so software can rewrite the window
between requests. The router keeps a copy of the table copy fields for
each lane (50 flops a lane), loaded only by a write to that lane. The sweep
shows its result live in ``S_DONE`` and a copy taken there afterwards (18
flops a lane), because its working registers reload while it waits for a
start. None of these adds a cycle or changes what a valid transfer
carries.

The buses of the following table carry no checker, because a hold register
would cost more than the toggles it saves. The reasons are also written
beside the binds.

.. table:: Waived bus hold cases

   ====================== ============================================== ===============================================
   Class                  Buses                                          Reason
   ====================== ============================================== ===============================================
   Lane book requests     Every request of the lane's store and ladder   About 490 flops a lane at the lane ports and a
                          ports, and the requests of the matcher's own   2:1 mux on every field, which would put the late
                          and cancel ports named in the bind file        request decisions back on the address paths. The
                                                                         RAMs and flop arrays load only under their
                                                                         enables.
   Sweep and uncross      Store read, write, valid_clear and free, and   426 flops an engine (852 a lane) and the same
   book requests          ladder read, write, quad, row, bit and best    mux. The fields follow the engine's working
                          requests of both engines                       registers and the command's instrument.
   Lane book results      Record, quad record, level and quad level      About 1,100 flops a lane. Each engine takes a
                          results of the lane's store and ladder ports   result only after its own read.
   Engine outputs         ``cancel.evt``, ``cancel.trail``,              About 1,150 flops a lane. Each consumer loads
                          ``cancel.move_*``, the matcher's ``out_evt``   only with the valid.
   Sweep and uncross      ``sweep.evt``, ``uncross.evt``                 488 flops a lane. The matcher's event mux takes
   events                                                                each only with its ``emit``.
   Session read entry     Low 64 bits of the session table ``rdata`` of  1,024 flops, a second register in each port, to
                          each ingress port, which change one cycle      save one change of 64 wires per register read of
                          before the ack                                 a session. Traffic reuses the session RAM right
                                                                         after the read, so the entry is captured early.
   Command views          ``cancel.cmd``, ``uncross.cmd`` and the sweep  The matcher's command and aggressor registers,
                          aggressor fields                               which change once per command.
   Session request        Session table request fields as seen at each   One register drives all 16 ports and is checked.
   fan-out                ingress port                                   A register per port costs 2,240 flops to save
                                                                         one change of 140 wires on 15 ports per session
                                                                         register access.
   ====================== ============================================== ===============================================

The instrument table read data is shown live in its acknowledge cycle and
held from a copy after it, because the router's table RAM also serves
message lookups. ``apb_prdata`` loads only in the staged cycle of a read,
so a write at 0x200 or above leaves it as it was. ``top_apb_timing``
reaches both under traffic.

A report or market-data channel closed by ACTIVITY shows its waiting beat
at the port with the valid low. A hold register at each port (513 flops
and a mux on the output data) would save one change per enable clear, so
the port check skips the cycles in which a beat waits behind a closed
enable (``top_activity_stall`` reaches them). The order entry ports and the
journal B channel are driven by the testbench and are not checked.

The router's command and table copy inputs of each lane are checked on the
engine clock rather than on the lane clock, so the cycles in which the clock
of a disabled lane is stopped are checked too.

Idle hold of the waived buses
-----------------------------

The waivers above rest on the claim that each waived bus changes only while
its unit works. The bound checker ``hsm_idle_chk`` checks that claim. It
takes the bus and an idle term of its unit, and its assertion
``a_idle_hold`` states that in every idle cycle that follows an idle cycle
the bus equals its value of the cycle before, by case equality. The first
idle cycle is not compared, because the result of a RAM read made in the
last busy cycle arrives in it. Each checker counts the cycles it compared in
``hsm_hold_stats_pkg``. The lane checkers run on the engine clock, because
the lane clock stops while the lane is disabled. The binds are at the end of
``rtl/top/hsm_hold_bind.sv`` and run in every top-level test.

The idle term of each unit is taken from its RTL. The following table gives
the terms.

.. table:: Idle terms of the units with waived buses

   ======================= ================================== ==========================================
   Unit                    Buses checked                      Idle while
   ======================= ================================== ==========================================
   Each lane               Store and ladder requests at the   No command is offered (``cmd.valid``) or
                           lane ports and at the own, cancel, queued (``in_valid``) and no table write
                           sweep and uncross ports, store and is requested (``cfg_write``). The command,
                           ladder results, ``cancel.evt``,    sweep, cancel and uncross engines are in
                           ``cancel.trail``,                  their idle states, the level gather and
                           ``cancel.move_*``, ``out_evt``,    the price search are idle, and no trailing
                           ``sweep.evt``, ``uncross.evt``,    stage, held event or pending end is left.
                           ``cancel.cmd``, ``uncross.cmd``    No store or ladder bank holds a posted
                           and the sweep aggressor fields     write, no flag or bit change is pending
                           (21 checkers)                      and the free queue moves no group.
   Ingress port            Session read entry (1 checker a    No session request waits (``req``) and no
                           port)                              access is under way (``csr_busy``).
   Register block          Session request fields at each     No session request of any port is open
                           of the 16 ports (16 checkers)      (``sess_req_q``), because one register
                                                              drives every port.
   ======================= ================================== ==========================================

LANE_ENABLE is not a term of its own. A disabled lane is offered no command
and its clock stops, so its idle term holds in every cycle except those of
a table write to one of its instruments.

Two tests require a compared cycle on their checkers, and fail if a checker
they name has none or if none is bound. ``top_activity_heartbeats`` names
every checker of the engine, with spreads configured, heartbeats on every
port and one lane. Its counts cover the heartbeat window alone, because the
set-up keeps the lane busy, and the four checkers of the implied unit must
compare their buses in every cycle of the window.
``top_idle_lane_disabled`` runs 2,000 random messages with backpressure on
four lanes. LANE_ENABLE clears lane 2, and the 48 instruments that the
traffic names are on lanes 0, 1 and 3. The 16 instruments of lane 2 get only
adds that the router rejects (LANE_DISABLED). The model checks every output,
and the test names the checkers of lane 2. Its counts cover the whole run,
configuration included. The netlist run of the heartbeat test
(``make activity``) has no bound checkers and prints that the idle hold was
not checked. The following table gives the results of ``make test``.

.. table:: Idle hold results (``make test``)

   ========================= ======================== ====================== ========
   Test                      Checkers named           Fewest cycles compared Result
   ========================= ======================== ====================== ========
   top_activity_heartbeats   57 (25 lane, 16 ingress, 2,000, the window      pass
                             16 register block)
   top_idle_lane_disabled    25 on lane 2 (disabled)  12,745                 pass
   ========================= ======================== ====================== ========

In ``top_idle_lane_disabled`` the enabled lanes compared at least 7,161
cycles a checker between messages, with no change either. The checkers also
ran in every other top-level test of ``make test``, and none of them failed.
No waived bus changed in an idle cycle, so no hold register was added and
the flop costs of the waiver table stand.

The book terms (posted writes, pending flag and bit changes, free-queue
moves) were also left out of the lane term on a scratch copy, and
``top_idle_lane_disabled`` still passed, so in that test the book had
finished its writes whenever the engines were idle.

A toggling flop placed on a scratch copy into the default value of
``cancel.evt`` made both tests fail at ``u_idle_cancel_event`` of lane 0. In
the disabled-lane test the checker of lane 2 also failed, right after the
table writes to its instruments, whose cycle and the one after it are
clocked. With the clock gate of every lane also held open, the checker of
lane 2 failed in 25,488 cycles. Neither copy was committed.

The idle terms read the state of the unit, so a fault that holds a unit
busy also hides its buses from the check. The count requirement catches
such a fault only where it holds the unit busy for the whole test.

Coverage
========

Line and branch coverage is measured with Verilator, because the simulator
counts neither. ``make coverage`` builds the testbench once for each file
list and top named in the test lists, with line, branch and covergroup
coverage on, and runs every test with the seed and plusargs that ``make
test`` gives it, up to ``JOBS`` at a time. At most two builds run at once,
because a build of the whole engine takes several GB. The top-level build
and the three lane builds start first, and the tests of each build start as
soon as it ends, so the unit benches run while the top level compiles. The
Verilator runtime files are the same in every build and are compiled
through ccache where it is installed. Verilator draws its
own random values from the seed, so a test runs a different stream here
than in the simulator. The coverage files of all runs are merged by
``verilator_coverage`` into ``build/coverage/coverage.dat``, which
``dv/coverage/report.py`` reads to print the figures, the cover points and
PASS or FAIL. Every missed line and branch is written to
``build/coverage/missed.txt``, and ``coverage.info`` holds the merged data
in LCOV form.

The figure counts the files of ``rtl/hsm.f``, grouped by their folder under
``rtl/``. Checkers, binds, macro models and testbenches are not
instrumented (``dv/coverage/coverage.vlt``). A line is covered when the
statement block that holds it has run. A branch is an arm of an ``if``
(the implied else of an ``if`` without one included), a ``case`` item, or
a side of a conditional operator. Instances of a module and runs of
different builds are merged, so a line of the lane counts once however many
lanes hold it.

The following table gives the targets. Every unit and the total must meet
both figures, and every bin of every planned cover point must be hit.

.. table:: Coverage targets

   =========================== ===========
   Figure                      Target
   =========================== ===========
   Lines                       90%
   Branches                    90%
   Planned cover point bins    all hit
   =========================== ===========

The tests of three file lists and one unit top do not run under
Verilator. They are the two tests of ``dv/tests/hsm_tb_full.f``
(``top_auction_open_all`` and ``top_implied_table_slots``), the six of
``dv/tests/hsm_tb_figures.f``, the 18 four-lane tests of
``dv/tests/hsm_tb_l4.f`` and the four tests of the full-size lane bench
``tb_lane_full``. Each of these needs a build of its
own, at the full size, with the lane probe or with four lanes, and a
four-lane build alone took longer to compile than the time budget of the
coverage step. The RTL they run is
that of the one-lane build at other sizes, and the figures they measure
are not coverage. The pair tests of ``dv/tests/hsm_tb_pair.f`` and
``dv/tests/hsm_tb_pair_l4.f`` do not run under Verilator either, because
each build holds two engines and would double the longest build of the
step. The mirror units are covered there by their unit benches
(``tb_mirror`` and ``tb_digest``), which give 93.0% of the lines and
99.5% of the branches of ``rtl/mirror/`` (table below).
``top_reset_traffic`` runs on the ``hsm_tb.f`` build with Verilator's
random initial values (``+verilator+rand+reset+2``). These also randomize
variables of the testbench that have no initializer, whereas the simulator
randomizes ``hsm_top`` alone.

Exclusions are listed in ``dv/coverage/exclusions.txt``. Each entry names a
file, a piece of text that must match exactly one line of it, and the
reason. Every line and branch point on the matched line leaves the figure.
The report fails on an entry that matches no line, several lines or a line
without a coverage point, so every entry is checked again when a file is
edited or split.

The planned cover points are listed in ``dv/coverage/cover_points.txt``, one
``covergroup.coverpoint`` a line. Verilator returns 0 from
``get_coverage()``, so the report reads the count of each bin from the
coverage file. The covergroups sample message types at ingress, reject and
cancel reasons and phases from the observed outputs, auction updates with
and without volume and their surplus side, fills per add and levels swept
from the model, ports that hold TREADY low while a beat waits, and stalls
on the report, market-data, AW and W channels. The implied covergroups of
the Testbench section are planned points as well, and ``implied_stp_cg``
crosses the mode with the same-firm heads. ``top_implied_stp`` reaches
seven of the nine bins of that cross, and ``top_implied_stp_heads`` the two
in which both heads belong to the aggressor's firm.

The refusal code SLOTS needs a lane of more than 64 instruments, which no
top-level build of ``make coverage`` has. The router bench ``tb_router``
has four lanes of 256 instruments, so it has a planned point of its own,
``router_refusal_cg.status_cp``, with a bin for each code that the router
returns (LEGS, LEG_FULL, SAME_LEGS, SLOTS, LOCKED and OPEN). A refused
window write is sampled with the code of the bench's rule model once the
router has returned the same code, and ``router_relations`` refuses four
writes with SLOTS.

``make coverage`` fails on a build failure, a test failure under Verilator,
a run without a coverage file, a planned cover point absent from the data
or one in the data that the list lacks, an unparsed line or a stale
exclusion. A missed target (a unit or the total under 90%, or a bin not
hit) is reported as MISSED and fails the target unless
``dv/known_issues.txt`` lists ``make coverage`` with the reason. A test that fails under Verilator alone is
listed in ``dv/known_issues.txt`` for the coverage run only, with its
reason and the failure it excuses.

Verilator differs from the simulator in two ways that the unit benches
had to allow for. A variable declared with an initializer in a static block
takes its value once, so such variables in ``always`` and ``initial`` loops
are declared ``automatic`` or assigned apart from their declaration. A
two-state build has no X, so the library bench marks written RAM slices
itself rather than testing the model word for X. Verilator 5.052 also
never counts a statement that returns from a function, so the return-only
case items of the merger's type decode and of the register map decode are
listed as exclusions with that reason.

``order_store_large`` failed under Verilator because of a scheduling fault
of Verilator 5.052 with ``--timing``, not of the store. The scan loop of
``tb_order_store`` dropped ``scan_read`` with a non-blocking assignment at
the end of each pass and asserted it again at the start of the next pass,
in the same time step. IEEE 1800-2017 (section 4.6) performs non-blocking
assignments in the order they ran, so the request must stay asserted, as it
does in the simulator. The Verilator build keeps the drop, so the store saw
only the request for row 0 and every later row returned the bits of row 0.
Every flag of rows 1 to 31 that differed from the same bit of row 0 was
then reported. The store's flag rows were right in every cycle.

The reduced case ``order_store_scan`` keeps that loop as evidence. It sets
one flag in the second row of a 256-slot store, the smallest with two rows,
scans both rows with the same loop and expects two clock edges that see a
scan request. The plusarg ``+trace`` prints the requests, ``scan_bits`` and
both flag rows of the store at every edge. Up to the edge of the second
request the two traces differ only where the simulator shows X and
Verilator shows 0 (the flag rows before reset and ``scan_bits`` before the
first scan). At that edge the simulator sees the request and Verilator
does not. The test passes in the simulator, fails under Verilator and is
listed in ``dv/known_issues.txt`` until Verilator orders these assignments
correctly. The scan loop of ``tb_order_store`` now keeps the request
asserted through the loop and drops it once after it, which checks the
same flags, and ``order_store_large`` passes under Verilator (seeds 1 to 3,
built with the options of ``make coverage``) and in the simulator.

The following table gives the figures of the coverage step of one
``.ci/run`` on a fresh clone of commit 8b0ae87, with an empty home folder
and the other steps beside it on the eight-core machine. The step took 84
minutes, builds included. All 303 tests it ran passed, and
``order_store_scan`` and ``ingress_replay_full_rate`` failed as listed.
The random lane runs took up to 518 s there and have a wall-clock limit of
900 s, and the longest runs of the implied unit bench took 463 s
(``implied_full_random``) and 634 s (``implied_random_long``) and have a
limit of 1,800 s. The tests of the top
``tb_lane_full`` are left out, as the other full-size builds are, because
``lane_full_random`` (the full-size lane bench, compiled without
optimization) ran past the 300 s limit of the runner in an earlier run.

.. table:: Coverage of the RTL (``make coverage``)

   =========== =================== ===================
   Unit        Lines               Branches
   =========== =================== ===================
   csr         273/273 (100%)      125/126 (99.2%)
   ingress     408/408 (100%)      185/186 (99.5%)
   journal     279/291 (95.9%)     141/148 (95.3%)
   lane        4159/4165 (99.9%)   1782/1795 (99.3%)
   lib         89/89 (100%)        69/70 (98.6%)
   merger      305/305 (100%)      168/168 (100%)
   mirror      348/374 (93.0%)     202/203 (99.5%)
   router      763/766 (99.6%)     355/357 (99.4%)
   sequencer   183/183 (100%)      91/92 (98.9%)
   top         22/22 (100%)        13/13 (100%)
   Total       6829/6876 (99.3%)   3131/3158 (99.1%)
   =========== =================== ===================

The folders ``rtl/if`` and ``rtl/pkg`` hold no coverage points, because
interfaces hold no statements and Verilator counts none inside the package
functions. The journal misses the carry of its 64-bit formed and committed
record counters into their high halves. Both reset to zero with no load
path, and the low half wraps only after 2^32 records, so no test reaches
them. They stay in the figure as misses. All 177 bins of the 40 planned
cover points are hit, the cross of ``implied_stp_cg`` and SLOTS of
``router_refusal_cg`` included. Four exclusions leave 39 lines out.

The report also prints the files of the lane, router, register block and
merger that implied matching added or changed (``--files``). The following
table gives them from the same run.

.. table:: Coverage of the files of implied matching

   =================================== =================== ===================
   File                                Lines               Branches
   =================================== =================== ===================
   ``hsm_implied.sv``                  184/184 (100%)      117/117 (100%)
   ``hsm_implied_config.sv``           100/100 (100%)      52/52 (100%)
   ``hsm_implied_look.sv``             27/27 (100%)        7/7 (100%)
   ``hsm_implied_pick.sv``             16/16 (100%)        none
   ``hsm_implied_sides.sv``            74/74 (100%)        41/41 (100%)
   ``hsm_implied_tops.sv``             278/278 (100%)      161/162 (99.4%)
   ``hsm_sweep.sv``                    357/357 (100%)      126/126 (100%)
   ``hsm_sweep_fok_check.sv``          97/97 (100%)        40/40 (100%)
   ``hsm_sweep_hand_off.sv``           85/85 (100%)        6/6 (100%)
   ``hsm_sweep_implied.sv``            255/255 (100%)      101/101 (100%)
   ``hsm_sweep_implied_heads.sv``      98/98 (100%)        48/48 (100%)
   ``hsm_sweep_implied_held.sv``       46/46 (100%)        24/24 (100%)
   ``hsm_sweep_implied_port.sv``       186/186 (100%)      38/38 (100%)
   ``hsm_matcher.sv``                  105/105 (100%)      54/54 (100%)
   ``hsm_matcher_aggressor.sv``        109/109 (100%)      29/29 (100%)
   ``hsm_matcher_command.sv``          317/317 (100%)      143/145 (98.6%)
   ``hsm_cancel.sv``                   371/371 (100%)      110/110 (100%)
   ``hsm_router.sv``                   189/189 (100%)      97/97 (100%)
   ``hsm_router_table.sv``             223/223 (100%)      114/114 (100%)
   ``hsm_csr_tables.sv``               97/97 (100%)        46/46 (100%)
   ``hsm_out_merger.sv``               188/188 (100%)      60/60 (100%)
   =================================== =================== ===================

``hsm_implied_tops.sv`` misses, in every build, the ask side of the
level that a tops fetch captures from the book look. The matcher command
stage misses the implied else of two waits, a resting add before the
store has answered with a slot or with none, and a tops step queued
behind the one before it. No line of these files is excluded.

Corner cases
------------

The covergroups in the following table cover the corner cases of the
requirements. Each is sampled where the reference model or the reset
monitor meets the event, never where the stimulus is sent, and
``dv/coverage/cover_points.txt`` lists them as planned cover points.

.. table:: Corner-case covergroups

   ================= ============================ ================================ ==========================
   Covergroup        Sampled at                   Bins                             Corner bin hit by
   ================= ============================ ================================ ==========================
   ``sweep_stp_cg``  Book model, every STP        mode (3), level of the firing    top_corner_sweep
                     firing in a sweep            among those swept (first, inner,
                                                  last), levels swept around an
                                                  inner firing (3 to 255, all 256)
   ``fok_cg``        Book model, every FOK check  shortfall, exact or surplus,     top_corner_fok_hidden
                                                  crossed with hidden quantity
   ``lookup_cg``     Book model, order lookup of  found, transient, slot beyond    top_corner_store
                     every cancel and replace     LANE_SLOTS, empty slot, stale
                                                  generation
   ``slot_cg``       Book model, every resting    never-used slot, free queue,     top_corner_store
                     add                          exhausted
   ``release_cg``    Sequencer model, every       lagging port inside the window,  top_corner_silent_port
                     release that only the time   lagging port stopped beyond it
                     rule allows
   ``kill_cg``       Sequencer model, every kill  in-band or KILL_SESSION, crossed top_corner_kill_throttle
                     applied                      with a target throttled before
   ``throttle_cg``   Sequencer model, every       add, cancel, replace, mass       top_corner_kill_throttle
                     THROTTLED verdict            cancel, kill, other control
   ``price_rule_cg`` Book model, every uncross    deciding rule (none, volume,     top_auction_ties
                                                  imbalance, reference), place of
                                                  the reference when it decides
   ``reset_cg``      Reset monitor, every reset   ports, outputs, journal, each    top_reset_traffic
                     entered                      idle or busy
   ================= ============================ ================================ ==========================

An STP firing is at an inner level when that level is neither the first
nor the last that the sweep reaches. A lookup is stale when the slot holds
an order of another generation, so the slot has been reused, and empty
when it holds none.

A release is taken to need the time rule when another enabled port's
watermark is below the released message's timestamp. The watermark used
is that of the beats the port handed over before the message's first
report. It bounds the watermark at the release from above, because the
release comes earlier and a watermark never falls, so a release that the
horizon rule could have made is never counted. The lagging port has
stopped when it lags by more than HOLD_WINDOW. Ports that have handed over
nothing since reset are left out, and so are runs in which a port is
disabled, because a re-enabled port's watermark is raised unseen.

A reset finds an interface busy when it carried a beat or a burst in any
of the 16 cycles before ``rst_n`` fell.

The bins were checked by printing every sample in simulator runs of the
tests named in the Test Plan, a print that is not part of the testbench.
Every bin is hit by at least one test of ``dv/tests/tests.list``, and the
corner bin by the test named in the table. The testbench was also built
with Verilator (``--binary --timing --coverage-user``), and the coverage
files of the tests named in the table and of ``top_corner_order_ids``
showed every corner bin hit but the busy journal of ``reset_cg``, which
``top_reset_traffic`` missed with Verilator's random stream. The test has since waited for a journal burst
in flight before its reset, and checks that one is, but it has not been
run under Verilator again.

Price rule
----------

The fourth rule of the price (the lower price) can never decide, so
``price_rule_cg`` has no bin for it. ``D`` never rises and ``S`` never
falls from one level to the next, so ``D − S`` never rises. Let k be the
first level where ``D ≤ S``. Below k, ``V = S``, which never falls, and
from k on, ``V = D``, which never rises. The levels of maximum volume
therefore form one unbroken range. On that range ``|D − S|`` never rises
while ``D − S ≥ 0`` and never falls after, so the levels of minimum
imbalance also form one unbroken range.

Let r be the reference price less the band base. It is an integer, because
prices are whole ticks. Two levels p < q at equal distance from r have
r = (p + q) / 2. When p + q is odd, r is not an integer. When it is even,
level r lies between p and q, so it is also in the range, at distance 0,
and p and q were not the nearest. The third rule therefore leaves exactly
one level for every book and every reference, inside the band or not.
The model checks both steps on every uncross, and the test fails when the
levels of minimum imbalance are not one range or the third rule leaves
more than one level.

Results
=======

``top_performance`` runs at four lanes. Latency is measured at the ports,
from the ingress handshake to the first report beat, less the ingress
latency of 6 cycles (``+INGRESS_CYCLES``), so the sequencer's own decision
cycles count against the target. RAM accesses come from the simulation
statistics package, with the record RAMs found by the path part
``u_lane.u_store.g_banks``, the level RAMs by ``u_lane.u_ladder.g_banks``
and the free queue by ``u_lane.u_store.u_free`` (``+RECORD_RAM``,
``+LEVEL_RAM`` and ``+FREE_RAM``), and every RAM is printed beside them.
Throughput is the release rate over a window of 6,000 cycles in which every
port is backlogged, with HOLD_WINDOW 8,191 ns and no backpressure. It is
read from CNT_RELEASED at both ends of the window, and the counter is
trusted only because its final value must equal the number of records in
the journal stream. The rate at which first reports leave is printed
beside it. The following table
gives the figures measured on the integrated design.

.. table:: Measured figures

   ===================================== ========= ==============================
   Quantity                              Target    Measured
   ===================================== ========= ==============================
   Release to acknowledgement            24 cycles 17 cycles
   Release to first fill                 32 cycles 18 cycles
   Book RAM accesses, non-crossing add   none      3.75 (record 1.88, level 1.88)
   Book RAM accesses, cancel             none      4.00 (record 2.25, level 1.75)
   Free-queue accesses, cancel           none      0.17
   RAM accesses with heartbeats only     0         0
   Throughput, mixed traffic             300 M/s   300 M/s
   Throughput, adds only                 300 M/s   300 M/s
   Throughput, non-crossing limit adds   300 M/s   300 M/s
   ===================================== ========= ==============================

The mixed stream and the adds-only stream have 20% crossing orders and
IOC, FOK, market and post-only orders. During all three neither the
journal nor the router held a release (CNT_STALL_JOURNAL and
CNT_STALL_ROUTER stay at 0). The book figures above leave out the
free-slot queue and the instrument table copy, so the access target is
judged by ``top_sram_accesses`` below.

Lane figures
------------

``top_hot_instrument`` and ``top_sram_accesses`` use the file list
``dv/tests/hsm_tb_figures.f``, which binds a probe into every lane. The
probe logs each command that the lane engine takes, with its cycle and
client ID, and counts the cycles in which the engine is ready and no
command waits (starved cycles).

``top_hot_instrument`` sends every message to instrument 0 from sessions on
all 16 ports with every port backlogged and no output backpressure. It runs
2,400 non-crossing adds, then 1,600 cancels, then 2,400 messages of which
20% are crossing adds, 20% cancels and the rest non-crossing adds. Crossing
prices come from a shadow book kept at send time. For each phase it leaves
out the first 200 and the last 50 commands, and takes the rate as commands
over cycles. The cycles of a command run from its take to the next take,
less starved cycles. The bound is 4 cycles a command plus 2 for each fill
that the reference model gives the command as aggressor, summed over the
window. The test fails when a non-crossing phase stays below one command
every 4 cycles (150 M/s), when the lane cycles of any phase exceed the
bound, or when a released message does not map to exactly one lane
command. The per-command worst case and the mean by number of fills are
printed beside.

``top_sram_accesses`` counts the accesses of every RAM wrapper whose path
contains ``u_lane.`` and that maps to macros in the build it runs, sorted
into records, levels, free-slot queue and any other lane RAM. It lists
every lane RAM as macro or flops with its access count, tallies the flop
arrays (the instrument table copy among them) apart without counting them,
and prints the RAMs outside the lane beside them. Each stream of 240 to 400 commands runs backlogged
and is divided by its command count. Then 48 adds and 60 cancels run one at
a time, each alone in the engine, for the worst single command. Adds go to
occupied and to empty levels, and cancels take tails, orders in the middle
of their level, heads and orders alone at their level, best levels
included. The whole set runs on a fresh
store and again after every slot has been used once, so that slots come
from the free-slot queue. The test fails when a mean or a single command
exceeds 4 accesses for an add or 5 for a cancel, or when any command is
rejected.

.. table:: Lane figures

   ======================================== ========= =====================
   Quantity                                 Target    Measured
   ======================================== ========= =====================
   Hot instrument, non-crossing adds        150 M/s   200 M/s
   Hot instrument, cancels                  150 M/s   150 M/s
   Hot instrument, 20% crossing, lane       10,278    9,672 (133 M/s)
   cycles against the bound                 cycles
   Lane SRAM accesses, add, mean            4         4.00 occupied level,
                                                      2.00 empty level,
                                                      4.20 and 2.20 from
                                                      the free queue
   Lane SRAM accesses, add, worst           4         5
   Lane SRAM accesses, cancel, mean         5         5.70 occupied level,
                                                      2.20 alone
   Lane SRAM accesses, cancel, worst        5         7
   RAM accesses outside the lane            none      9 an add, 8 a cancel
   ======================================== ========= =====================

Activity with heartbeats only
-----------------------------

The activity target is measured on the netlist by ``make activity``.
Synthesis builds the one-lane size (64 instruments, 4,096 slots) with
clock gating, in which every register enable that synthesis accepts
becomes an integrated clock gate, down to a single bit. ``rst_n`` is timed
in this build, so the enable of a register with a synchronous reset can
drive a gate too. The netlist then runs ``activity_heartbeats`` in the
simulator on the standard-cell models with timing off, starting from
unknown values (``dv/tests/hsm_tb_netlist.f`` and a shell that takes the
testbench parameters).

A probe is bound into every flip-flop cell of the library and counts the
rising clock edges at its cell. A flop behind a closed gate sees no edge,
a flop behind an open gate sees one, and a flop without a gate sees one in
every cycle, so an ungated flop counts as active in every cycle.

The target holds with spreads configured, so the test first loads the first
two strips of the spread table of the continuous-matching tests, with one
session a port. They hold eight outrights, the six calendar spreads between
them and two outrights without spreads, on the lane of the build. A phase
change of each leg and spread to OPEN activates all six relations, one
instrument at a time, because a phase change of every instrument walks the
whole table. A bid at level 100 and an ask at level 140 then rest on every
leg, so that each spread has an implied bid and ask. After a report for
each of the 30 set-up messages and 100 cycles without an output beat or a
journal burst, the test sends one heartbeat per port every 64 cycles (one
every 4 cycles at the engine), waits 600 cycles and then counts over a
window of 512 cycles, eight heartbeat periods, that opens and closes at
falling clock edges. The figure is the number of edges divided by flops
times cycles, and the test fails at 5% or above. It also fails when no flop
cell was probed, and ``dv/activity_report.py`` fails when the number of
probed flops differs from the number of flop cells in the netlist. The RAM
part counts the enables of every RAM macro in the netlist run and the
accesses of every RAM wrapper in the RTL run (``top_activity_heartbeats``),
and each must be 0.

Every output is compared with the model, as in the other tests. The test
also requires that only the set-up messages are released, that no report,
market-data beat or journal burst leaves in the window, and that the last
implied top of each spread side at the market-data port has the level and
quantity worked out from the leg orders (the front bid less the back ask and
the front ask less the back bid, each with the smaller source quantity).

The flops clocked in every cycle of the window are written to
``build/activity/always.txt``. ``dv/activity_report.py`` groups them by the
RTL module and register they come from and sorts each by its clock: no
enable (the register loads every cycle), an enable left without a gate
(synthesis keeps a multiplexer for an enable shared by few bits), or a gate
that is open in every cycle. The grouped list is written to
``build/activity/always_by_module.txt``.

Synthesis leaves an enable without a gate where it covers few bits, where
it splits one register enable into one a bit, or where it merges two
registers and their enables. The groups below are therefore placed behind
an ``hsm_clock_gate`` in the RTL, as the occupancy bitmap and the counters
are. The enable of each gate covers the enables of every flop behind it,
and each flop keeps its own enable, so a gate changes no value and adds no
cycle. A group with a synchronous reset also has its gate open while
``rst_n`` is low.

.. table:: Register groups gated in the RTL

   ===================== ================================== ====================================
   Module                Registers                          Gate open while
   ===================== ================================== ====================================
   hsm_ingress           ``decode_valid``, ``check_valid``, a beat, raise or kill loads, a stage
                         ``push_valid``,                    holds a beat, the watermark is
                         ``watermark_stale``,               stale, or a kill is acknowledged
                         ``kill_ack_q``, ``last_kill``,     or marked
                         ``last_kill_mark``
   hsm_ingress           ``csr_wait``, ``csr_busy``,        a table request waits, or a table
                         ``csr_ack``, ``csr_read_take``,    access is in progress
                         ``csr_read_ack``
   hsm_ingress_throttle  ``check_valid``, ``push_valid``,   a decode or any stage is valid
                         ``write_valid``
   hsm_ingress_throttle  write-back stage (``write_ram``    the push stage holds a message or
                         to ``write_fresh``)                a table write
   hsm_fifo_ram          ``write_ptr``, ``read_ptr``,       an entry is pushed, or held in the
                         ``ram_count``, ``read_pending``,   RAM, the read or the head stage
                         ``stage_count``
   hsm_uncross           ``side_rec`` of both sides         a head record loads
   hsm_auction           ``offer_map``                      an uncross starts, or an offer quad
                                                            is taken
   hsm_journal           ``entry_failed``, ``order_resp``   a write response arrives
   hsm_csr_counters      ``resting_q``, ``free_q``          the resting count of the lane
                                                            changes
   hsm_sequencer         ``less_q``, one bit a port pair    a port head is visible
   ===================== ================================== ====================================

The gate enables come from flops or from the same terms that already drive
the enables of the flops behind them. The build of ``make activity`` with
these gates met the clock by the layout estimate of synthesis, with 76 ps
to spare, on the release tree, and by 32 ps on this tree.

The following table gives the flops that are still clocked in every cycle
of the window, with the reason each stays without a gate.

.. table:: Flops clocked in every cycle

   ===================== ====== ===================================== ==================================
   Module                Flops  Registers                             Reason
   ===================== ====== ===================================== ==================================
   hsm_sequencer         160    ``tod_q``, ``limit_q``,               Gate open. They follow the time
                                ``limit_low_q``                       of day, which moves every cycle.
   hsm_sequencer         24     ``active_q``, five one-bit flags,     A copy whose enable is its own
                                ``enable_history`` of the horizon     value change, or a one-bit flag
                                                                      with an enable of its own.
   hsm_ram_1r1w,         39     ``last_row``, ``read_row`` of the     One or two bits loaded by the RAM
   hsm_ram_sp                   row multiplexer                       read enable, which comes late
                                                                      (pop, session flag lookup).
   hsm_ingress           16     ``enable_q``                          Edge detect of the port enable,
                                                                      loaded on its own value change.
   Lane engines          111    States of the matcher, sweep, cancel, The lane clock runs while the
                                auction and implied hand-off of the   lane is enabled. Each state
                                sweep, ``post`` of the matcher,       loads its next value, and each
                                one-bit flags and stage valids        flag or valid has an enable of
                                                                      its own, often its own value
                                                                      change.
   hsm_implied,          707    ``link_active``, ``link_mark``,       Flags of one or two bits a
   hsm_implied_sides            ``link_valid``, ``own_touched``,      relation slot, with enables that
                                ``prefer_second``, ``slot_open``,     synthesis leaves without a gate.
                                ``slot_used``, ``own_change``, three  The RTL has no gate of its own
                                one-bit flags                         for them.
   hsm_implied           280    ``cand_valid_q``, ``cand_level_q``,   The candidate of a slot loads in
                                ``cand_link_q`` of the 14 slots with  every cycle while a link of the
                                an active link                        slot is active, an enable from
                                                                      flops that keeps the candidate
                                                                      off the late book ports.
   hsm_implied_config,   131    ``related`` and ``cand_match``, one   No enable, so they load in every
   hsm_implied_look             bit a relation slot, and ``state`` of cycle.
                                hsm_implied_config
   hsm_implied_tops      12     State, ``queue_tail`` and six         The state and the queue pointer
                                one-bit flags                         load in every cycle, and each
                                                                      flag has an enable of its own.
   hsm_router,           42     Stage valids, table and phase flags,  One-bit flags, each with an
   hsm_router_look,             pointers and ``drained`` of the       enable of its own, and FIFO
   hsm_router_walk,             input FIFO                            pointers as in the merger.
   hsm_fifo_flop
   hsm_out_merger,       39     Pointers of the small flop FIFOs,     Pointers of two or four bits
   hsm_out_merger_fifo,         counter strobes, ``entry_valid``,     whose enable synthesis folds
   hsm_fifo_flop                ``entry_pending``                     into the count, and strobes
                                                                      loaded in every cycle.
   hsm_journal           18     ``pending`` (8), burst and flush      The record count has its own
                                flags                                 enable from the intake
                                                                      handshake, and each flag one of
                                                                      its own.
   hsm_csr,              14     APB handshake flags, table            One-bit flags, each with an
   hsm_csr_tables               requests, ``run_q``                   enable of its own.
   hsm_top               3      ``md_waiting_q``,                     Flags loaded on their own value
                                ``report_waiting_q``,                 change.
                                ``table_write_q``
   ===================== ====== ===================================== ==================================

The implied unit holds 1,130 of these flops. The flags of all 64 relation
slots are among them, although the two strips use 14, so they are clocked
whatever the table holds. The candidates add ten flops a side for every
slot with an active link.

The following table gives the result of ``make activity`` on this tree,
with the two strips configured as above. It took 11 minutes, of which
synthesis took 5 and the netlist run of 3,364 cycles the rest. The lane
engines row counts the flops under the lane outside the implied unit. The RTL run
is ``top_activity_heartbeats`` of ``make test``.

.. table:: Activity with heartbeats only

   ======================================== ========= =====================
   Quantity                                 Target    Measured
   ======================================== ========= =====================
   Flops clocked a cycle, mean              under 5%  0.90% of 189,829
   Flops clocked a cycle, worst cycle       none      0.96%
   Flops clocked in every cycle             none      1,602
   Of these, in the implied unit            none      1,130
   Of these, in the sequencer               none      184
   Of these, in the lane engines            none      111
   Of these, in the ingress                 none      16, and 32 in its
                                                      RAM wrappers
   RAM macro enables                        0         0 of 341 macros
   RAM wrapper accesses (RTL run)           0         0
   Idle hold cycles compared in the         2,000     2,000 on each of the
   window, implied unit (RTL run)                     four checkers
   ======================================== ========= =====================

Formal Proofs
=============

``make formal`` runs every SymbiYosys proof ``dv/formal/*/*.sby`` in its own
folder ``build/formal/<name>/``, ``JOBS`` proofs at a time, and prints one
line per proof with its engine, mode, depth (``unbounded`` for a proof by
induction), result and seconds. A proof passes only when it ends in PASS.
FAIL, UNKNOWN, ERROR, a missing status file or a run longer than
``FORMAL_TIMEOUT`` (1,200 s, because the merger proof alone takes up to
5 minutes of processor time) fails the target, except that a proof listed in
``dv/known_issues.txt`` as ``make formal <name>`` may end in FAIL. A proof
that runs out of time is stopped together with every solver it started.
``make formal P=seq_once`` runs one proof. Each property of a proof is also
written as a concurrent assertion in the bound checker of its unit, so it
runs in every simulation test. Of the lemmas that serve the induction, only
the time limit lemmas are repeated there, in the form that
``seq_lemma_hold`` proves.

Sequencer
---------

The sequencer proofs build ``hsm_sequencer`` with four ports
(``NUM_PORTS`` 4). Every other width is that of the engine: 64-bit
timestamps, time of day and sequence numbers, the 13-bit hold window and the
4-bit rank ``(port - key_ts[3:0]) mod 16``. Four ports give a horizon tree
of two register levels, so a watermark sample still passes a stage between
the leaves and the root, and the 120 pairs of the matrix shrink to 6
without changing the logic of a pair. The matrix bits run on the clock of
``u_compare_gate``, which the engines cannot take, so every script clocks
them from the engine clock. Each of them keeps the enable ``|head_valid``
that the gate enable covers. The harness
``dv/formal/sequencer/seq_formal.sv`` drives the port heads, watermarks,
active flags, time of day and configuration from free inputs, constrained
as the following table lists.

.. table:: Sequencer proof assumptions

   ================================================ =====================================
   Assumption                                       Source
   ================================================ =====================================
   Reset in the first cycle, never again            Proof starts from reset
   A head stays unchanged until it is popped        Port FIFO
   The keys of one port never decrease              Ingress timestamp check
   A watermark never decreases and never exceeds    Ingress watermark output (its checker
   the key of the head                              ``hsm_ingress_chk``)
   An inactive port shows no head                   ``active`` covers a draining FIFO
   A port that becomes active has its watermark at  Re-enable rule of the sequencer
   ``frontier_ts`` or above
   The time of day never decreases                  Interface specification
   The hold window is constant, except in           Interface specification (any
   ``seq_once``, ``seq_bound`` and                  13-bit value, in any cycle)
   ``seq_lemma_hold``
   ================================================ =====================================

The proofs are listed in the following table with their results from
``make formal``. ``seq_order_ingress``, ``seq_floor`` and
``seq_lemma_limit`` add the two assumptions of the ingress timing: a port
shows a head only after it has been active for four cycles (the ingress
pipeline takes six), and the time of day is at least 2^32 ns (a time core
that counts from the epoch). ``seq_order_delay``, ``seq_bound`` and
``seq_lemma_hold`` add the first of them alone, so ``seq_bound`` covers the
whole range of the time of day, including the cycle in which its upper half
leaves zero. ``seq_bound`` also assumes that the time of day advances by
less than 2^24 ns a cycle, so its upper half steps at most once within the
bound. A time of day that jumps by 2^32 ns or more in every cycle keeps the
limit one step behind and can hold a due head for ever.

.. table:: Sequencer proofs

   ==================== ====================================== ============= ========= ===========
   Proof                Property                               Engine, mode  Depth     Result
   ==================== ====================================== ============= ========= ===========
   seq_order            Release rule and horizon floor, with   smtbmc        unbounded PASS
                        any port timing                        bitwuzla,
                                                               prove, k 2
   seq_order_delay      As seq_order, with heads held back     smtbmc        unbounded PASS
                        four cycles                            bitwuzla,
                                                               prove, k 2
   seq_order_ingress    Release rule, with the ingress         smtbmc yices, unbounded PASS
                        assumptions                            prove, k 2
   seq_floor            Horizon floor, with the ingress        smtbmc        unbounded PASS
                        assumptions                            bitwuzla,
                                                               prove, k 2
   seq_lemma_time       Time limit stages and time flags       smtbmc yices, unbounded PASS
                        below the time of day, with any port   prove, k 2
                        timing
   seq_lemma_limit      Time limit stages against the time     smtbmc yices, unbounded PASS
                        of day, counted from the first active  prove, k 4
                        cycle
   seq_lemma_tree       Horizon tree against the watermarks,   smtbmc yices, unbounded PASS
                        with any port timing                   prove, k 4
   seq_lemma_hold       The lemmas of seq_bound with any       smtbmc yices, unbounded PASS
                        window, over the whole time range      prove, k 4
   seq_once             Every release leaves exactly once,     smtbmc yices, unbounded PASS
                        late flag, with any window             prove, k 4
   seq_bound            Release within 5 cycles once due,      smtbmc        unbounded PASS
                        over the whole time range, with any    bitwuzla,
                        window                                 prove, k 8
   seq_mask             Empty-port block of a release, at 16   smtbmc yices, unbounded PASS
                        ports                                  prove, k 3
   ==================== ====================================== ============= ========= ===========

The release rule is checked at every pop against the present inputs, not
against the sequencer's own pipelined copies of them. The popped head must
have a smaller key than every other head that has been visible for a cycle,
and it must pass the time test (``tod - key_ts >= hold_window``, exact in 65
bits) or the horizon test (its key below the head key of every other active
port, or below the watermark key of an empty one). The horizon floor is the
largest key released by the horizon test alone. No later release may fall
below it, except a message of a port that has become active since, and then
only at the floor's timestamp and below it by rank, as the specification
allows.

``seq_once`` checks that at most one port pops in a cycle, only from a valid
head and only when the output register is free, that the output register is
valid exactly when a pop is waiting to be taken, and that it holds the
popped head, its port and the next sequence number, unchanged, until both
sinks take it. One message, chosen by an arbitrary client ID that the
harness gives to at most one head, is tracked whole: it is popped at most
once, taken from the output at most once and only after its pop, and held
in the output from its pop until it is taken. The late flag of every
release must equal its key being below the largest key released before,
for a message that is not injected. Together with ``seq_bound`` this gives
a release exactly once for every head that becomes due. In the bound
checker the tracked message becomes a count over all messages (the output
is valid exactly when one pop has not yet been taken).

``seq_bound`` counts the cycles in which the smallest head passes a release
test and is not popped, while ``run`` and both sink readies are high and no
port becomes active. It keeps four counts: for either test, for the time
test, for the horizon test, and for the time test under the largest window
(8,191 ns), which a head then passes under every window. A count restarts
when any of these conditions ends or another head becomes the smallest.
The first two also restart when the hold window changes, because the limit
takes a new window only after three active cycles. The horizon count and
the count under the largest window run on, so a window that changes in
every cycle cannot hold a head back. No count exceeds 5, over the whole
range of the time of day and with any window. The time of day passes
three registers and the per-head flag before a time release, and a horizon
release after a port empties waits for the tree to sample that port.

The time count reaches 5 where the upper half of the time of day steps
while the window borrow is set, because the limit is then invalid or one
step low for a cycle. A bounded run (bmc, depth 14, bitwuzla) of a copy of
the harness with the time bound at 4 failed at step 10, with the upper half
stepping from ``0x43ffffff`` to ``0x44000000``. The unit test
``seq_tod_wrap`` shows the same where the upper half leaves zero. Its head
is popped 4 cycles after the first cycle in which it passes the time test
with the time of day at 2^30 ns, and 5 cycles after it at 2^32 ns. Whether
the horizon count reaches 5 was not shown: a cover run of 16 cycles was
stopped undecided after 40 minutes.

The proofs by induction assume lemmas that tie the stored state that rests
while idle (the time limit stages and the horizon tree) to the present time
of day and watermarks, which k-induction cannot see from an arbitrary
start. Each lemma set is proved on its own. ``seq_lemma_time`` bounds every
time limit stage by the time of day for any port timing: the registered
time of day, the upper half and its decrement, the low half with its borrow
(through the decrement while the borrow is set), the limit while
``limit_valid_q`` is set, and every per-head time flag
(``key_ts + hold_window <= tod`` of the cycle it was set). ``seq_lemma_tree``
bounds every node of the horizon tree by the watermark keys of the ports in
its sampled set. ``seq_lemma_limit`` adds, for the ingress timing, the state
of each stage counted from the first active cycle. ``seq_lemma_hold``
proves the three sets again for ``seq_bound``, with a free window, the
head delay alone and no bound on the upper half of the time of day. Each
time limit stage is then compared with the window it was built from, which
the harness keeps beside it because the stages load only while a port is
active, and the decrement of the upper half equals the decrement of the
upper half of one active cycle before, which may be zero. A copy of the
harness that states them with the present window fails at step 2.
``seq_order`` and
``seq_order_delay`` assume ``seq_lemma_time`` and ``seq_lemma_tree`` and
assert the horizon floor together with three invariants of it (the
frontier is not below the floor, a port that has joined since has its
watermark at the floor's timestamp or above, and every other active port
has its watermark key or its last head key at the floor or above).
``seq_order_ingress`` and ``seq_floor`` assume all three lemma sets,
``seq_bound`` assumes those of ``seq_lemma_hold``, and ``seq_floor`` also
assumes the release rule that ``seq_order_ingress`` proves. No proof assumes a property that depends on
its own. With the lemmas ``seq_order`` and ``seq_order_delay`` close at
k 2, below their former depths of 4 and 8. They run on bitwuzla, because
yices had not finished the induction step of either after 10 minutes at
the former depths, nor after 4 minutes at k 2. ``seq_bound`` runs on
bitwuzla too, because yices had not finished its induction step with the
free window when ``make formal`` stopped it at 1,200 s, on the shared
machine at a load average of 60 to 100.

Both order proofs first failed on a fault of the time limit, now fixed in
``hsm_sequencer``. The counterexample of ``seq_order`` (four cycles) had
port 1 become active after reset with the time of day at 0 and a hold
window of 4,096 ns. ``limit_valid_q`` was set from the reset value 0 of
``limit_borrow_q`` while ``limit_q`` still held its reset value 0, so a head
with ``key_ts`` 0 was popped by the time test although the time of day was
below the hold window. The counterexample of ``seq_order_delay`` had the
upper half of the time of day step from 0 to ``0x80000000`` while the low
half was below the hold window. For one cycle ``tod_high_less_q`` still held
the decrement of 0 (all ones), so the limit was ``0xffffffff_fffff000`` and
every head passed the time test. ``limit_borrow_q`` now resets set, and the
limit is marked invalid while the borrow is set and either the upper half
is 0 or its decrement is all ones. ``seq_lemma_time`` shows that the limit
is then never above ``tod - hold_window`` in either case or any other, and
the bound checker checks the same facts in every simulation, each stage
against the window it was built from. The fix adds
no cycle after reset, because the first limit built from a sample of the
time of day is valid in the same cycle as before. When the upper half
leaves 0 with the borrow set, the limit is withheld for one cycle where it
was wrong before, so a head due in that cycle is released one cycle later.
``seq_bound`` covers that step, and its bound is still 5 cycles. The 18
sequencer unit tests, as well as ``top_performance`` (0.5 releases a
cycle), ``top_fair_sequencing``, ``top_replay``, ``top_reset_traffic``,
``top_corner_silent_port``, ``top_smoke_types`` and ``top_smoke_rejects``
pass with the fix,
the clock gate of the matrix and the present checks.

The following table gives the wall time of each proof in one run of
``make formal P='seq_*' JOBS=2`` on the shared 8-core machine at a load
average of 55 to 77. In a run just before, ``seq_bound`` alone took 268 s.
The target of about 8 minutes for the whole of ``make formal`` on an idle
8-core machine has not been measured.

.. table:: Sequencer proof times

   ==================== ========= ==================
   Proof                Seconds   Result
   ==================== ========= ==================
   seq_order            164       PASS
   seq_order_delay      141       PASS
   seq_order_ingress    42        PASS
   seq_floor            102       PASS
   seq_lemma_time       15        PASS
   seq_lemma_limit      5         PASS
   seq_lemma_tree       12        PASS
   seq_lemma_hold       22        PASS
   seq_once             44        PASS
   seq_bound            337       PASS
   seq_mask             7         PASS
   ==================== ========= ==================

The proofs leave out the following: reset under traffic, a change of the
hold window in the order proofs (``seq_order``, ``seq_order_delay``,
``seq_order_ingress`` and ``seq_floor``), the 16-port size except for
``seq_mask``, the message fields other than those copied to the output
register, and the counters and status outputs. ``seq_bound`` does not
bound a head that other heads keep overtaking or a run in which ports keep
becoming active. In simulation the checker states the release rule and the
horizon floor with the smallest window of the present cycle and the last
three active cycles, which is the present window while it is constant, and
the unit test ``seq_hold_changes`` draws a new window in every cycle. With
the present window alone, ``release_rule`` and ``horizon_floor`` failed in
that test on releases that used the window of an earlier cycle, which the
interface specification allows, so the checker was changed and not the
design.

Order store and output merger
-----------------------------

The order store and the output merger are proved with SymbiYosys by ``make
formal``, which runs the scripts in ``dv/formal/order_store/`` and
``dv/formal/merger/`` from the repository root, each into
``build/formal/<name>/``. Each unit has one harness module beside its
scripts. The harness drives the unit from free inputs under assumptions
that model a legal neighbour, starts every trace in reset and allows a
reset in any later cycle. Every property it asserts is also a concurrent
assertion of the unit's bound checker, so the same rule is checked in
every simulation test. Assertions inside the harness that read the unit's
internal state are lemmas. They hold the proof together and have no
counterpart in the checkers.

Order store
~~~~~~~~~~~

The proof runs ``hsm_order_store`` with ``LANE_SLOTS`` = 8, the smallest
size that elaborates. The record RAM has four banks interleaved on slot
bits [1:0], and the free-slot queue has ``LANE_SLOTS`` / 5 + 1 words, so a
store of 4 slots would have a zero-width bank address and a zero-width
queue pointer. At 8 slots the queue has two RAM words, and freed slots
pass through them: while the head group still holds entries, a fifth
entry in the tail buffer spills a word, and the word is read back once
the head group is empty. The lane itself needs 64 slots or more (``doc/lane.rst``,
Interface).

The harness plays the matcher. It takes a slot only when one is offered
and frees only a slot that it holds, with any generation. The record,
valid flag, scan, quad and transient ID ports are held idle, because none
of them reaches allocation. A reference keeps the slots held, the slots
used so far and their counts. One watched slot, and a pair of slots for
the queue order, are chosen freely at the start of each trace, so every
slot and every pair is covered. The following table gives the
properties and the checker assertion that states each of them in
simulation.

.. table:: Order store properties

   ================================================== ==========================
   Property                                           Checker assertion
   ================================================== ==========================
   An offered slot lies inside the store and is held  ``a_alloc_unowned``
   by no one
   Never-used slots are handed out first, in slot     ``a_fresh_in_order``,
   order                                              ``a_fresh_first``
   A slot comes with generation 0 on its first use,   ``a_generation_kept``
   and later with the generation it was freed with
   Freed slots are handed out oldest first            ``a_oldest_first``
   An add is refused only when every slot is held,    ``a_refuse_when_full``,
   and never while a slot is offered                  ``a_offer_or_refuse``
   A refill keeps allocation waiting at most two      ``a_refill_wait``
   cycles
   The occupancy output counts the slots held         ``a_occupancy``
   A slot freed in the cycle of a take is never the   ``a_take_not_freed``
   slot taken
   ================================================== ==========================

The lemmas read the free-slot queue as one line of places, oldest first:
the head group, the word in flight from the RAM, the RAM words from the
read pointer and the tail buffer. They state that every freed slot that
has not been taken again sits in exactly one valid place, that a held
slot sits in none, that the watched slot carries the generation it was
freed with, that the pair sits in the order it was freed, and that the
counts and pointers agree.

Two rules belong to the matcher, so the proof assumes them: a slot is
freed only by its holder, never twice, and it is freed with the
generation it was given plus one. ``a_free_owned`` in the store checker
and ``a_free_generation`` in the lane checker assert them in every lane
and top-level test. With ``a_generation_kept``, they give a new
generation on every reuse, and the generation repeats only after 256
reuses of the slot. The proof leaves out the record banks, the valid
flags, the scan rows, quad reads and transient IDs.

An implied fill frees the slots of its two source heads in consecutive
cycles (``doc/lane.rst``, Implied fills), and the add of the next command
can take a slot in the cycle of a free. The harness frees any held slot in
any cycle, with or without a take beside it, so both cases lie inside the
proof and every property above holds through them. The script
``order_store_cover.sby`` runs the same harness in cover mode to a depth of
24 and shows that the traces are reached. The following table gives its
covers and the step of the first trace found for each.

.. table:: Order store covers

   ========================= ============================================== ====
   Cover                     Trace                                          Step
   ========================= ============================================== ====
   ``c_take_with_free``      A take in the cycle of a free                  2
   ``c_free_pair``           Frees in two consecutive cycles                3
   ``c_tail_take_with_free`` A take from the tail buffer of the free-slot   9
                             queue, with the head group empty, in the
                             cycle of a free
   ``c_pair_back_in_order``  Two slots freed back to back are handed out    10
                             again in the order they were freed
   ``c_free_pair_spill``     The second of two consecutive frees in the     12
                             cycle of a spill to the queue RAM
   ========================= ============================================== ====

The store checker states the first two as cover properties of the same
names, with ``c_reuse_with_free`` for a take of a used slot in the cycle of
a free, beside ``a_take_not_freed``. Verilator counts them as user
coverage points, and one run of ``order_store_s1`` under it reached the
three 4,290, 4,126 and 4,124 times.

The proof is unbounded. SymbiYosys proves every property and lemma by
k-induction of depth 3 with the Bitwuzla solver, after the script splits
the design into single bits so that the record and flag logic, which
reaches no property, drops out. One run of the script took about one
minute of processor time (4 minutes of wall time on the shared build
machine under heavy load). As a check that the
proof can fail, a copy of ``hsm_free_queue`` that moves the tail group
into the head group in reverse order was run in bounded mode. It failed
at step 8 on the lemma that keeps the watched pair in the order it was
freed. A copy of ``hsm_order_store`` that hands a slot freed in the cycle
of a take straight to that take failed first on ``a_take_not_freed``, at
step 9, and the same copy failed ``a_take_not_freed`` in the unit test
``order_store_s1``. A copy that offers a slot only while none is held left
all five covers unreached.

Output merger
~~~~~~~~~~~~~

The proof runs ``hsm_out_merger`` at four lanes with ``EVENT_FIFO_DEPTH``
= 2 and ``ORDER_DEPTH`` = 2, the smallest depths that the two FIFO modules
take (a power of two from 2). The order FIFO then holds four entries with
its head stage. The channel queues (4 entries) and output buffers (2) keep
their only size.

The harness drives the order FIFO, the direct path and the four lane
inputs from free inputs, with a free ``tready`` on both outputs. It
assumes only that entries name built lanes and that events have defined
kinds, which are every kind up to ``EVT_IMPLIED_TOP``. The merger copies
sequence numbers and instruments and never compares them, so two bits of
each serve as marks. Bit *i* of an instrument marks watched event *i*, and
bit *i* of a sequence number marks watched entry *i*. Each mark is used at
most once after reset, every other field is free, and a marked event is
never a mass acknowledgement, whose report drops the instrument. The
market-data beat of an implied top carries bits 10:1 of its pair where
other updates carry the instrument, so every implied top event repeats its
instrument bits 1:0 in bits 2:1 of the instrument of both of its tops. Its
marks then leave at the place of any other mark, and both ends of the pair
are watched. The channel counters run on a gated clock, which the engines
cannot take, so the proof script clocks them with the engine clock. Their
flops load only on a step, and no property reads ``channel_seq``.

Three scripts run the harness, each with the group of properties that a
parameter of the harness selects, because abc PDR did not finish all of
them together within ``FORMAL_TIMEOUT``. The following table gives the
scripts.

.. table:: Output merger proofs

   =================== ==================== =================================
   Script              Parameter            Properties
   =================== ==================== =================================
   ``merger``          ``CHECK_ORDER``      Drain, entries and beat order
   ``merger_types``    ``CHECK_TYPES``      Beat types and implied flags
   ``merger_progress`` ``CHECK_PROGRESS``   Wait of the drain
   =================== ==================== =================================

In ``merger_types`` a marked event also repeats its kind in bits 5:2 of
its instrument, so the type and flags of each marked beat are checked
against the kind of its own event with no copy of the kind in the harness.
``merger_progress`` reads no beat, and its script removes the channel
counters together with the beats.

The proof splits the drain where an event is taken from its source. The
following table gives the properties and the checker assertions that
state them in simulation.

.. table:: Output merger properties

   ======================================================= ==============================
   Property                                                Checker assertion
   ======================================================= ==============================
   A source is read only under an entry that names it,     ``a_pop_drained_source``,
   after every lower source of that entry has given its    ``a_lowest_source``,
   end mark and never after its own. A pair of events      ``a_pair_in_one_source``,
   never spans an end mark, and the entry finishes         ``a_one_last_per_source``,
   exactly when every source it names has given its end    ``a_every_source_ends``
   mark
   An entry is loaded only when the one before it is       ``a_entry_load_when_free``
   finished
   Of two events of one source, the later one is never     ``a_take_oldest``
   taken first, and no event is taken twice
   Entries are loaded once each, in the order they were    ``a_entry_seq_increasing``
   written
   Each beat that a taken event is due (Output merger,     ``a_report_due``,
   Event to beat mapping) leaves exactly once, with the    ``a_md_due``
   sequence number of the entry it was taken under, and
   no beat of an event taken later leaves on the same
   channel before it
   Each beat has the type that its event kind is due, a    ``a_report_due``,
   fill report or trade carries the implied flag exactly   ``a_md_due``
   when its event is implied, and an implied top leaves
   in a beat of type 6 with both of its tops
   While both ports take beats, the next event of the      ``a_take_progress``
   source being drained waits at most three cycles
   ======================================================= ==============================

Together these give the order at the ports. The router writes one entry
per message and, on each source that the entry names, the message's
events ending with an end mark. The FIFOs keep their order, the drain
takes the named sources of the loaded entry in ascending order, each up to
its end mark, and each channel keeps the order of the takes. The beats of
each channel therefore leave in sequence order, and inside a message in
drain order, with none lost or repeated. The four parts hold for any input
stream, so the harness needs no model of the end marks.

With both ports ready, a take waits only for room in a channel queue. A
report queue full of fills frees an entry once the second report of its
oldest fill has left, so the drain can wait three cycles. A bound of two
cycles failed at step 11 in a bounded run.

The proofs leave out the channel numbers, the beat fields other than the
marks, kinds and flags, the order of the two reports of a fill, the
counter strobes and the idle flag. The unit tests check the fields, the
numbers and the strobes against the reference. The checker also compares
the whole pair of every implied top, and the aggressor flag and side of
each beat of an implied fill.

The proofs are unbounded. The abc PDR engine proves the 32 assertions of
``merger`` in 202 s of processor time, the 10 of ``merger_types`` in 44 s
and the one of ``merger_progress`` in 2 s, run two at a time on the shared
build machine. Under heavy load the same run took 288 s, 83 s and 3 s.
``merger`` takes longest because the drain of five sources and the pair
order of both channels are proved together. As checks that the proofs can
fail, faults were placed in copies of ``hsm_out_merger`` and run in
bounded mode. The following table gives each fault with the property that
failed first.

.. table:: Faults of the output merger proofs

   ============================================= ======================== ====
   Fault                                         Failed property          Step
   ============================================= ======================== ====
   A pair of events taken across an end mark     Drain rule               5
   A fill gives its aggressor report only        Report order             8
   A take waits for room for two reports         Wait of the drain        11
   An implied fill report without its implied    Implied flag of a        7
   flag                                          report
   An implied fill report of type ``RPT_ACK``    Report type              7
   An implied trade of type ``MD_LEVEL``         Update type              7
   An implied trade without its implied flag     Implied flag of an       7
                                                 update
   The second top of an implied top update       Both tops of an          7
   dropped                                       implied top
   ============================================= ======================== ====

In the unit test ``merger_implied_1`` the wait fault failed
``a_take_progress``. A trade of an implied fill that takes the side of its
own order, a second top that loses its quantity and an implied report that
loses its aggressor flag failed ``a_md_due``, ``a_md_due`` and
``a_report_due``.

Slot pick of the implied tops step
----------------------------------

``hsm_implied_pick`` takes the two lowest set bits of a pool of ranks and
reads their slots from the rank-to-slot table (Matching Lane, Implied Unit,
Tops step). ``hsm_implied_tops`` holds two of them, ``g_pick[0]`` on the
idle pool and ``g_pick[1]`` on the step pool. The pick has no state, so the
harness ``dv/formal/implied_pick/hsm_implied_pick_formal.sv`` drives the
pool and the table from free inputs under no assumption, and its immediate
assertions compare each output with the reference pick
``hsm_implied_pick_ref`` (``rtl/lane/hsm_implied_pick_ref.sv``), which walks
the pool from rank 0 upward. The table is not assumed to be a permutation.
The checker ``hsm_implied_pick_chk`` is bound to both picks and holds the
same reference, so the proof and the simulation compare with one model. The
following table gives the properties and the assertions of the checker that
state them in simulation.

.. table:: Slot pick properties

   ================================================ ================== ==================
   Property                                         Proof assertion    Checker assertion
   ================================================ ================== ==================
   ``found[0]`` exactly when the pool has a bit set ``p_found_first``  ``a_found_first``
   ``found[1]`` exactly when it has two or more     ``p_found_second`` ``a_found_second``
   ``slot[0]`` is the table entry of the lowest set ``p_slot_first``   ``a_slot_first``
   rank, and 0 for an empty pool
   ``slot[1]`` is the entry of the second lowest,   ``p_slot_second``  ``a_slot_second``
   and 0 when there is none
   ``rest`` is the pool with its two lowest set     ``p_rest``         ``a_rest``
   bits cleared
   ``few`` exactly when at most four bits are set   ``p_few``          ``a_few``
   ================================================ ================== ==================

Two scripts run the harness, one at the size of the reduced layouts and one
at the size of the lane. The following table gives them.

.. table:: Slot pick proofs

   ===================== ===== ============== ========= =========================
   Proof                 Slots Engine, mode   Depth     Property
   ===================== ===== ============== ========= =========================
   ``implied_pick``      8     smtbmc         unbounded All six, at the reduced
                               bitwuzla,                size
                               prove, k 1
   ``implied_pick_full`` 64    smtbmc         unbounded All six, at the lane size
                               bitwuzla,
                               prove, k 1
   ===================== ===== ============== ========= =========================

Because the pick is combinational, the base case at step 0 covers every
input and the induction step adds nothing. The 64-slot proof runs on
bitwuzla, because yices 2.7.0 returned a counterexample there that the
netlist does not give, and boolector and z3 did not finish within 150 s. At
8 slots all four solvers pass. ``make formal P='implied_pick*'`` proves
both on ``hsm_implied_pick``, in 1 s and 6 s.

The faults of the following table are deliberate test faults, placed in
copies of an independent implementation of the same ports (heads by
two's-complement isolation) and run by both scripts and by a testbench of
random pools on the bound checker, under Verilator and the simulator. Both
scripts failed at step 0 on every fault, and in simulation every fault
failed only the checker assertions named. Two more were placed in copies of
``hsm_implied_pick`` itself and run by the 64-slot script: a second head
that keeps the first one failed ``p_slot_second``, and ``few`` at three
bits or fewer failed ``p_few``.

.. table:: Faults of the slot pick proofs

   ============================================= ==================== =====================
   Fault                                         Proof assertion      Checker assertion
   ============================================= ==================== =====================
   Heads swapped                                 ``p_slot_first``,    ``a_slot_first``,
                                                 ``p_slot_second``    ``a_slot_second``
   First head taken from the highest set bit     ``p_slot_first``     ``a_slot_first``
   ``rest`` keeps the second head                ``p_rest``           ``a_rest``
   ``few`` only at three bits or fewer           ``p_few``            ``a_few``
   ``found[0]`` only with two bits set           ``p_found_first``    ``a_found_first``
   ``found[1]`` only with three bits set         ``p_found_second``   ``a_found_second``
   Table read at the next rank                   ``p_slot_first``     ``a_slot_first``,
                                                                      ``a_slot_second``
   ============================================= ==================== =====================

Gate-Level Simulation
=====================

``make gls`` runs one top-level test on the netlist of the one-lane build
(64 instruments, 4,096 slots), synthesized whole with ``syn/hsm.sdc`` as
for layout. The netlist is kept in ``build/gls_synth/`` and synthesized
again only when a source of ``rtl/`` is newer. It runs in the simulator on the ASAP7 standard-cell models with timing
off. No cell model has an initial value, so every flop and latch starts
unknown and leaves that state only through the reset and the traffic. The
shell ``dv/tb/hsm_tb_netlist_top.sv`` stands in for ``hsm_top`` and takes
the testbench parameters, and ``dv/tests/hsm_tb_netlist_gls.f`` lists the
testbench without the bound checkers of the RTL and without the flop probes
of the activity count.

The test is ``smoke_types``. It loads the standard tables over APB, sends
adds that rest and fill, IOC, FOK, market and iceberg orders,
cancel-replace, cancels, mass cancels by session and by firm, a heartbeat,
and reference and phase changes on four ports, and drains the engine. The
reference model then checks every report, market-data update and journal
burst, as in the RTL run, so the path from the ingress ports to all three
output streams is covered in about 5,000 cycles.

With ``+CONTROL_KNOWN`` the shell also asserts (``a_control_known``) that
every one-bit control output in the following table is 0 or 1 at each
rising clock edge at which ``rst_n`` is sampled high. The check starts
with the first cycle after reset ends and fails the test at the first
unknown bit.

.. table:: Control outputs checked after reset

   ============================== ==========================================
   Interface                      Outputs
   ============================== ==========================================
   Order entry (16 ports)         ``in_tready``
   Execution reports              ``rpt_tvalid``, ``rpt_tlast``
   Market data                    ``md_tvalid``, ``md_tlast``
   Journal (AXI4 write)           ``jrn_awvalid``, ``jrn_awlock``,
                                  ``jrn_wvalid``, ``jrn_wlast``,
                                  ``jrn_bready``
   Registers (APB4)               ``apb_pready``, ``apb_pslverr``
   ============================== ==========================================

The following table gives the result of ``make gls`` on the release tree.
A second run on the kept netlist gave the peak memory of the simulation.

.. table:: Gate-level simulation (``make gls``)

   ======================================== ==================================
   Quantity                                 Measured
   ======================================== ==================================
   Cycles simulated                         4,989
   Cycles with the control outputs checked  4,979
   Simulation run time, peak memory         14 and 25 s, 1.8 GB
   With synthesis, peak memory              5 minutes, 5.1 GB
   Model checks                             pass (69 reports, 52 updates,
                                            3 journal bursts)
   Control outputs known after reset        pass, every control output known
                                            in every checked cycle
   ======================================== ==================================

The first run found ``jrn_wlast`` unknown from the end of reset until the
first write beat, because its journal flop had no reset. That flop is now
reset.

Equivalence
===========

``make equiv`` proves every routed layout of ``syn/layouts.tsv`` equal to
the RTL it was built from. The table gives each layout its name, top
module, parameters and the reason for its size. For each row the
equivalence checker compares the routed netlist with a reference written
from the same sources, defines and parameters as the layout synthesis.
The stages of that synthesis guide the search, and where the layout
folder lacks them a synthesis with the same settings writes them. A layout
without a routed netlist fails.

The RAM macros are black boxes in both designs and are compared at their
pins. The macros have only behavioural simulation models of our own
(``rtl/lib/macros/``), so there is no reference for their contents. The
clock gates are read as the library's integrated clock gate cell in both
designs, because layout synthesis puts that cell inside ``hsm_clock_gate``.
The latch model that stands for the cell in simulation is not compared with
it. Registers are matched freely, from any power-up state of the RTL that
serves, and where the reference holds an x (a case without a default) the
netlist may take any value there. The control logic of the reference
(clock gates, enables, resets) is compared by function only, and logic
in it that cancels out is not flagged. No clock-domain crossing is
checked, because the design has one clock. Only a proof passes. A difference, a
run without an answer within the wall budget of one hour, or a refused
input fails.

As a control, a copy of the routed journal netlist with one AND cell
changed to an OR cell was checked with the same job and was found not
equivalent. The same change in the routed matcher netlist was found not
equivalent at ``ladder_row_read`` after 941 s, on a heavily loaded
machine.

The following table gives the result of ``make equiv`` on the release
tree, after ``make pnr`` on the same tree. The whole run took 5 minutes.

.. table:: Equivalence of the routed layouts (``make equiv``)

   ================ ======================== ======================================== ====== ====
   Layout           Top                      Parameters                               Result Time
   ================ ======================== ======================================== ====== ====
   ``ingress``      ``hsm_pnr_ingress``      none                                     proved 12 s
   ``sequencer``    ``hsm_pnr_sequencer``    none                                     proved 19 s
   ``journal``      ``hsm_pnr_journal``      none                                     proved 6 s
   ``router``       ``hsm_pnr_router``       ``NUM_LANES=1``, ``LANE_INSTRUMENTS=64`` proved 55 s
   ``merger``       ``hsm_pnr_merger``       ``NUM_LANES=1``, ``EVENT_FIFO_DEPTH=4``  proved 28 s
   ``csr``          ``hsm_pnr_csr``          ``NUM_LANES=1``, ``LANE_SLOTS=4096``     proved 32 s
   ``order_store``  ``hsm_pnr_order_store``  ``LANE_SLOTS=4096``                      proved 38 s
   ``price_ladder`` ``hsm_pnr_price_ladder`` ``LANE_INSTRUMENTS=8``                   proved 16 s
   ``cancel``       ``hsm_pnr_cancel``       ``LANE_SLOTS=4096``                      proved 7 s
   ``sweep``        ``hsm_pnr_sweep``        none                                     proved 11 s
   ``uncross``      ``hsm_pnr_uncross``      none                                     proved 25 s
   ``auction``      ``hsm_auction``          none                                     proved 13 s
   ``matcher``      ``hsm_pnr_matcher``      ``LANE_SLOTS=4096``                      proved 34 s
   ================ ======================== ======================================== ====== ====

Mutants
=======

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults drawn by
``dv/mutants/draw.py`` with shuf, half of them in control logic, each with
the test that must catch it. ``make mutants`` applies each fault to a copy
of the tree and runs that test. A fault that the test does not catch
needs a new test, a proof of equivalence or a waiver in
``dv/mutants/waived.txt`` (at most two, each with its reason). A survivor
listed in ``dv/mutants/equivalent.txt`` counts only when the equivalence
checker proves the mutated module equal to the clean one in the same run,
with the whole module taken as one partition. As a control, the same proof
run on the killed mutant m035 fails.

A unit's share of the 30 faults follows its share of the logic lines of the
RTL. The implied unit (``rtl/lane/hsm_implied*.sv``, 1,624 of 15,537 logic
lines) gives 30 × 1,624 / 15,537 = 3.1 faults, rounded up to 4 so that half
of them are control lines. The implied sweep
(``rtl/lane/hsm_sweep_implied*.sv``, 1,155 lines) gives 2.2, so 2. The
following table gives these six rows and the tests that kill them.

.. table:: Mutants of the implied unit and the implied sweep

   ==== ============================== ================ ====================
   Row  File                           Fault            Killed by
   ==== ============================== ================ ====================
   m045 ``hsm_implied_config.sv``      invert-condition ``implied_random_1``
   m046 ``hsm_implied_tops.sv``        swap-state       ``implied_random_1``
   m047 ``hsm_implied.sv``             swap-and-or      ``implied_random_1``
   m048 ``hsm_implied.sv``             flip-bit         ``implied_random_1``
   m049 ``hsm_sweep_implied.sv``       swap-and-or      ``sweep_implied``
   m050 ``hsm_sweep_implied_held.sv``  off-by-one       ``sweep_implied``
   ==== ============================== ================ ====================

In the implied unit, m045 leaves every related flag clear, which the unit's
checker reports, m046 leaves a tops step that needs no fetch idle, which
the bench reports as a step that never ends, and under m047 and m048
the implied tops differ from those of the reference model. The implied
sweep rows were drawn with ``lane_relation_fill``, which passes both of
them, because it has one relation and no self-trade cancel.
``sweep_implied`` kills both. Under m049 a self-trade cancel that empties a
source level is always followed by a cancel of the source B head, whatever
its firm and also after a cancel of B itself, so the random sweeps of the
test differ from the reference sweep and a slot is freed twice. Under m050
the spread of the first relation is never stored, so a candidate latched
again in the same run takes the second relation and its held levels are
reported twice. From unknown values the choice of the next held event stays
unknown and the sweep never ends, which is how the test fails in the
simulator. From a random start state the test sees the extra level events
instead.

``make mutants JOBS=4`` on a fresh clone of commit 943d8f3 ran all 45
rows. Of these, 41 were killed, 3 proved equivalent and 1 was waived.
The text of m048 stands on two lines of ``hsm_implied.sv``, so its row
names the line of the spread member, where it was drawn.

Running
=======

``make test`` runs the list, and ``make test T=top_replay`` runs one test.
A test can also be run by hand from the repository root with the simulator,
the file list, ``--top hsm_tb_top``, a seed and ``+TEST=name``. Under
Verilator the testbench builds with ``--binary --timing``, and a run needs a
raised error limit, because Verilator stops at the first ``$error``. Plusargs
``+MESSAGES``, ``+READY`` and ``+WATCHDOG`` change the stream length, the
output ready percentage and the cycle limit, and ``+PHASE_PERCENT`` mixes
random phase changes into the random stream (5% by default in
``auction_random``, none elsewhere). ``+STREAM_SEED`` replays a stream by
the seed that every run prints. Under Verilator that seed is drawn from the
generator that also fills the RAM models, so a change of RAM size moves
every stream there, while the simulator keeps its streams. A stream of
``auction_random`` whose stimulus shadow book shows fewer uncrosses with
volume than the floor of one per 400 messages runs on in batches of 256
messages, at most 2,000 more, before the floor is checked on the model's
count, because phase changes that leave most instruments in PREOPEN give
some streams too few uncrosses. The long random runs of
200,000 messages are listed in ``dv/tests/long.list`` and run by
``make test-long`` outside continuous integration. On this tree all five
seeds pass, with about 190,000 messages released each (the rest are
heartbeats) and about 349,000 reports and 280,000 updates compared.

The five runs with phase changes (``long_auction_random_s1`` to ``s5``)
change the phase of an instrument in 1% of the messages, ``s5`` on four
lanes. The following table gives these runs on this tree, whose counts
equal those of the release 1.0 tree run for run.

.. table:: Long runs with phase changes

   ======================== ======== ========= ========== ======== ======= =======
   Run                      Released Uncrosses With       Uncross  Reports Updates
                                               volume     fills
   ======================== ======== ========= ========== ======== ======= =======
   long_auction_random_s1   189,909  3,580     1,803      5,411    291,659 236,960
   long_auction_random_s2   190,085  3,333     1,911      5,338    282,292 229,808
   long_auction_random_s3   190,056  3,855     2,193      7,110    301,145 258,320
   long_auction_random_s4   190,187  3,464     1,809      4,916    281,793 229,270
   long_auction_random_s5   190,061  3,241     1,704      5,178    280,390 225,575
   ======================== ======== ========= ========== ======== ======= =======

All five pass with the counts above, as do the other twelve runs of
``make test-long``.

Continuous Integration
======================

``make ci`` checks that its tools are on the path and then runs lint,
elaboration, the tests, coverage, the proofs and the mutants side by side,
because no step reads the results of another. Every step runs to its end
even when another fails. Each step writes its log to
``build/ci/<step>.log``, which is printed whole when the step ends, and its
wall and processor time to ``build/ci/times.txt``. The log closes with the
step times, the test summary and the line ``ci: N passed, N failed``.
``.ci/run`` installs the packages (ccache among them) on a fresh machine
and then calls ``make ci``.

Schedule
--------

The tests, the coverage builds and runs and the mutant runs share six
slots (``CI_SLOTS``), lock files in ``build/ci/slots/``. A command takes a
slot before it starts and its time limit counts from then, so at most six
of them run at once however many jobs each step has. A coverage build holds
one slot while it compiles with ``JOBS``/2 jobs, and it takes the next free
slot ahead of the waiting tests. The proofs take no slot and run three at a
time. Within each step the longest work starts first. The following table
gives the share, priority and order of each step for ``JOBS`` = 8.

.. table:: Steps of ``make ci``

   ========= ====== ==== ===================================================
   Step      Jobs   Nice Started first
   ========= ====== ==== ===================================================
   lint      2      0    none
   elab      1      0    none
   formal    3      0    ``merger``, then ``seq_bound`` (``FORMAL_FIRST``)
   coverage  8      3    ``hsm_tb.f`` build, then the three lane builds, and
                         in each build the tests with the longest time limit
   test      8      5    tests with the longest time limit
   mutants   8      0    mutants listed in ``dv/mutants/equivalent.txt``,
                         then those whose clean test ran longest
   ========= ====== ==== ===================================================

The priorities protect the time limits. A proof that runs past
``FORMAL_TIMEOUT`` (1,200 s) fails, and so does a mutant equivalence proof
past its own 1,200 s, so both run at normal priority and the simulations of
coverage and the tests run below them. The machine schedules every session
as a group of its own (Linux autogroups), and a nice value counts only
inside its group. Each step, each proof and each simulation or build is
therefore started as a session of its own, and its group takes the nice
value of its step. Without this the proofs shared the group of the whole
CI run while every simulation had a group of its own, and in one run the
merger and ``seq_bound`` proofs got about a tenth of a core each (see Run
times).

The simulator runs each test with one simulation and one build thread
(``SIM_THREADS`` = 1). With its default threads a run kept all eight busy
on the loaded machine, and ``top_smoke_types`` took 16 s of processor time
against 7 to 9 s with one build thread. The mutant step runs the clean
tests in ``build/mutants/clean/``, so that it never shares a folder with
``make test``.

Run times
---------

The aim is a CI run of half an hour. The serial schedule took 55 minutes
in one run of ``.ci/run`` on a fresh clone, of which coverage took about
25, the proofs about 10 and the mutants about 9. Each run below is one
``make ci`` on a fresh clone with an empty home folder, so ccache started
empty, on the 8-core build machine while other users' jobs ran beside it.
The wall times depend on that load, and the processor times much less.
Package installation by ``.ci/run`` is not included.

The following table gives the step times of two runs. Run A differed
from the schedule above in four ways. The steps and proofs shared the
session of the CI run, every simulation ran at nice 2, a coverage build
waited for its slot like a test, and the mutants started in the order of
their clean test times alone. Run B had the
schedule as committed. Both passed every step. In each, 201 tests
passed and ``top_sram_accesses`` failed as listed, 180 of 181 coverage runs
passed with ``order_store_large`` failing as listed, 12 of 12 proofs passed
and the 40 mutant rows gave 36 killed, 3 proved equivalent and 1 waived.

.. table:: Step times of ``make ci`` on a fresh clone

   ========= ========== ========= ========== =========
   Step      A wall (s) A CPU (s) B wall (s) B CPU (s)
   ========= ========== ========= ========== =========
   lint      647        204       129        162
   elab      137        13        12         10
   formal    1,147      950       356        743
   coverage  1,174      3,523     843        2,893
   test      434        1,643     823        1,302
   mutants   1,409      688       1,139      478
   make ci   1,409      7,021     1,139      5,589
   ========= ========== ========= ========== =========

On the release tree, one run of ``.ci/run`` on a fresh clone with an
empty home folder passed every step in 971 s, package installation
included, with these wall times: lint 175 s, elab 15 s, formal 254 s,
coverage 788 s, test 614 s and mutants 966 s (5,049 s of processor time
for ``make ci``). The longest proofs were ``merger`` (254 s) and
``seq_bound`` (132 s). Two long tests and one gate-level run of
another folder ran beside its first eleven minutes. On commit 8b0ae87 the
same run took 84 minutes (lint 329 s, elab 30 s, formal 349 s, coverage
5,010 s, test 3,264 s, mutants 3,274 s, and 25,675 s of processor time for
``make ci``), which misses the aim, because coverage, the tests and the
mutants share the eight cores. Every step passed but the mutants, where
the text of m048 had moved and stood on two lines. With its row mended,
``make mutants JOBS=4`` on a fresh clone of 943d8f3 ran all 45 rows in
363 s.

The best run before it, B, took 18 minutes 59 s, which meets the aim. In both runs
the mutant step ended last, because the equivalence proof of m033 starts
only after the clean tests and the mutant's own test and then takes
several minutes. The top-level coverage build (``hsm_tb.f``) took 526 s of
run B and its tests followed, so coverage holds the next longest chain.

The following table gives the proofs that took longest, against
``FORMAL_TIMEOUT``. The other eight took under 60 s each in run B.

.. table:: Longest proofs under ``make ci``

   ============== ======== ======== =========
   Proof          A (s)    B (s)    Limit (s)
   ============== ======== ======== =========
   merger         1,146    356      1,200
   seq_bound      1,025    169      1,200
   order_store    365      40       1,200
   seq_floor      311      42       1,200
   ============== ======== ======== =========

A run between A and B had the priorities of the table but not the
separate sessions, and ran beside another job of about 40 simulator
threads. Its merger and ``seq_bound`` proofs were given about a tenth of a
core each and ran past ``FORMAL_TIMEOUT``, so its formal step failed, and
the run was stopped during its mutant step. The separate sessions were
added because of it. The proof margin of run B was measured while the
machine carried less outside load, and the wall times of every step still
depend on that load.
