==========================================
Hongshui-ME Matching Engine: Design Review
==========================================

.. sectnum::

Review of the Plan
==================

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. Each finding is a concrete case worked
through the plan. The following table gives each finding, its severity, the
fix now in the design, and the test or run that covers it.

.. list-table:: Findings on the plan
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Keys compared as 32-bit wrap-around differences flip after a port is
       silent for over 2.1 s or a stall passes 2^32 ns, so messages are
       released early or flagged late wrongly.
     - high
     - Exact 64-bit keys, with high and low halves compared in parallel.
     - ``seq_time_jumps`` (silence past 2^31 ns, stall across 2^32 ns), ``make model-release``
   * - R2
     - An all-instruments change to OPEN feeds the lanes piecewise. One lane's
       FIFOs fill while the merger waits for another lane's end mark, which
       the router has not written, and the engine hangs.
     - high
     - The router writes each message's commands in drain order, one source
       complete with its end mark before the next.
     - ``router_walk``, ``router_walk_seed2``, ``merger_directed``, ``make model-order`` (the piecewise router deadlocks there)
   * - R3
     - A disabled lane never answers a broadcast, and a port disabled with
       queued messages cannot pop its winner or reorders them.
     - high
     - Lane enables change only while stopped, and broadcasts carry a mask of
       enabled lanes. A port disable takes effect once its queue is empty.
       Re-enable raises the watermark to the frontier and holds horizon
       releases for the pipeline depth.
     - ``seq_reenable``, ``seq_cex_reenable``, ``router_mass_disabled``, ``ingress_enable``
   * - R4
     - One of eight outstanding bursts fails. The committed pointer counts
       past it, and a second failing burst whose buffer was freed loses 16
       records.
     - high
     - Buffers are freed only on OKAY. Failed bursts are marked and retried in
       order, and the committed pointer stops at the first failed burst.
     - ``journal_error_two``, ``journal_error_random_s1``, ``top_journal_error_retry``
   * - R5
     - Last-in reuse lets IOC churn cycle one slot through 256 generations,
       so a stale cancel hits a new order with the same ID.
     - medium
     - A first-in free-slot queue, and IOC and FOK orders take a transient ID
       with no slot.
     - ``lane_reuse``, ``order_store_s1``, ``top_review_cancel_transient``
   * - R6
     - An add decoded during a cancel's RAM window took its slot before the
       cancel freed one, so order IDs depended on command spacing.
     - high
     - Allocation in command order inside the add's own RAM window, with
       forwarding from the previous command.
     - ``lane_random_s1`` (each stream run with zero spacing and with stalls), ``top_replay``
   * - R7
     - A crossing replace had no STP mode or post-only flag.
     - high
     - The replace message carries both and applies them as an add does.
     - ``lane_random_all_s1`` (crossing replaces with STP and post-only)
   * - R8
     - Late was judged against the previous release only, so a second
       beyond-window message in a row went unflagged.
     - medium
     - Late means below the release frontier, the largest key released so
       far.
     - ``seq_late_pair``
   * - R9
     - PREOPEN with a crossed book, then CLOSED, then OPEN left the book
       crossed in continuous trading.
     - medium
     - Every entry into OPEN from another phase runs the uncross.
     - ``top_auction_reopen`` (PREOPEN, CLOSED, OPEN and HALTED, OPEN), ``top_auction``, ``lane_uncross``
   * - R10
     - An FOK with cancel-resting passed the level check, then STP removed
       same-firm quantity and the FOK traded in part.
     - medium
     - A read-only walk of the resting orders follows the level check for an
       FOK with an STP mode.
     - ``lane_sweep``, ``lane_types``, ``top_review_fok_stp``
   * - R11
     - The pipelined horizon minimum held the previous winner's key, so
       horizon releases came every six cycles.
     - high
     - The comparison matrix covers non-empty ports. Only empty ports'
       watermark keys pass through the pipelined minimum.
     - ``seq_rate`` (200 releases in 400 cycles, 16 ports, window 8,191 ns)
   * - R12
     - Free-list transfers between flops and RAM were outside the access
       count.
     - medium
     - Free-queue words pack five entries. The access test reports
       free-queue transfers and every other RAM beside the book RAMs.
     - ``lane_perf``, ``lane_full_mass``, ``top_performance``
   * - R13
     - Cancel took 5 lane cycles and replace 9, below the hot-instrument and
       uniform-mix rates.
     - medium
     - Commands issue by resource use: cancel every 4 cycles, replace every
       6.
     - ``lane_perf``
   * - R14
     - A mass cancel scanned every slot even when nothing matched.
     - medium
     - Each record bank jumps to its next valid slot.
     - ``lane_mass``, ``lane_full_mass``, ``top_corner_mass_full``
   * - R15
     - An FOK over many levels read one level a cycle and missed the fill
       latency.
     - low
     - The level RAM has four banks, so a pre-check reads four levels a
       cycle.
     - ``lane_perf`` (FOK first fill 14 + k/4 cycles)

