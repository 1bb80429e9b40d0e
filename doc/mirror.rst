===============================================
Hongshui-ME Matching Engine: Hot-Standby Mirror
===============================================

1. Design
=========

Two engines run as a pair. The primary takes the order flow and publishes.
The standby receives the primary's sequenced stream over a mirror link,
runs it through its own router, lanes and merger, and so holds the same
books, session state, journal and outputs. It compares a digest of its
outputs with the primary's and reports any difference. When the primary
fails, software turns the standby into a primary. It continues from the
next sequence number with the same books and sessions, and publishes
whatever the old primary had not yet published.

Every engine has a mirror out and a mirror in. Each is an AXI4-Stream port
with a 256-bit TDATA and an 83-bit TUSER, and beside each runs a
published-count sideband. A pair joins the mirror out of each engine to the
mirror in of the other, and ``mir_out_published`` of each to
``mir_in_published`` of the other. The link's PHY and framing lie outside
the block. The ports, the beat formats and the register write rules are
given in the Hongshui-ME Interface specification, section "Hot-Standby
Mirror".

MIRROR_CTRL.MODE selects the role of an engine. The following table gives
the three roles.

.. table:: Roles

   ========= ==== ============================================================
   Role      MODE Function
   ========= ==== ============================================================
   OFF       0    Reset state. The engine trades alone. Mirror out sends
                  nothing, and mirror in takes and discards every beat
   PRIMARY   1    The engine trades. Every released message is also sent on
                  mirror out, and the engine closes intervals and sends
                  their boundaries and digests
   STANDBY   2    The ingress ports are held not ready and the sequencer
                  releases nothing. Records from mirror in take the
                  sequencer's place, and the engine compares its digests
                  with the primary's
   ========= ==== ============================================================

Two units carry the mirror. ``hsm_mirror`` sits between the sequencer and
the journal and router. It selects the mode, forms the records, counts
intervals and decides idle closes, holds the mirror-out queue and the
merger's record-taken gate, decodes mirror in, and is the record source and
session replay of a standby. ``hsm_mirror_digest`` sits between the
merger's outputs and the output ports. It holds the two channel taps and
CRC engines, the published counts and the QUIET gate, the boundary queue,
the digest queues and the compare.

The books, sessions, journal and outputs of a standby equal the primary's
only when both engines were reset and loaded with the same build, SEQ_BASE,
instrument table, session table and LANE_ENABLE before the first message.
HOLD_WINDOW, MAX_QUANTITY and PORT_ENABLE act only at ingress and in the
sequencer, so a standby uses them only after failover.

2. Record Stream
================

2.1 Primary
-----------

A released message passes from the sequencer to the journal and the router
in the same cycle as with the mirror off, and its record enters the
mirror-out queue in that cycle. A release waits for room in the queue for
its record, and for its boundary when the record ends an interval by count,
as it waits for the journal and the router. Nothing is dropped.

A record beat holds in TDATA the journal record of the message, with
verdict, late and injected exactly as the journal writes them. TUSER holds
the port that took the message, the firm and firm-wide privilege of its
session, and its ordering timestamp. An injected kill carries the port of
its target and the watermark at injection. The record's sequence number is
not on the link.

The merger starts to drain message s only once record s has been taken on
mirror out. Without backpressure on mirror out a record leaves a few cycles
after its release, normally before the first event of its message reaches
the merger. With mirror out held not ready the primary's
outputs wait, so the primary never publishes a report or update of a
message that its standby could lack. The gate is open in OFF and STANDBY
and after a detach.

2.2 Standby
-----------

While MODE is STANDBY every ingress port holds ``in_tready`` low, and the
sequencer releases nothing. Mirror in is taken only while CTRL.RUN is high,
except after a link error (section 9). Beats enter a two-entry mirror-in
queue and are decoded from its head. A RECORD beat moves into the in-flight
register when that register is empty, and is released from there to the
journal and the router in arrival order. A record loads only in the cycle
after the last one left, so at most one record is released every second
cycle. The released message takes the sequence number NEXT_SEQ and the port,
firm, firm privilege and injected flag of the record, and its journal record
equals the TDATA of the beat. The standby numbers records from its own
SEQ_BASE, so both engines must load the same SEQ_BASE.

