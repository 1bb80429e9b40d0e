==================================================
Hongshui-ME Matching Engine: Journal Writer
==================================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

``hsm_journal`` writes every sequenced message to a ring of 4 KiB pages in
DRAM through an AXI4 manager port that has only write channels. The record
of a message is the 256-bit ``msg`` field of ``seq_msg_t``, which already
carries the ingress verdict and the late flag. Its sequence number is implied
by its place in the ring and is not stored.

Records are held in a 128-record buffer (one ``hsm_ram_1r1w`` of 128 × 256
bits, four register-file macros) from the cycle they are accepted until the
burst that carries them gets an OKAY response. Bursts are formed from whole
16-record groups, kept in an 8-entry burst table and issued on the address
and data channels independently. Responses return in order on the single
ID. The committed pointer follows the unbroken run of OKAY bursts from the
oldest one. An error response stops new bursts until software retries, and
the writer never overwrites a record that software has not yet read.

The writer never drops a record. When it cannot take one more it lowers
``journal_ready``, which stops the sequencer.

The unit is built from two modules, which the following table lists. Both
run on the gated clock of ``hsm_journal``.

.. table:: Modules of hsm_journal

   ====================== ===================================================
   Module                 Contents
   ====================== ===================================================
   ``hsm_journal``        Record intake and buffer RAM, idle count, burst
                          formation, ring settings, page address, consumer
                          limit and room, activity clock gate
   ``hsm_journal_bursts`` Burst table, committed pointer, failed marks,
                          retry choice, AXI address, data and response
                          channels, buffer reads
   ====================== ===================================================

A formed burst passes to ``hsm_journal_bursts`` with its page address, its
first buffer entry and its length. The burst table returns the commit of
the oldest burst, which frees its records in the buffer, and a full flag
that holds formation. The bound checker ``hsm_journal_chk`` is attached to
``hsm_journal`` and sees the address loads of the burst table through the
``u_bursts`` instance.

Ports
=====

The following table lists the ports of the unit.

.. table:: Ports of hsm_journal

   ========= =========== =================================================
   Port      Direction   Use
   ========= =========== =================================================
   ``clk``   input       Engine clock
   ``rst_n`` input       Synchronous reset, active low
   ``in``    journal     Sequenced message, ``journal_ready``, ``fire``
   ``axi``   manager     AXI4 write address, data and response channels
   ``cfg``   journal     Ring settings and status, listed below
   ========= =========== =================================================

The following table lists the fields of ``cfg`` that the unit uses. They
reach software through the JRN registers of the register block.

.. table:: Settings and status

   ======================= ====== =======================================================
   Field                   Dir    Meaning
   ======================= ====== =======================================================
   ``jrn_base``            in     Ring base, byte address, bits [11:0] ignored
   ``jrn_pages_log2``      in     Ring size is 2^value pages (0 to 31)
   ``jrn_idle_flush``      in     Idle cycles before a partial group is flushed
   ``jrn_consumer``        in     Records read by software, never decreasing
   ``jrn_consumer_load``   in     Take ``jrn_consumer`` (see Consumer limit)
   ``jrn_retry``           in     One-cycle pulse, reissue every failed burst
   ``journal_enable``      in     ACTIVITY[0], see Activity enable
   ``jrn_committed``       out    Records covered by the OKAY run (see Committed pointer)
   ``jrn_error``           out    Set while any burst is marked failed
   ``jrn_failed``          out    Number of marked bursts, 0 to 8
   ``jrn_idle``            out    No record buffered and no burst outstanding
   ======================= ====== =======================================================

``cfg.run`` does not affect the unit.

Addressing
==========

Record index n counts the records accepted since reset, starting at 0. The
ring holds R = 128 × 2^``jrn_pages_log2`` records, and record n is written at
the byte address

   ``jrn_base`` + (n mod R) × 32

Because the base is page aligned, address bits [11:5] equal n mod 128 and
bits [8:5] give the place of the record in its 16-record group. The buffer
keeps record n at entry n mod 128.

``jrn_base`` and ``jrn_pages_log2`` are taken in a cycle in which the
journal holds no record (``jrn_idle`` high), and once after reset. A change
while records are buffered waits until the journal is idle again, so one
ring is used from the first record of a run to the last. Software must
change them only while the engine is stopped and idle.

Burst formation
===============

A burst covers consecutive records of one 16-record group, from the first
record not yet in a burst (the formation point) up to one of these:

- the end of the group, once the whole rest of the group is buffered;
- the last buffered record, when the idle flush is due.

The idle count is the number of consecutive cycles in which no record was
accepted while unformed records are buffered. An accepted record clears it,
and it saturates at 65,535. The flush is due while the count is at least
``jrn_idle_flush`` of the previous cycle, because the compare is registered
a cycle ahead. For a record accepted in cycle c with none after it, the
partial group is formed in cycle c + ``jrn_idle_flush`` + 1 and its AWVALID
rises in cycle c + ``jrn_idle_flush`` + 3 when the address channel is free.
A setting of 0 forms a burst in the first cycle after each record. The next
burst starts at the next record and again ends at the end of the group or
at a flush, so no burst crosses a group, and none crosses a page.

