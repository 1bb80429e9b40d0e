==================================================
Hongshui-ME Matching Engine: Ingress Unit
==================================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

``hsm_ingress`` terminates one order-entry port. The top level holds 16 of
them, one per port, each with its own ``PORT`` parameter. The unit takes one
256-bit message per cycle from its AXI4-Stream port, checks it against the
port's session table, token buckets and watermark, writes the verdict into
the message and queues it with its ordering timestamp (``key_ts``) in a
256-entry port FIFO. The sequencer reads the FIFO head and the port
watermark through ``hsm_port_if``. Heartbeats move the watermark and are
never queued.

Every message other than a heartbeat is queued, accepted or rejected, so the
sequencer and journal see every message that the gateway sent. An accepted
kill marks its target session killed in port order, and a KILL_SESSION
request from the register block is injected into the queue as a kill message
of the port's own.

On a hot-standby engine (MIRROR_CTRL.MODE STANDBY) the port takes no beat.
Each record that the standby releases from mirror in passes instead,
update-only, through the session stage of the port that took it on the
primary, so that watermark, token state and killed flags follow the
primary's (section 8).

The session table holds 256 sessions (``port`` × 256 to ``port`` × 256 +
255). Its flags are flops. The rest of each entry is split over two RAMs,
which software reaches together through the session table window of the
register block. The following table lists the storage of one port.

.. table:: Storage of one port

   ================ ============ ========================================= ===========================
   Storage          Size         Contents                                  Build
   ================ ============ ========================================= ===========================
   Session flags    256 × 3      configured, enabled, killed               Flops, 16 rows of 16
                                                                           sessions
   Entry RAM        256 × 64     Entry bits 63:0 (firm, privileges,        Single port, two 256 × 32
                                 interval, depth)                          macros
   Token RAM        256 × 64     Entry bits 127:64 (``tat``)               One read and one write
                                                                           port, two 128 × 64
                                                                           register files
   Port FIFO        256 × 333    ``port_entry_t``                          ``hsm_fifo_ram``
   ================ ============ ========================================= ===========================

Ports
=====

The following table lists the ports of the unit.

.. table:: Ports of hsm_ingress

   ================== ============== =========================================
   Port               Direction      Use
   ================== ============== =========================================
   ``clk``            input          Engine clock
   ``rst_n``          input          Synchronous reset, active low
   ``tod[63:0]``      input          Time of day in ns
   ``axis``           sink           Order entry, AXI4-Stream, 256 bits
   ``port``           ingress        FIFO head, pop, watermark, active,
                                     release frontier, counter strobes
   ``cfg``            ingress        ``port_enable``, ``max_quantity``,
                                     ``kill_req``, ``kill_session``
   ``session_table``  unit           Table window, 8-bit address, 131 bits
   ``mirror``         ingress        ``standby``, standby record strobe,
                                     port and entry, ``failover``
   ``kill_ack``       output         KILL_SESSION request injected
   ``idle``           output         FIFO empty and no beat in the pipeline
   ================== ============== =========================================

``tlast`` is ignored, because every beat is one message. ``cfg.run`` does not
affect the unit. Messages are accepted while the engine is stopped and held
in the FIFO.

The unit drives three counter strobes in ``hsm_port_if``, which the register
block reads through the ``counters`` modport. Each is a flop that is high
for one cycle per message, in the cycle after the message is written into
the FIFO, as the following table gives.

.. table:: Counter strobes

   ===================== ===========================================================
   Strobe                Message written into the FIFO
   ===================== ===========================================================
   ``queued_accepted``   Verdict 0, injected kills included
   ``queued_rejected``   Any reject verdict
   ``queued_throttled``  Verdict THROTTLED, with ``queued_rejected`` in the same cycle
   ===================== ===========================================================

Pipeline
========

Stages and latency
------------------

A beat passes three registered stages before the FIFO, and the token state
of its session is written back one cycle after the FIFO write. The
following table gives what each stage does.

