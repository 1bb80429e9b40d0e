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
   ``hsm_tb_coverage``        Covergroups on the port-level events
   ========================== ================================================

Every test uses the reduced size (``LANE_INSTRUMENTS`` 64, ``LANE_SLOTS``
4,096) with one lane, or four lanes where the file list
``dv/tests/hsm_tb_l4.f`` is named.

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

After every message the model checks that no instrument in OPEN is crossed
and that filled plus open plus cancelled equals the original quantity of
every order touched. A replace adds its change of open quantity to the
original quantity. At the end of a test every order is checked again.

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
the list and is tracked as a known issue.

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
   top_reset_traffic            Reset in mid-traffic, first-cycle  reset under traffic               pass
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
   top_corner_store             Exhausted store, stale cancel      NO_FREE_SLOT, generation reuse    pass
                                after reuse and after IOC churn
   top_corner_sweep             Sweep of 256 levels with STP       levels swept 256, STP_RESTING     pass
   top_corner_silent_port       A port whose heartbeats stop       time-rule releases                pass
   top_corner_mass_refill       Empty mass cancel, then an add     free-queue allocation             pass
                                from the free queue
   top_corner_mass_full         Mass cancel of 3,996 orders, the   MASS cancels, priority kept       pass
                                other session keeps its place
   top_auction                  Use case 4                         auction updates                   fail, not built
   top_kill_session             Use case 5, kill                   KILL cancels                      fail, not built
   ============================ ================================== ================================= =================

The throttle and the APB kill have no test yet, because neither is built
and the token rule is not yet specified. The port disable and re-enable
rule is tested only at unit level (``ingress_enable``, ``seq_reenable``).

Coverage
========

The covergroups sample message types at ingress, reject and cancel reasons
and phases from the observed outputs, fills per add and levels swept from
the model, ports that hold TREADY low while a beat waits, and stalls on the
report, market-data, AW and W channels. They are read from the simulator's
coverage report or from Verilator's coverage files.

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
   Book RAM accesses, non-crossing add   4         3.75 (record 1.88, level 1.88)
   Book RAM accesses, cancel             5         4.00 (record 2.25, level 1.75)
   Free-queue accesses, cancel           none      0.17
   RAM accesses with heartbeats only     0         0
   Throughput, mixed traffic             300 M/s   300 M/s
   Throughput, adds only                 300 M/s   300 M/s
   Throughput, non-crossing limit adds   300 M/s   300 M/s
   ===================================== ========= ==============================

The mixed stream and the adds-only stream have 20% crossing orders and
IOC, FOK, market and post-only orders. During all three neither the
journal nor the router held a release (CNT_STALL_JOURNAL and
CNT_STALL_ROUTER stay at 0).

Running
=======

``make test`` runs the list, and ``make test T=top_replay`` runs one test.
A test can also be run by hand from the repository root with the simulator,
the file list, ``--top hsm_tb_top``, a seed and ``+TEST=name``. Under
Verilator the testbench builds with ``--binary --timing``, and a run needs a
raised error limit, because Verilator stops at the first ``$error``. Plusargs
``+MESSAGES``, ``+READY`` and ``+WATCHDOG`` change the stream length, the
output ready percentage and the cycle limit. The long random runs of
200,000 messages are listed in ``dv/tests/long.list`` and run by
``make test-long`` outside continuous integration. All five seeds pass, with
about 190,000 messages released each (the rest are heartbeats) and about
347,000 reports and 279,000 updates compared.