A burst is formed only when all these hold:

- the burst table has a free entry (8 entries);
- the page address of the formation point is ready, which takes two cycles
  after each page crossing;
- every record of the burst is below the consumer limit (see Consumer limit).

The consumer check takes three cycles after each formation, so bursts are
formed at most once every three cycles. A settings value below about 4
therefore gives short bursts under sustained traffic, which can lower the
intake rate below one record per two cycles.

Write channels
==============

The following table gives the address channel fields.

.. table:: Address channel

   =========== ============================================================
   Field       Value
   =========== ============================================================
   AWID        0
   AWADDR      Address of the first record of the burst
   AWLEN       Records in the burst minus 1 (0 to 15)
   AWSIZE      5 (32 bytes)
   AWBURST     INCR
   WSTRB       All ones
   =========== ============================================================

AWVALID and WVALID are low during reset. Once either is high, its channel
holds its address or data until the matching ready. The address of a burst
is loaded into the AW register one cycle after the burst is chosen, and its
first data beat follows no earlier than two cycles after its AWVALID rises.
Data never waits for AWREADY, so a subordinate may take address and data
in either order. Data beats stream back to back across bursts, one per
cycle. WLAST marks beat AWLEN.

At most 8 bursts are outstanding, counted from AWVALID to the response.
BREADY is high outside reset. Responses are matched to bursts in the order
their addresses were issued. OKAY and EXOKAY count as success, and SLVERR
and DECERR as failure.

Committed pointer
=================

``jrn_committed`` is the number of records, from record 0, that are covered
by an unbroken run of bursts answered with OKAY. It passes at most one burst
per cycle, and passes a burst two cycles after its OKAY response at the
earliest. A failed
burst holds it at the first record of that burst, even while younger bursts
succeed. A record stays in the buffer until the pointer passes it, so a
failed burst keeps its data for the retry, and so does every younger burst.

Consumer limit
==============

Software reports the records it has read in ``jrn_consumer``. A burst whose
last record n has n ≥ ``jrn_consumer`` + R is not formed. The writer does not
shorten a burst to fit under the limit. With the consumer at 100 and a ring
of 128 records, for example, the writer stops at record 224, because the
group from 224 to 239 ends above the limit of 228.

While bursts wait, the buffer fills and ``journal_ready`` falls, which stalls
the sequencer. Software that keeps ``jrn_consumer`` equal to
``jrn_committed`` never stalls the writer, because the buffer never holds a
record more than 128 records past the committed pointer. A new consumer value
takes effect about six cycles after it appears, which only delays formation.
The value must never decrease, except through reset.

The writer takes ``jrn_consumer`` only in a cycle in which
``jrn_consumer_load`` is set, and after reset. The register block sets the
flag with each write of JRN_CONSUMER_HI and holds it until a cycle in which
the writer's clock runs, so a value written while the clock is stopped is
taken when it starts again. A load that follows a change of value would
be no enable to synthesis, and the 64 flops of the copy would be clocked in
every cycle.

Errors and retry
================

An SLVERR or DECERR response marks its burst failed and sets ``jrn_error``.
From the next cycle no burst that has never been sent is issued. Bursts
already issued finish, and every one that fails is marked too.
``jrn_failed`` counts the marked bursts, and the committed pointer stops at
the oldest of them.

A ``jrn_retry`` pulse turns every burst that has failed by that cycle into a
retry. Retries are issued oldest first, with their original address and
data, and may go while other bursts are still in flight. A burst that fails
after the pulse, or fails again on its retry, stays marked and needs another
pulse. A retried burst that gets OKAY is no longer marked. ``jrn_error``
clears when no burst is marked, and new bursts resume in the same cycle.

The following table gives the status seen by software.

.. table:: Error status

   ============================= ========= ================== ===============
   Situation                     Error     Failed             New bursts
   ============================= ========= ================== ===============
   No failure                    0         0                  issued
   Bursts failed, no retry yet   1         bursts marked      held
   Retry in flight               1         bursts marked      held
   Every retried burst OKAY      0         0                  issued
   ============================= ========= ================== ===============

Activity enable
===============

``journal_enable`` low drops ``journal_ready`` in the same cycle, so no
record is taken and the sequencer stalls. The writer goes on until every
buffered record is committed, with bursts, responses and retries as usual,
and then stops its clock through an ``hsm_clock_gate``. Every register and
the buffer RAM then hold, with the RAM deselected. The gate opens again in
the cycle after the enable rises, and intake resumes with the next record
index, so nothing is lost or reordered. Ring settings and the consumer
value that change while the clock is stopped are taken once it runs. The
gate is open while ``rst_n`` is low, so reset works whatever the enable.

While the writer is enabled and idle, its registers hold through clock
gates that synthesis builds from their enables. The narrow pointers that
move with the address channel load in the same register as the address,
so they share its gate. In the heartbeat test of ``make activity`` on the
release tree 18 flops of the writer are still clocked in every cycle. They
are the eight ``pending`` flags and ten one-bit flags of the writer and its
burst table, which synthesis builds without a gate.