On every record the sequencer steps NEXT_SEQ by one and raises its release
frontier to the record's key (ordering timestamp and the rotating priority
of the record's port), as one of its own releases would. The same record
updates the session state of its port (section 8). CNT_MIR_RECORDS counts
the records released from mirror in, and on a primary the records queued
for mirror out, each at its release. CNT_RELEASED, CNT_LATE and the port
counters count only the engine's own releases and ingress traffic, so they
do not move on a standby.

MIRROR_STATUS.IN_FLIGHT is set while a record waits in the mirror-in queue
or in the in-flight register. Records already taken are released whatever
CTRL.RUN is, so IN_FLIGHT clears after RUN has cleared once the journal and
the router have taken them.

In PRIMARY and OFF mirror in is not used. Every beat is taken and
discarded, and counted in CNT_MIR_DISCARDED, so a peer that sends never
stalls.

3. Intervals
============

The primary divides its record stream into intervals. An interval is
closed in either of two ways.

* By count, after 2^INTERVAL records, where INTERVAL is the field of
  MIRROR_CTRL (2 to 16).
* By idle close, when the interval holds at least one record and
  MIRROR_IDLE consecutive cycles pass without a release. MIRROR_IDLE is at
  least 3.

An idle close is decided only in a cycle without a release, and its
boundary is queued before the next release, so every boundary sits between
the right two records. The idle count also runs while CTRL.RUN is low, so a
stopped primary closes its last interval. After a close by count the
interval holds no record and no idle close follows it.

A close gives a boundary, made of the interval number and the sequence
number of the interval's last record. Interval numbers start at 0 after
reset and step by one per boundary, modulo 2^32. The boundary enters the
mirror-out queue as a BOUNDARY beat after its last record, and the digest
unit's boundary queue, both in one cycle. For a close by count this is the
cycle after the release, which waits until the boundary queue has room.
For an idle close it is the cycle after the decision, or later while the
boundary queue is full, and the next release waits for it. Nothing comes
between the last record of an interval closed by count and its BOUNDARY
beat. Digests may come between the last record of an interval closed by
idle and its BOUNDARY beat. Interval numbers carry on across a failover,
because both roles count the boundaries in one counter.

Interval 0 covers the sequence numbers from SEQ_BASE to its last sequence
number, and interval k + 1 those from the last sequence number of interval
k plus one to its own. Sequence numbers are ordered modulo 2^64 in these
ranges, because the numbers in flight span far less than 2^63. A standby takes its boundaries from the BOUNDARY
beats and uses neither INTERVAL nor MIRROR_IDLE, so both engines close each
interval after the same message. Idle closes depend on timing, so
boundaries may fall differently from run to run, while reports, market data
and journal stay bit-identical.

4. Digests
==========

4.1 Content
-----------

The digest of an interval covers, for each output channel, every beat whose
global sequence number (TDATA[127:64] of a report or market-data beat)
lies in the interval's range. It holds the CRC of the TDATA of those beats
in output order, and their number modulo 2^16. The channel sequence numbers
in the beats are covered as well. The following table gives the CRC.

.. table:: Digest CRC

   ================== =========================================================
   Parameter          Value
   ================== =========================================================
   Algorithm          CRC-64/ECMA-182
   Polynomial         0x42F0E1EBA9EA3693
   Initial value      0, at the start of every interval and channel
   Reflection         none, on input and output
   Final XOR          0
   Input              the 256 TDATA bits of each beat, bit 255 first
   Beat count         16 bits, modulo 2^16
   ================== =========================================================

Because the initial value and final XOR are zero and nothing is reflected,
the CRC of a channel in an interval equals the CRC-64/ECMA-182 of the byte
string formed by its beats in output order, each beat taken most
significant byte first (TDATA[255:248] first). As an example, one beat
whose bytes from the most significant are 0x00, 0x01, and so on up to 0x1F
gives 0xDFA033C2DE63807A. A second beat of 0x20 up to 0x3F after it gives
0x30EC7F7B5EA3BD0B. A channel with no beat in an interval has CRC 0 and
count 0.

Beats pass straight from the merger's outputs through the digest unit to
the output ports, in every mode, with no added cycle. A beat enters its
channel's CRC when it leaves the merger, either taken by the output port or
consumed under QUIET (section 6), so a beat counts by the time the merger
reports its message finished. Each beat is sorted into its interval one
stage after it is taken, where its CRC data term is formed. Each channel
takes one beat a cycle. The CRC runs in PRIMARY and STANDBY and is idle in
OFF.