.. table:: Ingress stages

   ========= ============ ====================================================
   Cycle     Stage        Work
   ========= ============ ====================================================
   n         accept       TVALID and TREADY high, or an injected kill.
                          ``tod`` and the quantity limit compare are taken
                          with the beat.
   n+1       decode       Type decode, session flags, entry and token RAM
                          reads, field checks that need no entry,
                          ``tod`` + 2^30
   n+2       check        Entry-based checks, future-limit and watermark
                          compares, watermark update, verdict up to
                          QTY_LIMIT, ``key_ts``, firm stamp, low half of
                          the throttle limit
   n+3       push         Throttle decision and new ``tat``, final verdict,
                          FIFO write
   n+4       write-back   Token RAM write, killed flag of an accepted kill,
                          counter strobes
   n+6       head         Entry shown at the FIFO head
   ========= ============ ====================================================

The fixed ingress latency, from the cycle a beat is accepted to the first
cycle its entry is the FIFO head, is 6 cycles when the FIFO was empty. A
valid heartbeat accepted in cycle n into an empty port is seen on the
watermark output in cycle n+4. The pipeline never stalls, so a port accepts
one beat per cycle for as long as the FIFO has room, whatever the sessions
of the beats.

Flow control
------------

TREADY is high when all of the following hold:

* ``rst_n`` is high,
* ``cfg.port_enable[PORT]`` is high in this cycle and was high in the last
  cycle out of reset,
* the FIFO holds fewer than 253 entries,
* no table request has waited its limit (section 6.2),
* no KILL_SESSION request is injected in this cycle (section 5.2),
* the standby hold is clear (section 8.1).

The threshold of 253 leaves room for the three messages that can be in the
pipeline. The port therefore holds up to 256 messages. TREADY is low in the
cycle in which the enable rises, which includes the first cycle after reset
when the port is enabled. A beat offered in that cycle is accepted in the
next.

Checks
======

Order of the checks
-------------------

The checks below are applied to every message other than a heartbeat and an
injected kill, in this order. The first one that fails gives the verdict,
which replaces ``msg.verdict``. A message that passes all of them gets
verdict 0.

.. table:: Ingress checks

   ===== ========================= ==== ======================================
   Order Reason                    Code Fails when
   ===== ========================= ==== ======================================
   1     UNKNOWN_TYPE              1    Type is not 1, 2, 3, 4 or 6
   2     WRONG_PORT                2    ``session[11:8]`` differs from PORT
   3     SESSION_UNCONFIGURED      3    Configured flag clear
   4     SESSION_KILLED            5    Killed flag set, or killed by an
                                        earlier kill of this port
   5     SESSION_DISABLED          4    Enabled flag clear
   6     TS_BEHIND                 9    Timestamp below the watermark
   7     TS_AHEAD                  10   Timestamp above ``tod`` + 2^30
   8     BAD_FIELD                 7    A field rule below
   9     NO_PRIVILEGE              6    Control without ``priv_control``, or
                                        mass cancel by firm without
                                        ``priv_firm``
   10    QTY_LIMIT                 11   Add or replace with quantity above
                                        ``cfg.max_quantity``
   11    THROTTLED                 8    The session's bucket holds no token
                                        (section 4.4)
   ===== ========================= ==== ======================================

The following table gives the field rules of BAD_FIELD. The target of a
mass cancel or kill is ``order_id[11:0]``.

.. table:: Field rules

   ============== ===========================================================
   Type           BAD_FIELD when
   ============== ===========================================================
   Add            quantity is 0, display exceeds quantity, tif is 3, market
                  with post-only, or tif IOC or FOK with display not 0
   Cancel         ``order_id[31:26]`` not 0
   Replace        ``order_id[31:26]`` not 0
   Mass cancel    scope session and target not the message's session, or
                  scope firm and target not the session's firm
   Control        action 3, set reference with scope set, or kill with
                  ``target[11:8]`` not PORT
   ============== ===========================================================

Timestamps and watermark
------------------------

A timestamp is valid when it is at least the watermark and at most
``tod`` + 2^30, where ``tod`` is the value in the accept cycle. The sum is
formed on 65 bits, so it cannot wrap. A message with a valid timestamp
takes it as ``key_ts`` and sets the watermark to it, whatever its verdict,
THROTTLED included. A message with an invalid timestamp takes the watermark
as ``key_ts`` and leaves the watermark alone. A rejected message with a
valid timestamp is therefore ordered as if it had been accepted, and
replays keep its order.

A heartbeat (type 5) with a valid timestamp sets the watermark to it. A
heartbeat with an invalid timestamp is dropped. Heartbeats pass the
pipeline in order with messages, never read a RAM and never enter the FIFO.