Second Review
=============

A second reading of the plan found the cases below. Each held for the plan.
The following table gives each case, the rule now in the specification, and
its test.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An FOK for 10 with cancel-both meets X 5, A 5 (own firm), Y 5. A walk
       that skips A counts 10 and passes, but the sweep stops at A after 5.
       With cancel-aggressor, an X iceberg of 10 showing 2 ahead of A counts
       10, but X refreshes behind A after 2.
     - high
     - For cancel-aggressor and cancel-both the count stops at the first
       same-firm order and, on its level, counts only the displayed
       quantity ahead of it.
     - ``top_review_fok_stp``, ``lane_types``
   * - S2
     - A rejected message was ordered by the port watermark, so its release
       position and late flag depended on its arrival time inside the
       window.
     - high
     - A rejected message keeps its own timestamp unless that timestamp is
       itself invalid, and advances the watermark.
     - ``top_review_reject_timestamp``, ``ingress_random_1``
   * - S3
     - An APB kill injected with the time of day raised the port watermark,
       so orders of other sessions still in flight were rejected as behind.
     - high
     - The kill is injected with the current watermark as its ordering
       timestamp and is exempt from the late flag.
     - ``top_review_kill_watermark``, ``top_kill_empty``, ``ingress_apb_kill``
   * - S4
     - A replace carrying another instrument than its order's bypassed the
       phase and band checks of the order's own instrument.
     - high
     - The router rejects a replace whose instrument is on another lane, and
       the lane rejects one whose instrument differs from the order's.
     - ``top_review_replace_lane``, ``router_random``, ``lane_replace``
   * - S5
     - At full size every 25-bit order ID names a slot, so no transient ID
       exists and a cancel of an IOC's ID can hit a resting order.
     - high
     - The order ID has a transient bit. Lanes reject any cancel or replace
       with it set.
     - ``top_review_cancel_transient``, ``lane_basic``
   * - S6
     - Nothing told the journal how far software had read, so a paused
       reader had its records overwritten with no error.
     - high
     - A consumer pointer register. The writer stalls before a burst would
       overwrite an unreleased record.
     - ``journal_consumer_stall``, ``top_review_journal_consumer``

Review of Implied Spread Matching
=================================

The plan of implied spread matching was reviewed before its design work by
a reviewer who had only the requirements and the plan. The following table
gives each finding, its severity, the fix in the design, and the test or
run that covers it.

.. list-table:: Findings on implied spread matching
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - I1
     - For S = F - K, a non-crossing F buy at a new best bid followed at
       once by a non-crossing K sell at a new best ask let the first
       message's implied tops read K's new best, while with a gap between
       them they read the old one, so replay differed.
     - high
     - The lane computes the implied tops of a message in a tops step
       before it takes the next command, from the book as the message left
       it.
     - ``top_implied_review_i1`` (back to back, with a stall, with the
       outputs held), ``top_implied_replay``, ``lane_relation_spaced``
   * - I2
     - A best level of F emptied while F had no spread left its total
       stale, and a spread written later used it. A spread removed while
       OPEN left its last implied tops published.
     - medium
     - A spread is written or removed only while none of its instruments
       is OPEN, and the barrier that activates a relation fetches the best
       price and total of its six book sides.
     - ``top_implied_review_i2``, ``top_implied_table``
   * - I3
     - A change of the best of an outright in two spreads changes four
       implied tops, five market-data beats with its level update, which a
       hot instrument at 150 M messages/s cannot carry.
     - medium
     - Implied tops are packed two to a beat, so that case takes three
       beats.
     - ``top_implied_figure_hot`` (3.00 beats a message; the message rate
       misses, see the known issues)
   * - I4
     - Last published tops in a register file would add reads and writes
       to every add and cancel that changes a best level.
     - medium
     - Best-level totals and last published tops are flops of the implied
       unit. The only added access is one read of the new best level by a
       cancel that empties a best level.
     - ``top_implied_figure_sram``
   * - I5
     - An implied price outside its target's band let an order rest that
       implies a cross with a real best, a source of crosses the plan did
       not name.
     - low
     - The specification names both sources of implied crosses.
     - ``top_implied_review_i5``

Review of the Hot-Standby Mirror
================================