4.2 Close
---------

The merger reports the sequence number of every message whose output beats
have all been taken at its outputs, in sequence order. The digest unit
holds the boundaries in its boundary queue, and the interval at the head
closes once the merger has finished its last sequence number and every beat
of the interval has entered the CRC. This may already hold when the
boundary arrives, as after an idle close. A boundary is always queued
before any later record can reach the merger, because that record is
released after it. CNT_MIR_INTERVALS counts closes.

On a primary the closed digest is held in one register until the mirror-out
queue takes it as a DIGEST beat. Digests take the queue cycles that records
and boundaries leave free. A digest therefore trails its own boundary,
possibly by several intervals, and digests leave in interval order. A
digest leaves only after every beat of its interval has left the output
ports.

On a standby the closed digest enters the own-digest queue.

The digest unit never stops taking beats. An interval that is ready to
close while the held digest (primary) or the own-digest queue (standby) is
busy waits in its boundary-queue slot, where each channel keeps its CRC and
count, and the channels go on with later intervals. The boundary queue then
fills, and its ready drops, which holds back the primary's releases or the
standby's mirror in. A primary therefore holds at most B + 1 closed
intervals whose digests are not yet in mirror out, where B is the depth of
the boundary queue (8).

5. Compare
==========

A standby queues its own digests (10 entries) and the primary's digests from
the DIGEST beats (4 entries), and compares the two heads in interval order.
Every compare steps CNT_MIR_COMPARED, writes the interval number to
MIRROR_LAST_COMPARED and sets MIRROR_STATUS.COMPARED. A channel whose CRC or
beat count differs sets its sticky mismatch bit, MISMATCH_RPT for execution
reports and MISMATCH_MD for market data. The first mismatching interval also
sets MIRROR_FAIL_INTERVAL to its number, and MIRROR_FAIL_FIRST and
MIRROR_FAIL_LAST to its first and last sequence numbers. Interval 0 starts
at the first sequence number that the merger reports finished, which equals
SEQ_BASE, and every later interval one past the last sequence number of the
interval before. Later intervals are still compared and counted, and a
mismatch never stops the standby, because its book still follows the stream
and the difference may come from a setting. The last sequence number of a
received digest is not compared, because its boundary has been checked
against the standby's own count (section 9).

A change on the link that alters only the outputs of one message, such as
a flipped bit in the client ID of one record, gives a mismatch in exactly
the interval that holds it.

6. Publication
==============

The published counts form a level sideband outside the stream handshake.
``mir_out_published`` gives, for each channel, the number of beats that
have left the digest unit since reset, taken by the output port or
consumed under QUIET. The counts run in every mode. Because each channel
numbers its beats from 0, a count equals the channel sequence number of the
next beat. The counts never decrease except at reset, so the link may delay
them by any number of cycles.

A standby with MIRROR_CTRL.QUIET set drives ``rpt_tvalid`` and
``md_tvalid`` low. It consumes a beat of a channel internally only while
the beat's channel sequence number (TDATA[63:0]) is below the count for
that channel on ``mir_in_published``, and otherwise holds it, which
MIRROR_STATUS.HELD shows. The gate compares the channel's own published
count, which equals the channel sequence number of the next beat, with the
peer count after two registers, so a beat can still be consumed every
cycle. Held beats and the ones behind them wait in the merger, and the
standby's pipeline fills back to mirror in exactly as the
primary's would under the same output backpressure. Because the counts
travel outside the handshake, this wait never blocks the beats that would
end it. A count that falls, as at a reset of the primary, only holds more
beats, and a beat already consumed stays consumed.

At failover QUIET clears, and the held beats leave on the output ports
with the channel sequence numbers that the primary would have given them.
A consumer that already has a beat drops it by its channel sequence number.
A standby with QUIET clear publishes on its ports beat for beat what the
primary publishes. ``mir_in_published`` has no effect outside STANDBY with
QUIET set.

7. Queues and Flow Control
==========================

The following table gives the queues of the mirror, their depths and what
waits when each is full.