Sampling
--------

Values from outside the message are taken at fixed points, as the following
table shows.

.. table:: Sampling points

   ======================== ===================================================
   Value                    Taken in
   ======================== ===================================================
   ``tod``                  accept cycle
   ``cfg.max_quantity``     accept cycle
   Session flags and entry  decode cycle (accept cycle + 1), with the kills of
                            earlier messages forwarded
   Token state              decode cycle, with the new state of the three
                            messages ahead forwarded
   Watermark                check cycle, after every earlier beat
   ======================== ===================================================

Throttle
--------

A session whose ``interval`` is not zero is throttled by the token bucket
of the interface specification (section "Throttle"). With ``I`` = 16 ×
``interval``, ``L`` = 16 × ``depth`` and timestamp ``t``, the unit accepts
when ``L`` ≥ ``I`` and ``tat`` ≤ ``t`` + ``L`` − ``I``, which is the
specified rule for every ``tat``, and then writes ``max(tat, t) + I``. The
sum is kept in the 64-bit field, so a result beyond 2^64 − 1 wraps. A
message that fails an earlier check takes no token and leaves ``tat``
alone.

The operands are split over two stages so that no 64-bit sum follows a RAM
read or the forwarded state in one cycle. The check stage forms only the
low words of ``t + L − I`` and ``t + I`` and their carries, from the entry
RAM output, with the three terms of the limit reduced to two in one
carry-save step, and the upper word of ``t`` plus one and minus one. The
push stage compares ``tat`` with the limit in halves side by side and picks
the upper word of the limit (``t`` or ``t`` + 1) by its carry at the end.

A message does not select its new ``tat`` in the push stage. The
write-back stage holds three candidates, the state kept, the state spent
(``tat + I``) and the fresh state (``t + I``), together with the pick of
the message among them. The next message of the session checks each
candidate and adds ``I`` to the low word of each in its push cycle, and
the pick of the message ahead then selects one result of each kind. The
loop of back-to-back messages therefore runs from the pick register
through one select of check results to the next pick, and the 64-bit
selects and sums start and end at registers. The spent candidate keeps the
carry of its low-word sum pending, so its upper word is compared as it
stands and as one more, against the upper word of ``t``, ``t`` + 1 and
``t`` − 1. The write-back stage settles that carry before the token RAM,
the forwarding paths and the window read take the state. Every sum starts
from a settled state, so at most one carry is pending. The sums and
compares of the loop are written as prefix carry networks, because
synthesis builds written-out ``+`` and ``<`` there as ripple chains that
miss the clock.

Token state forwarding
----------------------

The token state of a message's session is read in the decode cycle and
written back one cycle after the FIFO write, so up to three older messages
of the same session can hold a newer state than the RAM. The write-back
stage holds the newest of them in each cycle. A message takes the state
from the write-back stage whenever its session matches there, in its
decode, check and push cycles in turn, and each match replaces the one
before, because each is newer. A message that matches in its decode cycle
reads no RAM, which also avoids a read and a write of one address in one
cycle. In the push cycle the bucket check runs on the state carried down
the pipeline and on each candidate of the write-back stage (section 4.4),
and the match only selects the result. Back-to-back messages of one session
at one per cycle therefore see each other's tokens.

A session table write carries its ``tat`` down the pipeline as an entry of
its own, in the decode slot that its grant leaves free, and writes the
token RAM from the write-back stage. Messages accepted after the write take
it as the newest forwarded state, and messages accepted before it are not
affected, so a write of ``tat`` takes effect in port order with the rest of
the entry.

Firm stamp
----------

``port_entry_t.firm`` and ``priv_firm`` come from the session entry when the
session is on this port and configured. They are 0 for a session of another
port, for an unconfigured session and for an injected kill. ``msg.late`` is
written as 0, and ``injected`` (bit 44 and ``port_entry_t.injected``) as 0
except for an injected kill.

Session Kill
============

In-band kill
------------

A control message with action 2 that is accepted with verdict 0 marks its
target killed. The flag is set at the end of the kill's write-back cycle
(accept cycle + 4). The three messages accepted after the kill read the
flags before that, so the kill is forwarded to them from the push and
write-back stages, and each of them that is of the target session gets
SESSION_KILLED, unless an earlier check fails first. Every later message of
the target on this port is therefore rejected with SESSION_KILLED, and every
message accepted before the kill keeps its own verdict. A kill rejected for
any reason, THROTTLED included, marks nothing.