Reset
=====

``rst_n`` clears the buffer occupancy, the burst table, the record count and
the committed pointer. Outstanding bursts are forgotten, and the DRAM side
must be reset with the engine. AWVALID, WVALID, BREADY and ``journal_ready``
are low while ``rst_n`` is low. A message offered in the first cycle after
reset is taken in that cycle as record 0. The ring settings and the consumer
value are taken in that cycle as well.

Performance
===========

The writer takes one record per cycle while the write response comes back
in time to free the buffer, and the buffer covers 128 cycles of intake. The
following table gives the sustained intake measured by the unit testbench
with no gaps in the input, no channel backpressure and a fixed response
latency, counted from the cycle of the last data transfer of a burst to the
cycle in which BVALID rises.

.. table:: Measured intake

   ========================== =======================
   Response latency (cycles)  Records per cycle
   ========================== =======================
   2 to 91                    1.000
   101                        0.927
   151                        0.685
   ========================== =======================

Above about 90 cycles the rate is close to 128 / (latency + 38) records per
cycle. By this estimate one record every two cycles holds up to a latency of
about 210 cycles.

Timing
======

The records left to the end of the current group and the test that the
pending records fill them are held in registers. They step with each
accepted record and each formation, so the formation decision starts from
flops and both room tests run beside it. A full group always ends at the
group boundary and a flush always ends short of it, so the same test tells
whether the formed pointer moves to the next group, and the pending count
after a formation is prepared for both cases before the decision settles.

``make synth`` builds the writer alone at full size, at the slow corner
and 600 MHz before layout, with 30 percent of the period for each port.
The following table gives the result on the release tree.

.. table:: Synthesis at full size (``make synth``)

   ====================== ==================================================
   Item                   Value
   ====================== ==================================================
   Cells                  6,173
   Registers              1,517
   Worst setup slack      +2 ps before repair, from the ring base port
                          (``jrn_base``) into ``consumer``
   Layout estimate        +166 ps, from the burst table head into the
                          committed pointer
   ====================== ==================================================

Before the last round of RTL changes (bus hold registers, clock gates on
flag groups and the file splits) the same run met by 121 ps before repair,
into the precomputed upper half of the committed pointer. The port path now
sets the worst slack. It starts at 500 ps under the port budget, while in
the engine the ring base comes from a register of the register block.

In the whole engine at the one-lane size, as ``make pnr`` synthesizes it,
the writer meets the clock by 65 ps before repair. With the group state
formed from the formed pointer in the same cycle it missed by 34 ps, on the
path from the formed pointer through the formation decision into the burst
table.

Verification
============

The unit testbench drives the sequencer side with random gaps and random
``router_ready``, and models DRAM as an AXI4 write subordinate with random
AW, W and B delays and injected SLVERR and DECERR responses. Its ring model
is written from this specification. Every beat is checked against the record
expected at its address and against the consumer limit in force when its
AWVALID rose, and the final DRAM image is compared with the expected ring
record by record. The committed pointer is checked every cycle against the
run of records written with OKAY, and ``jrn_failed`` and ``jrn_error``
against the bursts failed and not yet retried.

The following table lists the tests.

.. table:: Unit tests

   ============================ ===============================================
   Test                         Case
   ============================ ===============================================
   ``journal_stream_*``         Random traffic, 4-page ring, three seeds
   ``journal_stream_flush0``    Idle flush setting 0
   ``journal_ring_wrap``        One-page ring, consumer lagging by up to 60
                                cycles
   ``journal_full_rate``        Intake rate at a 41-cycle response, one per
                                cycle required
   ``journal_full_rate_slow_b`` Intake rate at a 151-cycle response, one per
                                two cycles required
   ``journal_error_one``        One failed burst, retry
   ``journal_error_two*``       Two failed bursts with an OKAY burst between,
                                then a retry that fails again, then a retry
   ``journal_error_random_*``   4% of responses failed, retries at random
                                times with bursts in flight
   ``journal_consumer_stall``   Consumer held at 0, 64 and 100 on a one-page
                                ring, stall points 128, 192 and 224
   ``journal_idle_flush``       Flush timing, continuation to the group end,
                                setting 0
   ``journal_reset_*``          Three resets with bursts in flight, a message
                                in the first cycle after each
   ``journal_disable_*``        The enable cleared 12 times at random points of
                                a 6,000-record stream with bursts in flight.
                                No record is taken while it is low, and once
                                the journal is idle there is no clock edge,
                                no AXI valid and no RAM select for 200 cycles.
                                The ring is then compared as in every test
   ============================ ===============================================

The bound checker ``hsm_journal_chk`` asserts in every simulation: valids and
ready low in reset, AW and W held stable until ready, AW field values, no
burst across a group, at most 8 outstanding, WLAST on beat AWLEN and data
never ahead of its address, full write strobes, a committed pointer that
never falls, moves at most one burst per cycle and passes only records whose
slot was last written with OKAY, no new burst while an error is pending, and
no burst formed past the consumer limit.