.. table:: Mirror queues

   ================== ======= ===== ============================================
   Queue              Role    Depth When full
   ================== ======= ===== ============================================
   Mirror out         primary 4     Releases wait, and the held digest waits
   Boundary queue     both    8     Primary: a release that ends an interval by
                                    count waits, and so does the next release
                                    after an idle close. Standby: mirror in
                                    stops at a BOUNDARY beat
   Held digest        primary 1     The next closed interval waits in its
                                    boundary-queue slot
   Mirror in          standby 2     ``mir_in_tready`` drops
   In-flight record   standby 1     The next RECORD beat waits at the head of
                                    mirror in
   Own digests        standby 10    The next closed interval waits in its
                                    boundary-queue slot (see below)
   Received digests   standby 4     Mirror in stops at a DIGEST beat
   ================== ======= ===== ============================================

Mirror out is shared by the release side and the own digests. A release
needs room for its record, for the boundary it closes by count and for an
idle-close boundary still waiting for the boundary queue. An own digest
needs room for itself and one release beside those boundaries, so it can
enter mirror out ahead of an idle-close boundary that waits for the
boundary queue. It must, because the boundary queue frees a slot only once
the held digest has left.

No cycle of waits forms across the pair, for the following reasons.

* Beyond the journal and the router, a primary release waits only for the
  mirror-out queue and the boundary queue. Mirror out drains into the
  standby, which takes beats while it has room and discards them in OFF,
  PRIMARY or after a link error. The boundary queue drains as the merger
  finishes messages and the held digest leaves, which needs no new
  release.
* The primary's merger waits only for records to be taken on mirror out,
  which needs only the link. The digest unit never stops the merger. A held
  digest backs up into the boundary queue, and from there into releases,
  never into the outputs, and it leaves as soon as mirror out has room.
* The standby's received-digest queue stops mirror in at a DIGEST beat. Every
  record that the standby needs to finish its oldest waiting interval came
  before that interval's boundary, which came before the stopped digest, so
  its own digest completes and frees an entry. Under QUIET the beats of that
  interval have been published by the primary, because the primary sent its
  digest only after they left its ports.
* The own-digest queue holds the primary's boundary-queue depth plus two.
  When the standby takes boundary j it has already received every primary
  digest up to j - 10, because at most nine (B + 1) intervals before j can
  have left their boundary on the primary's mirror out without their
  digest, and mirror out is in order. The own-digest queue therefore always
  has room when an interval closes.
* A standby with QUIET set waits only on the published counts, which the
  primary raises without any beat from the standby.

8. Session Replay
=================

On a standby every record passes, update-only, through the session stage of
its port's ingress unit, in the beat slot of the cycle after it is released.
Nothing enters the port FIFO and no port counter moves. The following table
gives the state that a record changes, which is exactly the change that the
primary's ingress made for that message.

.. table:: Session replay of one record

   ================ ===========================================================
   State            Update
   ================ ===========================================================
   Watermark        Raised to the record's ordering timestamp if that is
                    higher
   Throttle state   For a record with verdict 0 that is not injected, of a
                    session with a non-zero throttle interval, ``tat`` becomes
                    ``max(tat, t) + I`` with ``t`` the record's ordering
                    timestamp, as in the Interface specification, section
                    "Throttle". For every such record the ordering timestamp
                    equals the message timestamp. Any other record leaves
                    ``tat`` unchanged
   Killed flag      An accepted kill (control, action 2, verdict 0) or an
                    injected kill whose target is on this port marks its
                    target session killed, through the primary's kill path
   ================ ===========================================================

A replay takes at most one session-table read and one write, through the
same arbitration as a beat, and records come at most every second cycle.
After the same records the session entries and flags that SESS_CMD reads on
the standby equal those on the primary, with two limits:

* Heartbeats and enable raises after a port's last record are not records,
  so after failover the standby's watermark is covered only up to the
  frontier.
* A table write on the primary that cancels a kill mark in the kill's own
  write-back cycle is not visible in the record, so the standby marks the
  target killed.

At failover every port raises its watermark to the release frontier
timestamp if that is higher. The sequencer needs nothing more, because its
sequence number already follows the last record and its frontier is the
largest record key. The first release after failover therefore takes the
sequence number after the last record, and a message older than the
frontier is rejected with TS_BEHIND rather than released late.