A session table write is ordered between the beats accepted before and
after the cycle that precedes its acknowledge. A write of the kill's target
that lands while the kill is still in the pipeline comes later in port
order, so the kill gives up its mark and the written flags stand. The kill
still reaches the messages that were accepted before the write.

KILL_SESSION injection
----------------------

While ``cfg.kill_req[PORT]`` is high, the unit injects a kill into the beat
slot of the first cycle in which all of the following hold, and holds
TREADY low in that cycle:

* ``rst_n`` is high,
* the enable is not rising in this cycle,
* ``kill_ack`` is low (the request of the last injection is still shown in
  its acknowledge cycle),
* no table request has waited its limit,
* the FIFO holds fewer than 253 entries,
* the standby hold is clear.

The port enable is not among them, so a disabled port injects too.
``kill_ack`` is high for the one cycle after the injection. With FIFO room,
``kill_ack`` follows the rise of ``kill_req`` by at most 3 cycles. The
injected message has type 6, action 2, ``session`` and ``target`` equal to
``cfg.kill_session``, client ID 0, ``injected`` set and every other field 0.
It passes no check, reads no RAM and takes no token. In the check stage it
takes the watermark as its timestamp and ``key_ts`` and leaves the
watermark in place. It is queued with verdict 0 and marks its target killed
as an in-band kill does. The sequencer never flags it late.

Session Table
=============

Storage
-------

The configured, enabled and killed flags of the 256 sessions are flops,
cleared by reset. They are held in 16 rows of 16 sessions, and a row is
loaded only when a table write or a kill mark reaches one of its sessions,
so an idle row keeps its clock gated. The entry RAM and the token RAM are never cleared, so an
entry must be written before its configured flag is set, which the window
does in one access. A beat other than a heartbeat whose session is on this
port and configured reads both RAMs in the decode cycle, unless its token
state is forwarded. No other beat enables a RAM.

Window access
-------------

The window word is ``{session_flags_t, session_entry_t}`` (131 bits, flags
in bits 130:128). ``req`` is held until ``ack``. Traffic owns the RAMs. A
request is granted in the first cycle in which the decode stage holds no
message other than a heartbeat or a raise. The grant is decided by the
message type alone, so a message that reads no entry (another port's
session, or one not configured) also holds the request off, and the
session flag lookup stays off TREADY and the flag write enables. When a
request has waited 3 cycles without a grant, TREADY is held low for one
cycle, and no kill is injected, so that a free cycle follows. The grant
therefore comes at most 4 cycles after ``req`` rises. The following table
gives the rest.

.. table:: Window access timing

   ======= ============ ======================================================
   Access  ``ack``      Effect
   ======= ============ ======================================================
   Write   grant + 1    Flags and entry RAM written in the grant cycle,
                        ``tat`` carried down the pipeline and written in
                        grant + 3. Applies to every beat accepted in the
                        cycle before ``ack`` or later.
   Read    grant + 3    ``rdata`` valid in the ``ack`` cycle. It holds the
                        flags, entry and ``tat`` as they stand after every
                        beat accepted before the grant cycle, kills and
                        tokens included.
   ======= ============ ======================================================

``ack`` therefore comes at most 5 cycles after ``req`` rises for a write
and 7 for a read. The ``tat`` of a read is taken from the push stage of the
throttle in grant + 2, and ``rdata`` is registered in the port in that
cycle and held until the next read, so the register block sees only flops
on ``rdata``. A write from the register block during traffic takes
effect at no defined point in the message sequence. In-band control
messages are the replay-safe path.

Port Enable and Status
======================

A port is disabled by clearing its bit of ``cfg.port_enable``. TREADY drops
in the same cycle. Beats already accepted still pass the pipeline and are
queued, and the sequencer drains the FIFO as usual. ``port.active`` is
high while the port is enabled or holds any beat, so the disable takes
effect for ordering once the port is empty. A disabled and empty port
enables no RAM and loads no flop, except to inject a KILL_SESSION request
or to serve a table access.