The plan of the hot-standby mirror was reviewed before its design work,
with only the requirements, the plan and the engine's interface and
register specifications at hand. Rows M7 and M8 were found later by the
model of the pair. The following table gives each finding, its severity,
the fix in the design, and the test or run that covers it.

.. list-table:: Findings on the hot-standby mirror
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - At INTERVAL 2 and full rate, two or three intervals are on the link
       ahead of their digests when the primary is reset. The standby holds
       its own digest of interval k with no partner, closes k + 1, and its
       merger waits, so STATUS.IDLE never sets and the failover write is
       refused. The same wait behind a backpressured primary can stall the
       standby's pipeline behind the digests it needs.
     - high
     - The own-digest queue holds the primary's boundary-queue depth plus
       two (10), so the standby's merger never waits on a compare. A write
       out of STANDBY is taken once CTRL.RUN is low and no record is in
       flight, without STATUS.IDLE, and drops the own digests that have no
       partner, counted in CNT_MIR_DROPPED.
     - ``pair_primary_reset`` (primary reset at every phase of an interval
       at INTERVAL 2, then failover), ``make model``
   * - M2
     - Records entered the standby after its sequencer, so its sessions
       never changed. A session killed on the primary, or one whose bucket
       was empty, was accepted by the standby after failover, which undid a
       risk kill.
     - high
     - On a standby every record passes, update-only, through its port's
       session stage, so throttle state, killed flag and watermark change
       as on the primary. The release frontier takes the largest record
       key.
     - ``pair_failover_sessions`` (killed and throttled sessions, late
       arrivals)
   * - M3
     - Mirror out held not ready for 200 cycles. The primary publishes
       acknowledgements and fills of records still in its mirror queue and
       is reset. After failover those sequence numbers go to other
       messages, and clients hold fills that the new book lacks.
     - high
     - The primary's merger drains a message only after its record has
       been taken on mirror out. Failover waits until mirror in has gone
       idle before the standby is stopped.
     - ``pair_out_backpressure_reset`` (mirror-out backpressure, primary
       reset at any beat), the merger's assertion ``a_gate_drain``
   * - M4
     - A QUIET standby with the primary's report port held for 4,000
       cycles consumed and discarded reports of 256 messages that the
       primary never published, so after failover nobody could publish
       them.
     - high
     - The primary drives its published beat counts per channel as a level
       sideband. A QUIET standby consumes only beats below those counts and
       holds the rest, which leave on its ports after failover with the
       same channel sequence numbers.
     - ``pair_failover_quiet`` (primary outputs backpressured, QUIET set)
   * - M5
     - The standby's journal gets SLVERR, so it stops taking mirror in. The
       primary's mirror queue and port queues fill, and a detach that needs
       STATUS.IDLE is never taken. A failed standby stops the venue.
     - high
     - A write of OFF to a PRIMARY is taken at any time and acts between two
       releases. Releases and the merger stop waiting for mirror out, the
       boundary queue and held digest are cleared, and mirror out keeps
       only the beat it shows.
     - ``pair_detach_stuck`` (detach with mirror in held not ready
       indefinitely, traffic continuing on the primary)
   * - M6
     - A MIRROR_IDLE of 1 at full rate closes an interval after every
       record, which needs 1.5 link beats a cycle against 1 and limits the
       primary to 200 M messages/s.
     - low
     - A MIRROR_IDLE below 3 is refused with PSLVERR.
     - ``top_mirror_refused_writes`` (refused writes), ``pair_link_rate``
       (link rate at INTERVAL 2 and MIRROR_IDLE 3)
   * - M7
     - Found by the model of the pair. ``taken_seq`` counted only records
       taken on mirror out, and a standby sends none, so it stayed at
       SEQ_BASE. A standby that failed over to PRIMARY closed its merger's
       record-taken gate at SEQ_BASE and deadlocked, and the beats it held
       for the old primary were never published.
     - high
     - ``taken_seq`` also steps with every record released on a standby,
       so the gate of a new primary opens at the right number.
     - ``make model`` (pair model), ``pair_failover_quiet``
   * - M8
     - Found by the model of the pair. The digest unit held a beat in a
       register past the point where the merger reports the message
       finished, so an interval could close without that beat and the
       digests of the two engines mismatched.
     - medium
     - No register between the merger's outputs and the tap, so a beat
       counts in its interval when it leaves the merger.
     - ``make model`` (pair model), ``digest_primary_1``,
       ``digest_standby``, ``digest_quiet``

The review found sound the link rate at INTERVAL 2 (0.75 beats a cycle),
the depth of the CRC logic, the latency with the mirror on, and the
activity with heartbeats only.