9. Link Errors
==============

A standby checks every beat it takes from mirror in. The following table
gives the causes of a link error in MIRROR_STATUS.LINK_CAUSE. A BOUNDARY
beat is checked for order first.

.. table:: Link error causes

   ===== ================ ======================================================
   Cause Name             Raised by
   ===== ================ ======================================================
   0     none             no link error
   1     UNKNOWN_KIND     a beat with TUSER kind 0
   2     BOUNDARY_ORDER   a BOUNDARY whose interval number is not the next
                          expected one, 0 first
   3     DIGEST_ORDER     a DIGEST whose interval number is not the next
                          expected one, 0 first
   4     BOUNDARY_SEQ     a BOUNDARY whose last sequence number differs from
                          the number of the last record taken, in flight or
                          released
   ===== ================ ======================================================

A BOUNDARY can be accepted while its last record is still in flight, and is
then checked against that record's number. A DIGEST is checked only against
the digest count, not against the boundaries received. Fields that a kind
does not use are ignored, in TDATA and in TUSER, and so is ``mir_in_tlast``.

A link error sets MIRROR_STATUS.LINK_ERROR and keeps the first cause until
reset. It is raised only after the record in flight has been released, so
every record ahead of the beat in error leaves and none is dropped. The
standby then releases nothing more. The beat in error is taken and not
counted. Every later beat, queued or new, is taken and discarded whatever
CTRL.RUN is, and counted in CNT_MIR_DISCARDED, so a broken standby never
stalls its primary. Intervals whose boundaries were queued before the
error still close, and digests already in both queues are still compared.
Failover is still possible.

10. Mode Changes
================

10.1 Stopped
------------

MODE, QUIET, INTERVAL and MIRROR_IDLE are written only while the engine is
stopped, and a change from OFF only before the first message after reset,
with two exceptions, detach and failover. The write rules and their
outcomes are given in the Interface specification, section "Mirror
writes". STATUS.IDLE needs both the mirror unit and the digest unit idle,
which is when each of the following holds.

* No beat waits in mirror in and no record is in flight.
* On a primary, the mirror-out queue is empty, and the open interval holds
  no record and no boundary waits to be queued. A stopped primary therefore
  becomes idle only after the idle close of its last interval, MIRROR_IDLE
  cycles after its last release.
* The boundary queue is empty and no digest is held.
* No failover is emptying the digest queues, which takes a few cycles.

A stopped primary has therefore sent every record, boundary and digest,
and its standby has taken them. Own digests waiting for a partner do not
keep a standby from being stopped.

10.2 Detach
-----------

A write of OFF to a PRIMARY is taken at any time and changes only MODE. It
acts between two releases, within two cycles of the write. From then on
releases no longer wait for mirror out, the merger no longer waits for
records to be taken, and the digest unit clears its boundary queue and held
digest. Mirror out keeps offering the beat it shows, if ``mir_out_tvalid``
is high, until it is taken or the engine is reset, as AXI4-Stream requires,
and drops every other queued beat. No record of a later release is sent. A
dead or stuck standby can therefore always be cut off without stopping the
engine. Status and counters keep their values. Attaching a standby again
needs a reset of both engines.

10.3 Failover
-------------

A write of PRIMARY or OFF to a STANDBY is taken once CTRL.RUN is low and
MIRROR_STATUS.IN_FLIGHT is clear, without waiting for STATUS.IDLE. MODE
takes the written value, QUIET clears and INTERVAL keeps its value. Within
two cycles of the write the following happens.

* The ingress ports and the sequencer leave standby, and every port raises
  its watermark to the frontier (section 8).
* Beats still queued in mirror in, which can only be boundaries and
  digests, are discarded and counted in CNT_MIR_DISCARDED.
* The digest unit drops every own digest that has not been compared and
  counts each in CNT_MIR_DROPPED, and clears the received-digest queue. A
  failover to OFF also clears the boundary queue. MIRROR_LAST_COMPARED,
  the mismatch bits and the failing-interval registers keep their values.
* The held output beats leave on the output ports (section 6).