When the enable rises, ``port.frontier_ts`` is taken in that cycle and sent
down the pipeline like a heartbeat that is always valid when it is not
below the watermark. The watermark is raised to it if it is higher, in
order with the beats ahead of it. On an empty port the raised watermark is
seen on the watermark output 4 cycles after the enable rises. When a
standby record holds the beat slot in the cycle of the rise, the raise
waits one cycle.

The watermark output (``port.watermark``) follows the internal watermark
one cycle late while the FIFO is empty, and holds its value while the FIFO
holds an entry. It therefore never exceeds the ``key_ts`` of a queued
message that the sequencer has not yet taken, including one still inside
the FIFO between its write and its appearance at the head. While the FIFO
holds entries the head covers the port, and the output catches up in the
cycle after the FIFO empties.

``idle`` is high when the decode, check and push stages are empty, the
FIFO is empty, and no standby record or failover raise waits for the beat
slot.

Standby and Session Replay
==========================

Standby hold
------------

While ``mirror.standby`` is high TREADY is low, and no KILL_SESSION request
is injected. A registered hold keeps both off for one more cycle after
standby ends and until the failover raise has used its beat slot, so no
beat passes the raise. The register block refuses a KILL_SESSION write
while MODE is STANDBY, because the injected kill would exist only on the
standby. Table window accesses are served as usual.

Record replay
-------------

The mirror unit pulses ``mirror.replay_valid`` in the cycle in which a
standby record is taken by the journal and the router, with the record's
port and its ``port_entry_t`` (``key_ts``, ``injected``, firm fields and the
journaled message). Records come at most every second cycle. The unit of
that port registers the record and sends it down its own pipeline in the
next cycle, in the beat slot that a beat would use. The record never enters
the FIFO and moves no counter strobe. The following table gives what it
changes.

.. table:: Replay of one standby record

   ================ ===========================================================
   State            Update
   ================ ===========================================================
   Watermark        ``max(watermark, key_ts)``, in the check stage
   Token state      For a record that is not injected, has verdict RSN_NONE
                    and is of a configured session of this port with
                    ``interval`` not 0: ``tat = max(tat, t) + 16 ×
                    interval`` with ``t = key_ts``. The bucket is not
                    checked, because the primary already took the token.
                    Any other record leaves ``tat`` alone
   Killed flag      A kill with verdict RSN_NONE, in-band (control, action
                    2) or injected, whose target is on this port marks its
                    target killed through the kill path of section 5.1
   Anything else    Unchanged. A rejected or injected record reads no RAM
   ================ ===========================================================

A record that took a token was accepted on the primary with a valid
timestamp, so its ``key_ts`` equals its message timestamp, and the update
is exactly the one the primary's throttle made. The record reads the
session entry and token state once and writes the token state once, through
the same table arbitration, forwarding and write-back as a beat, so a table
window access and the records of one session keep their port order. A
record whose verdict is THROTTLED or any earlier reject took no token on the
primary and changes nothing here.

Failover raise
--------------

``mirror.failover`` pulses in the cycle in which a failover write is taken.
The port then sends the release frontier down the pipeline as a raise,
``watermark = max(watermark, frontier_ts)``, once a record still waiting for
the slot has passed. The standby hold ends the cycle after the raise has
taken the slot.

Limits
------

The replay repeats the record stream, not the port's input. Two
consequences follow:

* Heartbeats and enable raises on the primary after a port's last record
  are not records. After failover the standby's watermark is therefore
  covered only up to the frontier, and a message timestamped between the
  frontier and the primary's last watermark can still be accepted.
* A primary's table write of a kill's target in the kill's write-back
  cycle cancels the kill mark there (section 5.1). The record still shows
  an accepted kill, so the standby marks the target killed.

Reset
=====

``rst_n`` clears the pipeline, the FIFO, both watermarks, the session flags,
the kill handshake and the table handshake. While ``rst_n`` is low TREADY is
low and no RAM is enabled. A table request cut by reset may or may not have
written the RAMs, and its flags are cleared in any case. Session entries
survive reset but are unusable until the session is written again, because
every configured flag is clear. A KILL_SESSION request present in the first
cycle after reset is injected in that cycle, or in the next when the port
is enabled, because the enable rises in the first cycle.

Implementation
==============

The unit was synthesized by ``make synth`` on the release tree, at full
size, with the port budgets of ``syn/hsm_unit.sdc`` and the 1,667 ps
clock. The following table gives one instance. The slack before repair
takes wires by fan-out alone, and the estimate is the synthesis estimate of
the layout.

.. table:: Synthesis of hsm_ingress, slow corner, 600 MHz

   ================================== =====================================
   Figure                             Value
   ================================== =====================================
   Worst slack before repair          0 ps at the enable latch of
                                      ``u_control_gate``, which borrows
                                      time, and +47 ps at a flop (session
                                      RAM read to ``push_limit_low`` of the
                                      throttle)
   Slack, layout estimate             +55 ps
   Total negative slack               0
   Cells                              10,923
   Flops                              2,529
   Area                               6,078 µm²
   Macros                             2 × 256 × 32 RAM, 14 × 128 × 64
                                      register file (12 for the FIFO)
   ================================== =====================================

Synthesis holds ``hsm_clock_gate`` as its latch model in this run. The
enables of the control and throttle valid gates arrive after the latch
opens, so the report gives those latches a slack of 0 with the time
borrowed from the low phase of the clock. Before the last round of RTL
changes, which added the gates on flag groups, the worst slack was +63 ps,
from the check-stage timestamp to the FIFO entry.

Synthesis is timing driven and trades the spare time of a path that meets
the clock for area, so small changes elsewhere in the unit move the worst
paths by tens of picoseconds. The path from the ``pop`` input into the RAM
count of ``hsm_fifo_ram`` moved by well over 100 ps in trial syntheses that
differed in the throttle alone, and is the one to watch. An earlier form of
the throttle, which selected the new state in the push stage and fed it
straight back, missed by 21 ps before repair in its 64-bit compare, sum and
select, and the one-lane build of ``make pnr`` missed by 102 ps there.

The unit budgets split the paths that leave the unit, so they were also
checked in ``make pnr-synth`` (one
lane, ``syn/hsm.sdc``).
There the worst path into the session window registers of the register
block (``sess_data_q``) ran from the pick of the throttle through the
settling sum and the read data, and met the clock by only 29 ps before
repair. The read data is therefore registered in the port (section 6.2),
and that path now starts at the APB address with 498 ps to spare. The same
build missed by 63 ps from the decode stage through the session flag
lookup, the grant and the flag write enables, which the grant rule of
section 6.2 removes, and then by 10 ps from the pick to the kill target,
whose enable now leaves out the verdict. After the three changes the worst
ingress path there, from the pick to the kill mark, meets with 17 ps to
spare before repair. The README gives the figures of the whole build.

Verification
============

The unit testbench (``dv/unit/ingress``) is class-based and self-checking.
Its reference model applies the checks, the token bucket of the interface
specification in wide signed arithmetic, the kill marks, the injected kills
and the window write rule of this document in acceptance order, and
predicts every FIFO entry. The testbench compares each entry taken from the
FIFO head with the model field by field. It also checks the watermark
output against the model, the latency figures of section 3.1, line rate,
the window read data against the model as it stood at the read point, the
window and kill acknowledge bounds, TREADY in reset and while disabled, the
counter strobes against the entries taken from the FIFO, and the RAM access
counts (one entry RAM read per configured message, one token RAM write per
token taken or table write). Concurrent assertions in ``hsm_ingress_chk``
cover the handshake, watermark monotonicity, ``key_ts`` order at FIFO
entry, the invariants of an accepted message and of an injected kill, the
RAM owner, the table handshake and the kill handshake. For the standby
they hold TREADY low and no KILL_SESSION request in standby, records only
in standby and never in consecutive cycles, no beat or kill in a record's
slot, no FIFO write or counter strobe for a record, the watermark at or
above a record's key, and a failover raise within two cycles of the pulse
with the watermark at or above the frontier after it.

In the replay tests the port is a standby after the tables are loaded. A
copy of the reference model plays the primary: it takes generated messages
and KILL_SESSION requests and hands its queued entries to the port as
records, mixed with records of other ports, among them accepted and
injected kills of this port's sessions. The run fails unless injected kills
and records ordered by the watermark occur. After the last record every
session entry and flag is read back through the window and compared, with
the watermark, against the primary's model. The failover then raises the
watermark to a frontier, and traffic continues on the port against the
model.