The number of records taken on mirror out (``taken_seq``) also steps with
every record released on a standby, so after a failover to PRIMARY the
record-taken gate stands at the next sequence number and never waits for a
message replayed before the failover. The record count of a new primary
starts from zero at the failover, and its interval numbers continue after
the last boundary that it took as a standby. Each channel keeps its running digest and interval position across the failover,
so the first interval covers every beat whose global sequence number lies
after that boundary, beats of the records replayed since included. A beat
of an earlier interval that leaves after the failover belongs to that
earlier interval, which closes without a digest once the merger has
finished it and counts in none of the mirror counters.

A failover to OFF is the usual case, because no standby can attach
to the new primary without a reset of both engines. A new PRIMARY sends on
mirror out, so the peer's mirror in must take beats, as an engine in OFF or
PRIMARY does.

11. Failover Sequence
=====================

Software turns a standby into a primary with the following steps.

#. Make sure the old primary releases nothing more. It is reset, powered
   down, or stopped and detached.
#. Keep CTRL.RUN of the standby high until mirror in has gone idle, which
   is when NEXT_SEQ and CNT_MIR_RECORDS stay unchanged for longer than the
   link's delay. Where the old primary can still be read, wait until both
   engines show the same NEXT_SEQ.
#. Clear CTRL.RUN of the standby.
#. Read MIRROR_STATUS until IN_FLIGHT is clear.
#. Write MIRROR_CTRL with MODE OFF, or PRIMARY where a peer takes mirror
   out. A write completed with PSLVERR is repeated.
#. Read MIRROR_STATUS, MIRROR_LAST_COMPARED and CNT_MIR_DROPPED, and the
   failing-interval registers when a mismatch bit is set.
#. Wait for STATUS.IDLE while the consumers take the held beats from the
   output ports.
#. Set PORT_ENABLE for the ports in use, then CTRL.RUN.

After the last step the engine trades from the next sequence number with
the books, sessions, throttle state and watermarks that the old primary
had after its last record.

12. Reset of One Engine
=======================

A reset of one engine of a pair leaves the other running. The following
table gives what follows.

.. table:: Reset of one engine alone

   ============== ==============================================================
   Engine reset   Effect on the pair
   ============== ==============================================================
   Standby        While in reset it holds ``mir_in_tready`` low. The
                  primary's mirror-out queue fills, its releases wait, its
                  ports fill and its outputs wait at the record-taken gate,
                  until the primary is detached or the standby leaves reset.
                  The standby then comes up in OFF and takes and discards
                  every beat, so the primary drains. The standby cannot
                  rejoin without a reset of both engines
   Primary        While in reset it holds ``mir_out_tvalid`` low, so a beat
                  that was shown is withdrawn without a transfer, and
                  ``mir_out_published`` reads 0, so a QUIET standby consumes
                  nothing more. It comes up in OFF and sends nothing. The
                  standby keeps its state and waits for beats that never
                  come until failover. Records taken after the last boundary
                  are released and published by the standby after failover,
                  and own digests without a partner are dropped at failover
   ============== ==============================================================

An engine leaving reset is in OFF. An access on mirror in in the first cycle
after reset is taken and discarded.

13. Budgets
===========

The following table gives the budgets of the mirror. The figures measured
on this tree are given in the README with the make target of each.

.. table:: Budgets of the mirror

   ================================================ ===========================
   Quantity                                         Budget
   ================================================ ===========================
   Cycles added between release and journal and     0
   router, PRIMARY
   Throughput, PRIMARY, mirror out never            300 M messages/s
   backpressured, uniform instruments, 20%
   crossing
   Release to acknowledgement, PRIMARY, unloaded    24 cycles
   Release to first fill, PRIMARY, unloaded         32 cycles
   Link beats per cycle, INTERVAL 2, MIRROR_IDLE 3  at most 0.75
   Standby record rate                              one record every two
                                                    cycles, 300 M messages/s
   Session replay                                   one table read and one
                                                    write every two cycles
   Heartbeats only, every mode                      no SRAM enabled, under 5%
                                                    of flop enables active
   ================================================ ===========================

Records need at most 0.5 beats a cycle, one per release. At INTERVAL 2 a
boundary and a digest follow every four records, 0.25 beats a cycle, so the
link needs at most 0.75. An interval of one record closed by idle needs
three beats, and with MIRROR_IDLE at 3 it takes at least four cycles, so it
needs no more than the same 0.75. With MIRROR_IDLE at 1 an idle close could
follow every record at full rate and would need 1.5 beats a cycle, which
is why values below 3 are refused. A standby releases at most one record
every two cycles, which equals the primary's release rate, so it keeps up
with a primary running at 300 M messages/s. The mirror-out queue holds four
beats in flops. A queue above 4,096 bits is placed in RAM
through the RAM wrapper.