A second testbench (``tb_throttle``) drives the throttle alone, one
message, table write or table read per cycle over three sessions, three in
four of them in the session of the one before. Its model applies the
bucket rule in wide signed arithmetic in issue order and checks the
THROTTLED flag of every message and the data of every table read. Intervals
reach 16 ms and buckets 300 tokens, and states and timestamps are placed
just below a boundary of the low word, so that carries into the upper word
meet every compare of the loop. Near the first boundary the timestamps fall
back below it again and again, which the rule allows, and near the top of
the range states and timestamps wrap to zero. It fails if no token is
taken or refused, no carry occurs or no table read is checked. With
``+force`` a share of the takes are forced, as a standby record's take is,
and the run fails unless one of them overdraws the bucket.

The following table lists the tests. All of them passed in this release.

.. table:: Ingress unit tests

   =============================== ==== ============================================
   Test                            Seed Stimulus
   =============================== ==== ============================================
   ingress_random_1                1    Mixed traffic, every verdict required
   ingress_random_2                2    Mixed traffic, every verdict required
   ingress_random_wrap32           11   Time of day crossing 2^32 ns
   ingress_reset                   3    Five resets, port toggling, table traffic
   ingress_reset_sparse            12   Eight resets under light traffic
   ingress_enable                  8    Frequent disable and re-enable
   ingress_line_rate               4    One beat per cycle, exact future limit
   ingress_line_rate_carry         9    Future limit past 2^64 ns
   ingress_csr_race                5    Line rate with table requests
   ingress_csr_heavy               10   Table requests in 30% of cycles
   ingress_latency                 6    Sparse beats, latency measured
   ingress_fifo_full               13   Rare pops, FIFO full
   ingress_heartbeats              7    Heartbeats only, no RAM access
   ingress_throttle_edges          21   Timestamps one ns either side of the last
                                        token; full bucket, jump past the depth,
                                        last token, one ns short and a bucket
                                        shallower than one token all required
   ingress_throttle_burst          22   One session at line rate, every session
                                        throttled
   ingress_throttle_pair           23   Two sessions interleaved at line rate
   ingress_throttle_rand_1         31   Random gaps, four sessions
   ingress_throttle_rand_2         32   Short gaps, six sessions
   ingress_throttle_rand_3         33   Long gaps, time of day near 2^64 ns
   ingress_throttle_wrap32         34   One session at line rate, every session
                                        throttled, time of day crossing 2^32 ns
   ingress_throttle_wrap32_edges   35   As ingress_throttle_edges, time of day
                                        crossing 2^32 ns
   ingress_throttle_loop           61   ``tb_throttle``, 200,000 operations near
                                        a random boundary of the low word
   ingress_throttle_loop_top       62   ``tb_throttle``, near 2^64 ns, with wraps
   ingress_throttle_loop_first     63   ``tb_throttle``, timestamps held below
                                        2^32 ns
   ingress_throttle_loop_force     64   As ingress_throttle_loop, 15% of takes
                                        forced
   ingress_throttle_loop_force_top 65   As ingress_throttle_loop_top, 15% of
                                        takes forced
   ingress_window_tat              24   Table writes of ``tat`` in 25% of cycles
                                        at line rate
   ingress_kill_inband             41   Frequent kills of busy sessions while
                                        their orders wait in the FIFO; kills of
                                        idle sessions, of another port and
                                        without privilege required
   ingress_kill_line_rate          42   Kills at line rate, two sessions
   ingress_kill_window_race        51   Kills of one session at line rate against
                                        table writes of it in 40% of cycles
   ingress_apb_kill                43   KILL_SESSION under traffic and while the
                                        port is disabled
   ingress_apb_kill_burst          44   KILL_SESSION at line rate
   ingress_apb_kill_reset          45   KILL_SESSION in the first cycle after each
                                        of six resets
   ingress_replay_throttle         71   3,000 records, six throttled sessions,
                                        injected kills, failover raise above the
                                        watermark
   ingress_replay_kill             72   3,000 records, frequent kills, injected
                                        kills
   ingress_replay_full_rate        73   4,000 records, one every second cycle,
                                        20% of them for other ports, table
                                        reads in 20% of cycles
   ingress_replay_wrap32           74   As ingress_replay_throttle, time of day
                                        crossing 2^32 ns
   ingress_replay_own_writes       75   Table writes on the standby between
                                        records, failover raise
   =============================== ==== ============================================