14. Scope
=========

The following are outside the mirror.

* Bringing a standby into an engine that is already trading
  (resynchronization). Both engines must start from reset with the same
  tables and settings.
* Attaching a standby again after a detach, a failover or a reset of one
  engine. It needs a reset of both.
* Recovery from a link error, which stays until reset.
* The link's PHY and framing, and more than one standby per primary.
* A digest of the journal. Only the two output channels are compared.

15. Verification
================

The rows M1 to M6 of the Hongshui-ME Design Review, section "Review of the
Hot-Standby Mirror", name the tests that cover each finding on this
feature, and the rows after them the findings of the model of the pair.

The unit testbenches of the mirror unit (``mirror_*``) and of the digest
unit (``digest_*``) check each unit against its own reference. The pair
testbench joins a primary and a standby engine through a link with random
backpressure and delay (``pair_*``), and ``top_mirror_*`` checks one engine
alone. The pair test ``pair_out_backpressure_reset`` found a deadlock of
the primary: an idle-close boundary waited for the boundary queue, which
waited for the held digest, which waited behind the boundary for room in
mirror out. Own digests now go ahead of such a boundary, with room kept
for it (section 7), and the unit test ``mirror_primary_coupled_1``
reproduces the case.

15.1 Model Check
----------------

The Murphi model of the pair, run by ``make model`` (alone by ``make
model-mirror``), holds the release side with the interval count and idle
close, the mirror-out queue with its two writers, the link, the standby
decode and in-flight record, both mergers with the finished report and the
record-taken gate, the digest unit's boundary queue, channel tap, held
digest and own and received digest queues with the compare, and the
published counts with the QUIET gate. Software detaches the primary, the
primary stops with or without the beat on the link, the standby stops
taking mirror in, and the standby fails over to PRIMARY or OFF, each at any
step and at most once. The following table gives the size checked.

.. table:: Size of the pair model

   ============================== =============================================
   Item                           Value
   ============================== =============================================
   Messages per run               3
   Records per interval           1 or 2
   Output beats per message       one on each channel, or the pattern reports
                                  only, none, both
   Boundary queue                 1 or 2 entries, the same on both engines
   Received-digest queue          as deep as the boundary queue
   Own-digest queue               boundary depth plus 2
   Mirror-out queue               2 entries
   Link                           one beat in flight
   QUIET                          set or clear
   ============================== =============================================

The model checks in every step that mirror out carries the records in
release order, that the standby releases each record once with the
primary's sequence number, that boundaries and digests arrive in interval
order with the right last sequence number, that every interval is compared
once and in order with equal beats on both channels, that every beat
leaves with the channel sequence number that message order gives it, that
an attached primary publishes a beat only of a message whose record mirror
out has taken, and that a QUIET standby consumes a beat only below the
primary's published count. Progress is checked by an invariant that some
step is enabled unless the pair is in an allowed end state. The check
explores 4,969,198 states with no error in 122 s on two threads.

The model leaves out a fourth message, deeper mirror-out queues and
different depths for the boundary and received-digest queues, cycle
timing (release rate, the MIRROR_IDLE counter, the link rate and the CRC
pipeline), link errors and mismatches, a reset of the standby, a primary
that restarts, attaching again, traffic after failover, the session replay
and the journal. These are covered by the unit and pair testbenches.

The model of the pair found the two faults below, and the design carries
the fix of each. The same findings are rows of the Design Review.

.. list-table:: Findings of the pair model
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Fix in the design
   * - ``taken_seq`` counted only records taken on mirror out. A standby
       that failed over to PRIMARY kept its gate at SEQ_BASE, and its
       merger never drained again.
     - ``taken_seq`` also steps with every record released on a standby
       (section 10.3).
   * - A beat held in a register of the digest unit past the merger's
       finished point was left out of its interval, and the digests of the
       two engines differed.
     - No register between the merger's outputs and the tap, so a beat
       counts when it leaves the merger (section 4.1).
