===========================================
Hongshui-ME Matching Engine: Interface
===========================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Hongshui-ME merges 16 timestamped order-entry ports into one global
sequence, journals that sequence to a ring in DRAM, matches up to 1,024
instruments on up to four lanes in price-time priority, and publishes
execution reports and market data. Everything after the sequencer is a
function of the sequenced stream, the tables and the register settings, so
the report, market-data and journal streams are bit-identical on every
replay of the same stream. Two engines can run as a hot-standby pair joined
by their mirror ports (section "Hot-Standby Mirror").

The engine runs on one clock (``clk``, 600 MHz) with one synchronous,
active-low reset (``rst_n``). The size is set by three parameters of
``hsm_top``.

.. table:: Size parameters

   ==================== ========= ============== ==================================
   Parameter            Full size Reduced size   Meaning
   ==================== ========= ============== ==================================
   ``NUM_LANES``        4         1              Matching lanes
   ``LANE_INSTRUMENTS`` 256       64             Instruments per lane
   ``LANE_SLOTS``       32,768    4,096          Resting-order slots per lane
   ==================== ========= ============== ==================================

The following sizes are fixed: 16 ports, 256 sessions per port (4,096 in
all), 4,096 firms, 1,024 instrument table entries, 256 price levels per
side of an instrument, quantities up to 65,535, and a hold window of 0 to
8,191 ns.

Ports
=====

All ports are synchronous to the rising edge of ``clk``. The following table
lists them.

.. table:: Ports of hsm_top

   ======================= ===== ========= =========================================
   Port                    Dir   Width     Description
   ======================= ===== ========= =========================================
   ``clk``                 in    1         Clock, 600 MHz
   ``rst_n``               in    1         Synchronous reset, active low
   ``tod``                 in    64        Time of day in ns, never decreasing
   ``in_tdata[p]``         in    16 x 256  Order entry port ``p``, one message a beat
   ``in_tvalid[p]``        in    16
   ``in_tready[p]``        out   16
   ``in_tlast[p]``         in    16        Ignored
   ``rpt_tdata``           out   256       Execution reports, one report a beat
   ``rpt_tvalid``          out   1
   ``rpt_tready``          in    1
   ``rpt_tlast``           out   1         Always 1
   ``md_tdata``            out   256       Market data, one update a beat
   ``md_tvalid``           out   1
   ``md_tready``           in    1
   ``md_tlast``            out   1         Always 1
   ``jrn_aw*``             out   ..        AXI4 write address: id 4, addr 48, len 8,
                                           size 3, burst 2, lock 1, cache 4, prot 3,
                                           qos 4, valid; ``jrn_awready`` in
   ``jrn_w*``              out   ..        AXI4 write data: data 256, strb 32, last,
                                           valid; ``jrn_wready`` in
   ``jrn_b*``              in    ..        AXI4 write response: id 4, resp 2, valid;
                                           ``jrn_bready`` out
   ``apb_p*``              ..    ..        APB4 completer: paddr 12, pprot 3, psel,
                                           penable, pwrite, pwdata 32, pstrb 4 in;
                                           pready, prdata 32, pslverr out
   ``mir_out_tdata``       out   256       Mirror out, one record, boundary or
                                           digest a beat
   ``mir_out_tuser``       out   83        Beat kind and record sideband
   ``mir_out_tvalid``      out   1
   ``mir_out_tready``      in    1
   ``mir_out_tlast``       out   1         Always 1
   ``mir_out_published``   out   128       Beats published: [63:0] execution
                                           reports, [127:64] market data
   ``mir_in_tdata``        in    256       Mirror in, same format as mirror out
   ``mir_in_tuser``        in    83
   ``mir_in_tvalid``       in    1
   ``mir_in_tready``       out   1
   ``mir_in_tlast``        in    1         Ignored
   ``mir_in_published``    in    128       The peer's ``mir_out_published``, with
                                           any delay, each value moved whole
   ======================= ===== ========= =========================================

The streams follow AXI4-Stream and AXI4 handshake rules. A source holds its
valid signal and data stable until the transfer. While its valid is low, an
output keeps the data of its last transfer, after a mirror detach too:
``rpt_tdata`` and ``rpt_tlast``, ``md_tdata`` and ``md_tlast``,
``mir_out_tdata``, ``mir_out_tuser`` and ``mir_out_tlast``, and the address and data fields of the journal AW and W
channels. ``apb_prdata`` keeps the data of the last read
between reads. Before the first transfer after reset these outputs are
undefined. An output channel closed by ACTIVITY with a beat waiting shows
that beat with its valid low. ``tod`` must never decrease and is sampled every cycle.

The journal port issues only write transactions, with ``awid`` 0,
``awburst`` INCR, ``awsize`` 32 bytes, ``awcache`` 0011, ``awprot`` 000,
``awlock`` 0, ``awqos`` 0 and every ``wstrb`` bit set. Responses arrive in
order because every burst uses one ID.

Message Format
==============

Every ingress beat holds one 256-bit message. All types share one field
map, and a field that a type does not use is ignored. The following table
gives the fields.

.. table:: Ingress message fields

   =============== ========= ======= ===============================================
   Field           Bits      Width   Use
   =============== ========= ======= ===============================================
   type            3:0       4       1 add, 2 cancel, 3 replace, 4 mass cancel,
                                     5 heartbeat, 6 control, other values unknown
   session         15:4      12      Sender's session, port x 256 + local index
   verdict         20:16     5       Written by the engine for the journal
   late            21        1       Written by the engine for the journal
   instrument      31:22     10      Add, cancel, replace, control
   side            32        1       0 buy, 1 sell (add)
   market          33        1       1 market order (add)
   tif             35:34     2       0 rest, 1 IOC, 2 FOK, 3 invalid (add)
   post_only       36        1       Add, replace
   stp             38:37     2       0 none, 1 cancel aggressor, 2 cancel resting,
                                     3 cancel both (add, replace)
   scope           39        1       Mass cancel: 0 session, 1 firm. Control:
                                     1 all instruments
   action          41:40     2       Control: 0 set phase, 1 set reference price,
                                     2 kill session, 3 invalid
   phase           43:42     2       Control: new phase
   injected        44        1       Written by the engine for the journal: 1 for
                                     a kill injected by KILL_SESSION
   reserved        47:45     3       Ignored
   display         63:48     16      Iceberg peak, 0 for a plain order (add)
   timestamp       127:64    64      Receive timestamp in ns
   price           159:128   32      Signed ticks: add limit price, replace new
                                     price, control reference price
   quantity        175:160   16      Add quantity, replace new open quantity
   order_id        207:176   32      Cancel, replace. Bits 25:0 hold the order ID
                                     and bits 31:26 must be zero
   target          187:176   12      Mass cancel and kill target (session or
                                     firm), the low bits of order_id
   client_id       255:208   48      Client order ID, returned in reports
   =============== ========= ======= ===============================================

Bits ``verdict``, ``late`` and ``injected`` are ignored on input. In the
journal record they hold the ingress verdict (reason code, 0 when
accepted), the late flag and the injection flag.

Order ID
--------

The engine assigns a 26-bit order ID to every add that is acknowledged. The
following table gives its fields.

.. table:: Order ID fields

   ========== ======= ======================================================
   Field      Bits    Meaning
   ========== ======= ======================================================
   gen        7:0     Generation of the slot
   slot       22:8    Slot in the lane's order store
   lane       24:23   Lane
   transient  25      Set for IOC and FOK orders, which hold no slot
   ========== ======= ======================================================

A resting-capable order (time in force rest) gets ``{0, lane, slot, gen}``.
An IOC or FOK order gets a transient ID ``{1, lane, count}``, where
``count`` is the 23-bit number of transient IDs that the lane has issued
since reset, modulo 2^23 (bits 22:8 of the ID take ``count[22:8]`` and bits
7:0 take ``count[7:0]``). A transient ID never matches a cancel or replace.

Slots are allocated in command order. A lane first hands out slots that
have never been used, in ascending order from slot 0 with generation 0. Once
all ``LANE_SLOTS`` have been used, it takes the slot at the head of its free
queue. A slot enters the tail of the free queue, with its generation plus
one modulo 256, when its order leaves the book. Orders leave in the order of
their events, and an add's own slot, when the add did not rest, is freed
last in its message. A slot is therefore reused only after every other free
slot.

Reason Codes
============

A rejected message is never dropped. It is sequenced, journaled with its
reason in ``verdict``, and answered with a reject report. The following
table lists the reject reasons and the stage that finds each.

.. table:: Reject reasons

   ==== ========================= ======== ======================================
   Code Name                      Stage    Condition
   ==== ========================= ======== ======================================
   1    UNKNOWN_TYPE              ingress  Type not 1 to 6
   2    WRONG_PORT                ingress  Session not served by this port
   3    SESSION_UNCONFIGURED      ingress  Session not configured
   4    SESSION_DISABLED          ingress  Session not enabled
   5    SESSION_KILLED            ingress  Session killed
   6    NO_PRIVILEGE              ingress  Control without the control privilege,
                                           or mass cancel by firm without the
                                           firm privilege
   7    BAD_FIELD                 ingress  See the field rules below
   8    THROTTLED                 ingress  Token bucket empty
   9    TS_BEHIND                 ingress  Timestamp below the port watermark
   10   TS_AHEAD                  ingress  Timestamp more than 2^30 ns ahead of
                                           ``tod``
   11   QTY_LIMIT                 ingress  Add or replace quantity above
                                           MAX_QUANTITY
   12   UNKNOWN_INSTRUMENT        router   Instrument not configured
   13   OUT_OF_BAND               router   Price outside the instrument's band
   14   PHASE                     router   Not accepted in the current phase
   15   LANE_DISABLED             router   Instrument on a disabled lane
   16   INSTRUMENT_MISMATCH       router,  Replace names an instrument on another
                                  lane     lane, or another instrument than the
                                           order's own
   17   UNKNOWN_ORDER             lane,    Stale or unknown order ID
                                  router
   18   NOT_OWNER                 lane     Cancel or replace by another session
                                           without the firm privilege
   19   NO_FREE_SLOT              lane     Order store full
   20   POST_ONLY                 lane     Post-only order would take liquidity
   ==== ========================= ======== ======================================

A report that announces a cancelled order carries a cancel reason in the
same field. The following table lists them.

.. table:: Cancel reasons

   ==== ================ ===================================================
   Code Name             Cause
   ==== ================ ===================================================
   1    REQUESTED        Cancel, or replace with new quantity 0
   2    IOC              Unfilled remainder of an IOC order
   3    FOK              FOK order that could not be filled in full
   4    STP_AGGRESSOR    Self-trade prevention cancelled the incoming order
   5    STP_RESTING      Self-trade prevention cancelled the resting order
   6    MASS             Mass cancel
   7    KILL             Session kill
   ==== ================ ===================================================

Ingress
=======

Checks
------

Each port checks its messages in the order below. The first check that
fails gives the reject reason.

#. Type is 1 to 6, else UNKNOWN_TYPE. A heartbeat (type 5) skips the rest.
#. ``session[11:8]`` equals the port number, else WRONG_PORT.
#. The session is configured, else SESSION_UNCONFIGURED.
#. The session is not killed, else SESSION_KILLED.
#. The session is enabled, else SESSION_DISABLED.
#. The timestamp is not below the port watermark, else TS_BEHIND.
#. The timestamp is at most ``tod`` + 2^30, else TS_AHEAD.
#. The fields are valid, else BAD_FIELD.
#. The session holds the needed privilege, else NO_PRIVILEGE.
#. The add or replace quantity is at most MAX_QUANTITY, else QTY_LIMIT.
#. The session's token bucket holds a token, else THROTTLED.

The following field rules give BAD_FIELD.

.. table:: Field rules

   ============== ===========================================================
   Type           BAD_FIELD when
   ============== ===========================================================
   Add            quantity is 0, display exceeds quantity, tif is 3, market
                  with post-only, or IOC or FOK with a display quantity
   Cancel         order_id bits 31:26 are not zero
   Replace        order_id bits 31:26 are not zero
   Mass cancel    scope session and target is not the sender's session, or
                  scope firm and target is not the sender's firm
   Control        action 3, set reference with scope set, or a kill whose
                  target session is served by another port
   ============== ===========================================================

A message that passes every check is accepted with verdict 0. Each queued
message carries the firm and the firm privilege of its session (firm 0 for
an unconfigured session).

Watermark and ordering timestamp
--------------------------------

Each port keeps a watermark, the highest timestamp that has entered its
queue. A timestamp is valid when it is at least the watermark and at most
``tod`` + 2^30. The ordering timestamp of a queued message is its own
timestamp when that is valid and the watermark otherwise. The watermark is
then set to the ordering timestamp, so it advances with every valid
timestamp, accepted or rejected, and never decreases. A rejected message
with a valid timestamp is therefore ordered exactly as if it had been
accepted.

Heartbeats are never queued or sequenced and produce no output. A
heartbeat with a valid timestamp advances the watermark, and one with an
invalid timestamp is dropped.

Throttle
--------

A session whose ``interval`` field is not zero is throttled by a token
bucket. The bucket is kept as a time rather than a count. Let
``I = 16 x interval`` and ``L = 16 x depth`` in nanoseconds, and let ``tat``
be the session's throttle state, the timestamp at which its bucket is full
again. A message with timestamp ``t`` that reaches the throttle check holds
a token when

``max(tat - t, 0) + I <= L``

with every quantity taken exactly, as a signed value of at least 66 bits.
The message is then accepted and ``tat`` becomes ``max(tat, t) + I``,
kept modulo 2^64 in its 64-bit field. Otherwise it is rejected with
THROTTLED and ``tat`` keeps its value. A message rejected by an earlier
check neither takes a token nor changes ``tat``, and heartbeats never
reach the check.

In token terms, the bucket holds ``(L - max(tat - t, 0)) / I`` tokens at
time ``t``: it refills at one token per ``I`` nanoseconds of message
time, never of arrival time, and holds at most ``L / I`` tokens. Software
sets ``depth = burst x interval`` for a bucket of ``burst`` tokens. The
count is a fixed-point value whose unit is ``1 / I`` token, so a bucket
with exactly one token left (``L - (tat - t) = I``) accepts the message,
and a timestamp more than ``L`` past ``tat`` finds the bucket full. The
timestamps of one session that reach the check never decrease, because a
timestamp below the port watermark is rejected earlier. Software may write
``tat`` through the session window. A write during traffic takes effect at
no defined message, as any session write does.

Session kill
------------

A kill is a control message with action 2 from a session that holds the
control privilege. Its ``target`` must be a session of the sender's own
port, else BAD_FIELD, and a session may kill itself. When the port accepts
a kill it sets the target's killed flag in port order, so every later
message of the target on that port is rejected with SESSION_KILLED, while
every message of the target accepted before the kill is sequenced before
it. The kill is acknowledged with a control report and then cancels every
resting order of the target on every enabled lane with reason KILL, one
cancel report and one level update per order, lane by lane in ascending
lane order and within a lane in ascending slot order. Software clears the
killed flag through SESS_FLAGS, after which the session's messages are
accepted again.

A KILL_SESSION write makes the target's port inject the same kill into its
queue, taking the place of an input beat. The injected message has type 6,
action 2, ``session`` and ``target`` equal to the target session, client
ID 0, ``injected`` set, and the port watermark at injection as its
timestamp and ordering timestamp, so the watermark does not move and no
valid message of another session is rejected because of it. It passes no
check and is always accepted, also for an unconfigured, disabled or killed
session, it sets the killed flag as an in-band kill does, and it is never
late. The port injects within a few cycles of the write, between two input
beats, also while the port is disabled. Only one KILL_SESSION write may be
pending. A second write before the port has injected the first completes
with PSLVERR and no effect. A KILL_SESSION write while MIRROR_CTRL.MODE is
STANDBY also completes with PSLVERR and no effect, because the injected
kill would exist only on the standby.

Port enable
-----------

A port is enabled by its bit in PORT_ENABLE. A disabled port holds
``in_tready`` low. The disable takes effect for ordering once the port's
queue is empty, so queued messages are still released in order. When a port
is enabled again, its watermark is raised to the timestamp of the release
frontier (defined below) if that is higher.

Each port queues up to 256 messages. ``in_tready`` is low while the queue
is full, while the port is disabled, in the cycle its enable rises, while
MIRROR_CTRL.MODE is STANDBY and during reset. It also drops for one cycle
when a session-table access through the registers has waited three cycles
for the table RAM. Otherwise a port accepts one beat per cycle.

Sequencing
==========

Key and release rule
--------------------

The key of a queued message is its 64-bit ordering timestamp followed by
the port's rotating priority ``(port - timestamp[3:0]) mod 16``. A smaller
key is older. Keys are compared exactly on all bits, so ports silent for any
length of time are ordered correctly.

The horizon of an enabled port with an empty queue is the key
``{watermark, (port - watermark[3:0]) mod 16}``. No later message of that
port can have a smaller key. A port whose queue holds a message is
represented by that message, and a disabled port with an empty queue does
not take part.

The oldest queued message W is released when either rule holds:

* ``tod`` minus W's ordering timestamp is at least HOLD_WINDOW, or
* W's key is below the horizon of every other enabled port with an empty
  queue.

Nothing is released while CTRL.RUN is low, or while the journal or the
router cannot take the message. In PRIMARY a release also waits for room
in the mirror queues, and in STANDBY the sequencer releases nothing
(section "Hot-Standby Mirror"). Under load one message is released every two
cycles.

The release rule and the order of outputs were model-checked at two ports
with every queue one or two entries deep (``make model``), with no error
found. The pipeline choices that the models fixed, such as the five cycles
for which a port that has just become empty or enabled holds back horizon
releases, are given in the sequencer and output merger specifications.

Sequence numbers and late messages
----------------------------------

Each released message takes the next 64-bit sequence number. The counter
is loaded from SEQ_BASE when SEQ_BASE_HI is written while the engine is
stopped, and counts up by one per release, or on a standby by one per
record taken from mirror in. SEQ_BASE may be any 64-bit value, and the
number wraps from 2^64 - 1 to 0. A later load while stopped may set a
lower number.

The release frontier is the largest key released so far. A released
message whose key is below the frontier is late. A late message is
processed normally, and its late flag is set in its journal record and in
every report and update that it causes. A message that enters its port no
later than HOLD_WINDOW after its timestamp, less the fixed ingress latency
given in the ingress unit specification, is never late. An injected kill
is never flagged late.

Journal
=======

Every sequenced message is written to the journal as one 32-byte record,
the message with ``verdict`` and ``late`` filled in. Record n, counted from
0 after reset, is written at byte address

   JRN_BASE + (n mod (2^JRN_PAGES_LOG2 x 128)) x 32

The ring holds 2^JRN_PAGES_LOG2 pages of 4 KiB (128 records). While
SEQ_BASE is loaded only before the first message, a record's sequence
number is SEQ_BASE plus its index n, modulo 2^64.

Records are written in bursts of up to 16 beats that never cross a
16-record aligned group, so no burst crosses a page. A burst normally
covers one whole group. When no message has arrived for JRN_IDLE_FLUSH
cycles, the records of a partly filled group are written, and the next
burst continues from the next record to the end of that group. Up to eight
bursts are outstanding.

The writer never overwrites a record that software has not released. It
does not issue a burst covering record n while n is at least JRN_CONSUMER
plus the ring size in records. It stalls instead, and so does the
sequencer. No record is ever dropped. Software must never decrease
JRN_CONSUMER. JRN_BASE and JRN_PAGES_LOG2 are taken only while the journal
holds no record, so they must be set before traffic starts.

An error response (SLVERR or DECERR) stops the writer and sets the sticky
JRN_STATUS.ERROR bit. Every burst that received an error keeps its data and
is counted in JRN_STATUS.FAILED. Writing 1 to JRN_RETRY reissues all failed
bursts in order, and the error clears when every retried burst has
completed with OKAY. A burst that fails again is marked again and needs
another write to JRN_RETRY. JRN_COMMIT gives the number of records covered by the
unbroken run of OKAY bursts from record 0.

Router
======

Instrument table
----------------

Each of the 1,024 instrument entries holds a lane, a lane-local index, a
band base price, a reference price, a phase, a configured flag, a kind and
two links. The band of an instrument is ``base`` to ``base + 255`` ticks,
and the level of a price is ``price - base``. The base must be at most
2^31 - 256, so that the price of every level fits the signed 32-bit price
field. Lane, local index and base may be written only while the engine is
stopped. The lane and local index of an instrument may change only while it
has no resting order, and no two configured instruments may share a lane
and local index. The block refuses a write of lane, local index or base
while the engine is not stopped (RUNNING) and checks none of the other
rules. The phase and reference price change in-band by control messages,
between two messages in sequence order.

An entry of kind 0 is an outright and an entry of kind 1 a spread. A
configured spread names its front leg in link 0 and its back leg in link 1.
An outright names in its links the spreads of which it is a leg, and these
links are kept by the engine. A spread and its two legs form a relation,
which software sets up and removes through the instrument window under the
rules of the Registers section.

Phases
------

The phases are CLOSED (0), PREOPEN (1), OPEN (2) and HALTED (3). The
following table gives what each phase accepts.

.. table:: Phase rules

   ======================== ========================== ============ ============== ==================
   Phase                    Add                        Cancel, mass Replace        Matching
                                                       cancel
   ======================== ========================== ============ ============== ==================
   CLOSED                   rejected                   accepted     rejected       none
   PREOPEN, HALTED          limit and market with tif  accepted     accepted,      none, the book
                            rest; IOC, FOK and                      no matching    may cross
                            post-only rejected
   OPEN                     all                        accepted     accepted       continuous
   ======================== ========================== ============ ============== ==================

A phase that is not accepted gives PHASE.

Checks and routing
------------------

A message rejected at ingress goes straight to a reject report. Other
messages are checked as follows, and the first failing check gives the
reason.

.. table:: Router checks

   ============== ================================================================
   Type           Checks in order
   ============== ================================================================
   Add            instrument configured (UNKNOWN_INSTRUMENT), its lane present
                  and enabled (LANE_DISABLED), phase (PHASE), level in 0 to 255
                  (OUT_OF_BAND). A market order takes level 255 for a buy and 0
                  for a sell and needs no band check.
   Cancel         no table read. The order ID's lane must be present and enabled
                  (UNKNOWN_ORDER).
   Replace        instrument configured (UNKNOWN_INSTRUMENT), its lane present and
                  enabled (LANE_DISABLED), its lane equal to the order ID's lane
                  (INSTRUMENT_MISMATCH), phase (PHASE), new level in 0 to 255
                  (OUT_OF_BAND)
   Mass cancel    none. Sent to every enabled lane.
   Control        set phase or reference of one instrument: instrument configured
                  (UNKNOWN_INSTRUMENT), its lane present and enabled
                  (LANE_DISABLED). Kill and all-instrument changes: none.
   ============== ================================================================

Control messages
----------------

A set-phase control message for one instrument acknowledges with a
control report and publishes a phase update. Each enabled lane sees the
change as a barrier in sequence order. When an instrument enters OPEN from
another phase, its lane runs the uncross of that instrument first (see
the Auction section). An all-instruments change applies to every
configured instrument whose lane is present and enabled, in ascending
instrument order, and publishes one phase update per instrument whose
phase changes. An instrument on a disabled lane keeps its phase, because
its lane could not run the uncross that a change to OPEN needs. A set-reference message
acknowledges and publishes a reference update. A kill acknowledges with a
control report and then cancels every resting order of the target session
with reason KILL.

A mass cancel acknowledges with a mass-cancel report and then cancels every
resting order of the target session or firm with reason MASS, lane by lane
in ascending lane order and within a lane in ascending slot order. A lane
takes no other command while it scans. The scan takes at most
17 x LANE_SLOTS / 64 + 2 cycles, during which nothing is output when no
order matches, plus about 4.5 cycles per cancelled order. A kill of 32,768
orders therefore holds its lane for about 156,000 cycles (``lane_full_mass``).

Matching
========

Adds
----

A limit order crosses in OPEN when its price reaches the best opposite
price. It fills against resting orders in price-time priority at each
resting order's price. A market order behaves as a limit order at its band
edge with its own time in force, so a market order with tif rest may rest
there. An IOC remainder is cancelled with reason IOC. Any other remainder
rests at the tail of its level. A post-only order whose price reaches the
best opposite price in OPEN is rejected with POST_ONLY and never
acknowledged. In PREOPEN and HALTED an add rests without matching. A
rejected add takes no slot and no transient ID.

An FOK order is checked before any fill and is never partly filled. The
check sums, over the opposite levels up to its limit in price-time order,
the quantity it could take. With STP none every order counts in full. With
cancel-resting, orders of the same firm are skipped and every other order
counts in full. With cancel-aggressor and cancel-both, the sum stops at the
first order of the same firm. Every level passed completely counts in full,
and on the level of that order only the displayed quantity of the orders
ahead of it counts, because an iceberg refreshed on that level moves behind
it. When the sum covers the quantity, the FOK fills. Otherwise it is
cancelled with reason FOK and no fill.

Self-trade prevention compares firms. When an incoming order meets a
resting order of its own firm, cancel-aggressor cancels the incoming
remainder and stops. Cancel-resting cancels the resting order and goes on.
Cancel-both cancels the resting order, then the incoming remainder, and
stops. With STP none the two orders trade. A replace that crosses uses the
STP mode and post-only flag of the replace message.

An iceberg shows at most its display quantity. When the shown part is used
up and hidden quantity remains, the order shows min(display, open) again at
the tail of its level. The visible total of a level is the sum of the shown
parts of its orders, and only the visible total is published.

Cancels and replaces
--------------------

A cancel or replace is rejected with UNKNOWN_ORDER when the order ID is
transient, names a slot at or above LANE_SLOTS, names a slot that holds no
order, or carries another generation. It is rejected with NOT_OWNER when the
sender's session differs from the order's session, unless the sender holds
the firm privilege and its firm owns the order. A replace is rejected with
INSTRUMENT_MISMATCH when the order rests on another instrument than the
message names, and the order is left unchanged.

A replace with new quantity 0 is a cancel, whatever its price within the
band and its flags. A replace at the same price with a lower quantity keeps
the order's place in its queue. An iceberg keeps its display quantity. When
it keeps its place, its shown part becomes the smaller of the part shown
before and the new quantity, so it never gains shown quantity ahead of
orders behind it. When it moves, it shows min(display, open) as a new order
does. Any other replace moves the order to the tail of its new level with
the same order ID, and the order matches if it now crosses. A replace that
is post-only and would cross is rejected with POST_ONLY and the order is
left unchanged.

Auction
-------

An instrument that enters OPEN from CLOSED, PREOPEN or HALTED is uncrossed
before any later message of that instrument is processed. This holds for
the single-instrument and the all-instruments set-phase messages. Every
order sequenced before the set-phase message takes part in the uncross, and
every order sequenced after it trades continuously against the book that
the uncross leaves. A book that does not cross gives an auction update of
zero volume and no fill.

For a price level ``p`` of the instrument's band, the demand ``D(p)`` is
the open quantity (shown plus hidden) of every bid at level ``p`` or above,
and the supply ``S(p)`` is the open quantity of every offer at level ``p``
or below. The executable volume is ``V(p) = min(D(p), S(p))`` and the
imbalance is ``|D(p) - S(p)|``. The uncross price is chosen among the 256
levels of the band by the following rules, each applied to the levels left
by the rule before it.

#. Maximum executable volume. When it is 0 the book does not cross.
#. Minimum imbalance.
#. Minimum distance ``|base + p - reference|`` in ticks to the
   instrument's reference price, which may lie outside the band.
#. The lower price.

Every level of the band is a candidate, including levels that hold no
order. Because ``D`` never rises and ``S`` never falls from one level to
the next, the levels of maximum volume form one unbroken range, and so do
the levels of minimum imbalance within it. The third rule therefore leaves
exactly one level, and the fourth rule never decides. ``D`` and ``S`` are sums over at most ``LANE_SLOTS`` orders of at
most 65,535 each, so at the full size they stay below 2^31.

The volume is then allocated in price-time priority. The head order of the
best bid level trades with the head order of the best offer level, at the
uncross price, for the smaller of their shown parts and the volume still to
be allocated. This repeats until the volume is allocated. An order whose
open quantity reaches 0 leaves the book. An iceberg whose shown part is used
up while hidden quantity remains shows min(display, open) again at the
tail of its level, as in continuous trading. Self-trade prevention does not
apply, and post-only and time in force play no part. Every order of the
side with the smaller of ``D`` and ``S`` at the uncross price fills in
full, and every order at a better price than the uncross price on the other
side fills in full unless that side's quantity at better prices alone
exceeds the volume.

Each fill gives two execution reports and one trade update. Both reports
carry ``aggressor`` 0, the bid's report comes first, and each has its own
session, side, order ID and leaves. The trade update carries side 0 and
``auction`` 1.

Event order
-----------

The reports and updates of one message appear in a fixed order. Within one
lane the following rules give it.

* An add gives its acknowledgement first, then one fill per resting order
  matched, in matching order. A level update for a resting level follows the
  last fill or cancel taken there, when the sweep leaves that level or ends
  on it. Last comes the remainder: a cancel report (IOC, FOK or
  STP_AGGRESSOR), or a level update for the level where it rests.
* A resting order cancelled by self-trade prevention gives its cancel
  report at the point where the sweep meets it.
* A cancel gives a cancel report and then a level update.
* A replace gives a replaced report, a level update for the old level when
  the order moved, then its fills and level updates as for an add, and a
  level update for the level where it rests.
* A mass cancel or kill gives one cancel report and one level update per
  cancelled order.
* An uncross gives its auction update first, then its fills in allocation
  order. A level update follows a fill for each side whose level that fill
  emptied, bid side first. When the allocation ends, a level update follows
  for each side whose last level was traded and still holds orders, bid
  side first. A book that does not cross gives only the auction update.
* The uncrosses of an all-instruments change come in ascending instrument
  order within each lane, after the control acknowledgement and every
  phase update of the message.

Outputs
=======

Execution reports
-----------------

Every execution report is one beat. The following table gives its fields.

.. table:: Execution report fields

   ================ ========= ===== ===============================================
   Field            Bits      Width Meaning
   ================ ========= ===== ===============================================
   channel_seq      63:0      64    Report channel sequence number
   global_seq       127:64    64    Sequence number of the message
   type             131:128   4     1 ack, 2 reject, 3 fill, 4 cancelled,
                                    5 replaced, 6 control ack, 7 mass-cancel ack
   reason           136:132   5     Reject or cancel reason
   late             137       1     The message was late
   side             138       1     Side of the order reported on
   aggressor        139       1     Fill: 1 for the incoming order
   session          151:140   12    Session of the order reported on
   instrument       161:152   10    Instrument
   order_id         187:162   26    Order ID
   quantity         203:188   16    See below
   client_id        251:204   48    Client order ID (not in fills)
   price            235:204   32    Fill price (fills only)
   leaves           251:236   16    Open quantity after the fill (fills only)
   implied          252       1     Fill: 1 for an implied fill, else 0
   reserved         255:253   3     Zero
   ================ ========= ===== ===============================================

The following table gives the content of each report type. Fields not
named are zero.

.. table:: Report content

   ============== ==========================================================
   Type           Content
   ============== ==========================================================
   Ack            session, instrument, side, order ID, quantity (original),
                  client ID of the add
   Reject         session, instrument, side, order ID (bits 25:0 of the
                  message's order_id field), quantity and client ID, all
                  copied from the message, and the reject reason
   Fill           one report for the incoming order (aggressor 1) then one
                  for the resting order (aggressor 0). Each has its own
                  session, side, order ID and leaves, and the common
                  instrument, fill quantity and price. An
                  uncross fill gives the bid's report then the offer's,
                  both with aggressor 0
   Implied fill   one report for the incoming order (aggressor 1) at the
                  implied price, then one for each source order
                  (aggressor 0) at its own level price, all with implied
                  1. Each has its own session, instrument, side, order ID,
                  price and leaves, and the common fill quantity
   Cancelled      session, instrument, side and order ID of the cancelled
                  order, quantity cancelled, cancel reason, and the client
                  ID of the message when it came from the order's own add,
                  cancel or replace (0 for STP_RESTING, MASS and KILL)
   Replaced       session, instrument, side, order ID, new open quantity,
                  client ID of the replace
   Control ack    session, instrument and client ID of the message
   Mass ack       session and client ID of the message
   ============== ==========================================================

Market data
-----------

Every market-data update is one beat. The following table gives its fields.

.. table:: Market-data fields

   ================ ========= ===== ===============================================
   Field            Bits      Width Meaning
   ================ ========= ===== ===============================================
   channel_seq      63:0      64    Market-data channel sequence number
   global_seq       127:64    64    Sequence number of the message
   type             131:128   4     1 level, 2 trade, 3 phase, 4 auction,
                                    5 reference price, 6 implied top
   late             132       1     The message was late
   side             133       1     Level: its side. Trade: the incoming side.
                                    Auction: the side with the surplus (0 bid,
                                    1 offer, 0 without imbalance)
   instrument       143:134   10    Instrument
   price            175:144   32    Level price, trade price, auction price or
                                    new reference price
   quantity         207:176   32    Level visible total, trade quantity or
                                    auction volume
   phase            209:208   2     Phase update: the new phase
   imbalance        241:210   32    Auction update: imbalance quantity
   auction          242       1     Trade update: the trade is part of an
                                    uncross
   implied          243       1     Trade update: the trade is part of an
                                    implied fill
   reserved         255:244   12    Zero
   ================ ========= ===== ===============================================

A level price is ``base + level`` of its instrument. A fill gives one trade
update, and a level update carries the visible total after the change, 0
when the level is empty. An auction update carries the uncross price, the executable volume and
the imbalance at that price. One of zero volume carries the reference
price, imbalance 0 and side 0.

An implied fill gives one trade update per order, on that order's
instrument and at the price of its report. Its side is the incoming side
on that instrument: the aggressor's own side for the aggressor's
instrument, and the opposite of the source order's side for a source
instrument.

Implied top updates
-------------------

An implied top update (type 6) carries one or two implied tops. A top is
the best implied price and its quantity for one instrument and side, given
as a level of the instrument's band, so its price is ``base + level``. The
update has ``channel_seq``, ``global_seq``, type and late in the bits of
every update, and the following table gives its other fields.

.. table:: Implied top update fields

   ================ ========= ===== ===============================================
   Field            Bits      Width Meaning
   ================ ========= ===== ===============================================
   instrument 0     142:133   10    Instrument of the first top
   side 0           143       1     0 implied bid, 1 implied ask
   exists 0         144       1     An implied price exists
   level 0          152:145   8     Level of the implied price, 0 when none
   quantity 0       184:153   32    Implied quantity, 0 when none
   two              185       1     The update carries a second top
   instrument 1     195:186   10    Second top, as the first, all 0 when two is 0
   side 1           196       1
   exists 1         197       1
   level 1          205:198   8
   quantity 1       237:206   32
   reserved         255:238   18    Zero
   ================ ========= ===== ===============================================

A top is published when it differs from the last one published for that
instrument and side, and a top with ``exists`` 0 withdraws the implied
price. The tops of a message follow its other updates, in ascending
instrument number and bid before ask, two to an update. Only the last
update of a message may carry one.

Ordering and numbering
----------------------

Reports and updates leave in sequence-number order of the messages that
caused them, and within a message in the order given above. Messages routed
to several sources (mass cancel, kill, phase changes) give their own reports
and updates first, then those of each lane in ascending lane order. Each
channel numbers its beats from 0 after reset, one per beat. The two
channels are independent, so their relative timing is free. No output
carries the time of day.

Hot-Standby Mirror
==================

Two engines form a hot-standby pair when the mirror out of each is joined
to the mirror in of the other, and ``mir_out_published`` of each to
``mir_in_published`` of the other. MIRROR_CTRL.MODE gives each engine its
role: OFF (0, the reset state), PRIMARY (1) or STANDBY (2). The primary
sends every released message on mirror out, and the standby processes
those records in place of its own ingress and compares digests of its
outputs with the primary's. This section gives what is seen at the ports
and registers. Intervals, digests, the compare, link errors, failover and
the budgets are specified in the Hongshui-ME Hot-Standby Mirror
specification.

Link ports
----------

Both mirror ports follow AXI4-Stream with a 256-bit TDATA and an 83-bit
TUSER. Every transfer is one beat, ``mir_out_tlast`` is always 1 and
``mir_in_tlast`` is ignored. The following table gives what each mode does
at the ports.

.. table:: Modes at the ports

   ===================== ======================= ======================= ==========================
   Ports                 OFF                     PRIMARY                 STANDBY
   ===================== ======================= ======================= ==========================
   ``in_tready``         as without the mirror   as without the mirror   low
   ``mir_out``           ``tvalid`` low, except  records, boundaries     ``tvalid`` low
                         the beat kept by a      and digests
                         detach
   ``mir_in_tready``     high, every beat is     high, every beat is     high while CTRL.RUN is
                         discarded               discarded               high and the mirror-in
                                                                         queue has room. After
                                                                         LINK_ERROR high, every
                                                                         beat is discarded
   ``rpt_*``, ``md_*``   as without the mirror   a message's beats wait  as without the mirror
                                                 until its record has    with QUIET clear.
                                                 been taken on           ``tvalid`` low with QUIET
                                                 ``mir_out``             set
   ``mir_out_published`` counts                  counts                  counts
   ``mir_in_published``  ignored                 ignored                 QUIET gate
   ===================== ======================= ======================= ==========================

Every discarded beat is counted in CNT_MIR_DISCARDED. A standby takes
beats into a two-entry mirror-in queue and decodes them from its head. A
RECORD beat leaves the queue when the in-flight register is free, a
BOUNDARY beat when the boundary queue has room, also while the record
before it is still in flight, and a DIGEST beat when the received-digest
queue has room. A standby releases the records from mirror in to its
journal and router, in arrival order and at most one every two cycles,
with the sequence numbers that follow its own SEQ_BASE. Beats still in the
mirror-in queue at failover are discarded.
Its journal records are then the TDATA of the RECORD beats, and its
reports and market data equal the primary's beat for beat.

Beat format
-----------

TUSER names the kind of a beat and carries the sideband of a record. The
following table gives its fields.

.. table:: TUSER fields

   ============ ======== ===== ==================================================
   Field        Bits     Width Meaning
   ============ ======== ===== ==================================================
   kind         1:0      2     0 unknown, 1 RECORD, 2 BOUNDARY, 3 DIGEST
   port         5:2      4     Record: port that took the message
   firm         17:6     12    Record: firm of the session
   priv_firm    18       1     Record: the session holds the firm privilege
   key_ts       82:19    64    Record: ordering timestamp
   ============ ======== ===== ==================================================

The fields above ``kind`` are zero in BOUNDARY and DIGEST beats and are
ignored in them on mirror in. A RECORD beat carries in TDATA the journal
record of one released message, in the layout of the Message Format
section, with ``verdict``, ``late`` and ``injected`` as the journal writes
them. An injected kill carries the port of its target session and the port
watermark at injection as ``key_ts``. The sequence number of a record is
not on the link.

BOUNDARY and DIGEST beats share one TDATA layout. The following table
gives its fields.

.. table:: Boundary and digest fields

   ============ ========= ===== ================================================
   Field        Bits      Width Meaning
   ============ ========= ===== ================================================
   interval     31:0      32    Interval number, from 0 after reset
   rpt_beats    47:32     16    Digest: execution-report beats of the interval,
                                modulo 2^16. Boundary: 0
   md_beats     63:48     16    Digest: market-data beats of the interval,
                                modulo 2^16. Boundary: 0
   last_seq     127:64    64    Sequence number of the interval's last record
   rpt_crc      191:128   64    Digest: CRC-64 of the interval's report beats.
                                Boundary: 0
   md_crc       255:192   64    Digest: CRC-64 of the interval's market-data
                                beats. Boundary: 0
   ============ ========= ===== ================================================

Bits that a BOUNDARY beat does not use are ignored on mirror in.

Order on the link
-----------------

A primary sends its beats in the following order.

* One RECORD beat per release, in release order.
* A BOUNDARY beat after the last record of each interval and before the
  first record of the next. An interval holds at least one record and at
  most 2^MIRROR_CTRL.INTERVAL. When it holds 2^INTERVAL records, its
  BOUNDARY beat follows its last record directly.
* Interval numbers of the boundaries start at 0 after reset and step by
  one. A primary made by failover continues from the number after the last
  boundary that it took as a standby.
* Until a detach, a DIGEST beat for every interval, after the interval's
  BOUNDARY beat and after every report and market-data beat of the
  interval has left the output ports, in interval order. A digest may come
  any number of beats after its boundary.

The report and market-data beats of an interval are those whose global
sequence number (bits 127:64) lies between the last sequence number of the
previous boundary plus one, or SEQ_BASE for interval 0, and the interval's
own last sequence number. A digest holds their CRC-64/ECMA-182 and count as
the Hot-Standby Mirror specification, section "Digests", gives.

Published counts
----------------

``mir_out_published`` gives, in bits 63:0, the number of execution-report
beats and, in bits 127:64, the number of market-data beats that have left
the engine since reset. A beat has left when the output port has taken it,
or when a QUIET standby has consumed it. The counts run in every mode,
read 0 after reset and otherwise never decrease. ``mir_in_published``
takes the peer's counts with any delay. Every value on it must be one that
the peer's ``mir_out_published`` held, all 128 bits from one sample, so a
count that crosses clocks is moved whole. A count passed bit by bit
through synchronizers can show a value above the peer's, and a QUIET
standby would then consume beats that the primary never published.

A standby with MIRROR_CTRL.QUIET set holds ``rpt_tvalid`` and
``md_tvalid`` low. It consumes a beat of a channel internally while the
beat's ``channel_seq`` is below that channel's count on
``mir_in_published``, and holds it otherwise, which MIRROR_STATUS.HELD
shows. Held beats leave on the output ports after failover, with the
channel sequence numbers that the primary would have given them.

Mirror writes
-------------

MIRROR_CTRL and MIRROR_IDLE are checked against the following rules, in
the order of the table, on the value after the byte strobes are applied.
The engine is stopped when STATUS.IDLE is set, and the mirror is part of
that condition as the Hot-Standby Mirror specification, section "Mode
Changes", gives. A write that no row takes completes with PSLVERR and has no
effect.

.. table:: Mirror write rules

   ============================ ===================================== ===================================
   Write                        Taken when                            Effect
   ============================ ===================================== ===================================
   MIRROR_CTRL, MODE PRIMARY,   always                                MODE becomes OFF (detach). QUIET
   written MODE OFF                                                   and INTERVAL keep their values
   MIRROR_CTRL, MODE STANDBY,   CTRL.RUN is low and                   MODE takes the written value
   written MODE PRIMARY or OFF  MIRROR_STATUS.IN_FLIGHT is clear      (failover), QUIET clears and
                                                                      INTERVAL keeps its value
   MIRROR_CTRL, any other       stopped, written MODE not 3, written  MODE, QUIET and INTERVAL take the
                                INTERVAL 2 to 16, and written MODE    written values
                                equal to MODE, or MODE OFF with
                                MIRROR_STATUS.STARTED clear
   MIRROR_IDLE                  stopped and the value at least 3      MIRROR_IDLE takes the value
   ============================ ===================================== ===================================

A change from PRIMARY to STANDBY is therefore always refused, and leaving
OFF after a message has been released or a record taken needs a reset of
the engine. Beats discarded in OFF do not set STARTED. A detach or
failover acts within two cycles of the cycle in which its write completes,
and every later register access sees the new mode. From the time a detach
acts, releases and outputs no longer wait for mirror out, and mirror out
makes at most one more transfer, of the beat that it is showing, and then
holds ``mir_out_tvalid`` low until reset. QUIET has no effect outside
STANDBY, and INTERVAL and MIRROR_IDLE act only in PRIMARY. Both engines of
a pair must be given the same SEQ_BASE before the first message, because a
standby numbers the records from its own.

Registers
=========

The APB4 port reaches 32-bit registers at the byte addresses below. Writes
honour PSTRB per byte, and PPROT is ignored. An access to an unmapped or
unaligned address, an INSTR_CMD write of 2 while the engine is not stopped,
a KILL_SESSION write while an earlier kill is pending or while
MIRROR_CTRL.MODE is STANDBY, and a MIRROR_CTRL or MIRROR_IDLE write that
the mirror write rules refuse (section "Hot-Standby Mirror") complete with
PSLVERR and no effect, as does an INSTR_CMD write of 2 that breaks a rule
of the instrument table (Instrument table writes, below). A write to a
read-only register is ignored, and a write-only register reads as 0. A
64-bit value is read as LO then HI, and reading LO latches HI. The following
table gives the map.

.. table:: Register map

   ======= ===================== ====== ========== =========================================
   Offset  Name                  Access Reset      Fields
   ======= ===================== ====== ========== =========================================
   0x000   ID                    RO     0x48530101 [31:16] block code 0x4853, [15:8] major
                                                   version 1, [7:0] minor version 1
   0x004   CTRL                  RW     0          [0] RUN
   0x008   STATUS                RO     0x5        [0] IDLE, the engine is stopped;
                                                   [1] JRN_ERROR; [2] JRN_IDLE, the journal
                                                   holds no record
   0x00C   PORT_ENABLE           RW     0          [15:0] one bit a port
   0x010   LANE_ENABLE           RW     0          [3:0] one bit a lane. The bits of lanes
                                                   that the build does not have read 0 and
                                                   ignore writes
   0x014   HOLD_WINDOW           RW     0          [12:0] ns
   0x018   MAX_QUANTITY          RW     0xFFFF     [15:0]
   0x01C   ACTIVITY              RW     0x7        [0] journal, [1] report channel,
                                                   [2] market-data channel
   0x020   SEQ_BASE_LO           RW     0          Sequence number of the next release
   0x024   SEQ_BASE_HI           RW     0          Written while stopped: loads SEQ_BASE
   0x028   NEXT_SEQ_LO           RO     0          Sequence number the next release takes
   0x02C   NEXT_SEQ_HI           RO     0
   0x030   JRN_BASE_LO           RW     0          Ring base, bits [11:0] read as 0
   0x034   JRN_BASE_HI           RW     0          [15:0] address bits 47:32
   0x038   JRN_PAGES_LOG2        RW     0          [4:0] ring of 2^n pages
   0x03C   JRN_IDLE_FLUSH        RW     64         [15:0] idle cycles before a flush
   0x040   JRN_COMMIT_LO         RO     0          Records committed
   0x044   JRN_COMMIT_HI         RO     0
   0x048   JRN_CONSUMER_LO       RW     0          Records released by software
   0x04C   JRN_CONSUMER_HI       RW     0          Writing HI applies both halves
   0x050   JRN_STATUS            RO     0          [0] ERROR, [7:4] FAILED bursts
   0x054   JRN_RETRY             WO     ..         Write 1 to retry failed bursts
   0x060   KILL_SESSION          WO     ..         [11:0] session to kill
   0x080   SESS_INDEX            RW     0          [11:0] session
   0x084   SESS_DATA0            RW     0          Session entry bits 31:0
   0x088   SESS_DATA1            RW     0          Session entry bits 63:32
   0x08C   SESS_DATA2            RW     0          Session entry bits 95:64
   0x090   SESS_DATA3            RW     0          Session entry bits 127:96
   0x094   SESS_FLAGS            RW     0          [0] configured, [1] enabled, [2] killed
   0x098   SESS_CMD              WO     ..         1 read entry, 2 write entry
   0x0A0   INSTR_INDEX           RW     0          [9:0] instrument
   0x0A4   INSTR_BASE            RW     0          Band base price, signed, at most
                                                   2^31 - 256
   0x0A8   INSTR_REF             RW     0          Reference price, signed
   0x0AC   INSTR_INFO            RW     0          [1:0] lane, [9:2] local index,
                                                   [11:10] phase, [12] configured,
                                                   [13] kind, [15:14] link valid (RO)
   0x0B0   INSTR_CMD             WO     ..         1 read entry, 2 write entry
   0x0B4   INSTR_LEGS            RW     0          [9:0] link 0, [25:16] link 1
   0x0B8   INSTR_STATUS          RO     0          [3:0] outcome of the last INSTR_CMD
                                                   write of 2
   0x0C0   MIRROR_CTRL           RW     0x800      [1:0] MODE, 0 OFF, 1 PRIMARY, 2 STANDBY;
                                                   [4] QUIET; [12:8] INTERVAL, log2 of
                                                   the records of an interval
   0x0C4   MIRROR_IDLE           RW     64         [15:0] cycles without a release before
                                                   an idle close
   0x0C8   MIRROR_STATUS         RO     0          [0] LINK_ERROR; [3:1] LINK_CAUSE;
                                                   [4] MISMATCH_RPT; [5] MISMATCH_MD;
                                                   [6] COMPARED; [7] IN_FLIGHT; [8] HELD;
                                                   [9] STARTED
   0x0CC   MIRROR_FAIL_INTERVAL  RO     0          Number of the first mismatching interval
   0x0D0   MIRROR_FAIL_FIRST     RO     0          Its first sequence number (LO, HI at +4)
   0x0D8   MIRROR_FAIL_LAST      RO     0          Its last sequence number (LO, HI at +4)
   0x0E0   MIRROR_LAST_COMPARED  RO     0          Number of the last compared interval
   0x100   CNT_RELEASED          RO     0          Messages released (LO, HI at +4)
   0x108   CNT_LATE              RO     0          Late messages
   0x110   CNT_STALL_JOURNAL     RO     0          Cycles a release waited with the
                                                   journal's ready low (below)
   0x118   CNT_STALL_ROUTER      RO     0          Cycles a release waited with the
                                                   router's ready low (below)
   0x120   CNT_REPORTS           RO     0          Execution reports sent
   0x128   CNT_REJECTS           RO     0          Reject reports sent
   0x130   CNT_FILLS             RO     0          Fills
   0x138   CNT_MD_UPDATES        RO     0          Market-data updates sent
   0x140   CNT_MIR_RECORDS       RO     0          Records released in PRIMARY, or
                                                   released from mirror in (STANDBY)
   0x148   CNT_MIR_INTERVALS     RO     0          Intervals closed
   0x150   CNT_MIR_COMPARED      RO     0          Intervals compared, equal or not
   0x158   CNT_MIR_DISCARDED     RO     0          Mirror-in beats discarded
   0x160   CNT_MIR_DROPPED       RO     0          Own digests dropped at failover
   0x200   PORT_CNT              RO     0          Per-port counters, see below
   0x400   LANE_CNT              RO     ..         Per-lane counters, see below
   ======= ===================== ====== ========== =========================================

CNT_STALL_JOURNAL counts every cycle in which the journal's ready is low
while a message waits in the sequencer's output register, or a message due
for release waits in front of an empty one, whatever the router's ready.
CNT_STALL_ROUTER counts the same cycles for the router's ready. A release
held by the mirror-out queue of a primary counts in both, because the
mirror holds it back by lowering both readies. MIRROR_STATUS and the mirror
counters are readable in every mode. The following table gives the fields
of MIRROR_STATUS. The sticky fields are cleared only by reset.

.. table:: MIRROR_STATUS fields

   ============= ====== ======================================================
   Field         Bits   Set while or once
   ============= ====== ======================================================
   LINK_ERROR    0      a link error has been found, sticky
   LINK_CAUSE    3:1    cause of the first link error: 1 UNKNOWN_KIND,
                        2 BOUNDARY_ORDER, 3 DIGEST_ORDER, 4 BOUNDARY_SEQ
   MISMATCH_RPT  4      an interval's report CRC or beat count differed, sticky
   MISMATCH_MD   5      an interval's market-data CRC or beat count differed,
                        sticky
   COMPARED      6      at least one interval has been compared, sticky
   IN_FLIGHT     7      a record taken from mirror in is not yet released
   HELD          8      a QUIET standby holds an output beat
   STARTED       9      a message has been released or a record taken since
                        reset, sticky
   ============= ====== ======================================================

MIRROR_FAIL_INTERVAL, MIRROR_FAIL_FIRST and MIRROR_FAIL_LAST are written
once, at the first mismatching interval, so the halves of the last two may
be read in either order. MIRROR_LAST_COMPARED is valid once COMPARED is
set.

Each port p has four 64-bit counters at ``0x200 + 0x20 x p`` and each lane
l six at ``0x400 + 0x40 x l``, read as LO then HI like every 64-bit
register. The following table gives their offsets within the group. The
counters of a lane that the build does not have read as 0.

.. table:: Port and lane counters

   ====== ============= =======================================================
   Offset Name          Counts
   ====== ============= =======================================================
   Port
   0x00   ACCEPTED      Messages queued with verdict 0, injected kills included
   0x08   REJECTED      Messages queued with a reject verdict
   0x10   THROTTLED     Messages rejected with THROTTLED, also in REJECTED
   0x18   LATE          Messages of the port released with the late flag
   Lane
   0x00   ADDS          Adds acknowledged
   0x08   CANCELS       Orders cancelled, for any reason
   0x10   FILLS         Fills, uncross fills included, an implied fill once
   0x18   UNCROSSES     Uncrosses run, zero-volume ones included
   0x20   RESTING       Orders resting now
   0x28   FREE_SLOTS    ``LANE_SLOTS`` less RESTING
   ====== ============= =======================================================

The session entry is a 128-bit word. The following table gives its fields.

.. table:: Session entry

   ============= ========= ==================================================
   Field         Bits      Meaning
   ============= ========= ==================================================
   firm          11:0      Firm of the session
   priv_control  12        May send control messages
   priv_firm     13        May cancel orders and mass cancel for its firm
   reserved      15:14     Zero
   interval      35:16     Throttle: 16 ns units per token, 0 for no
                           throttle
   depth         63:36     Throttle: bucket depth in 16 ns units
   tat           127:64    Throttle state: time in ns at which the
                           bucket is full again
   ============= ========= ==================================================

The engine
is stopped when CTRL.RUN is low and the sequencer, the router, the merger,
every port, the mirror unit and the digest unit are idle, which STATUS.IDLE
shows. The journal may still be writing records then, and JRN_COMMIT shows its progress. Counters lag their
events by one cycle.

Instrument table writes
-----------------------

Software writes a spread by setting kind 1 in INSTR_INFO and the front and
back legs in INSTR_LEGS before the INSTR_CMD write of 2. For an outright
the INSTR_LEGS value of the write is ignored. An INSTR_CMD read loads
INSTR_LEGS and INSTR_INFO[15:14] from the entry, so they then show the
links of the entry. The link valid bits are read-only and keep the value of
the last read.

An entry holds a relation when it is a configured spread or an outright
with a link. A new spread is a write of kind 1 with the configured flag set
to an entry that holds no relation. A spread is removed by a write of its
entry with the configured flag clear or with kind 0. Every instrument in a
relation, spread or leg, holds one of the 64 relation slots of its lane.

Every INSTR_CMD write of 2 leaves its outcome in INSTR_STATUS, and an
INSTR_CMD read leaves INSTR_STATUS unchanged. A refused write completes
with PSLVERR and changes nothing else. The rules are checked in the order
of the following table, and the first that fails gives the code.

.. table:: Instrument write outcomes

   ===== ========== ================================================================
   Code  Name       The write is refused when
   ===== ========== ================================================================
   1     RUNNING    the engine is not stopped
   7     OPEN       it removes a spread while the spread or one of its legs is OPEN
   6     LOCKED     its entry holds a relation, it is not a removal, and it changes
                    the lane, local index, base, kind, configured flag, phase or,
                    for a spread, a leg
   2     LEGS       it makes a new spread whose two legs are equal, whose leg is the
                    spread itself, or whose leg is not a configured outright on the
                    spread's lane
   7     OPEN       it makes a new spread written OPEN, or with a leg that is OPEN
   3     LEG_FULL   it makes a new spread with a leg that is a leg of two spreads
   4     SAME_LEGS  it makes a new spread whose legs a configured spread already
                    joins, in either order
   5     SLOTS      it makes a new spread that would bring its lane above 64
                    instruments in a relation. The spread needs a slot, and so does
                    each leg in no relation yet
   0     OK         no rule fails, and the write is accepted
   ===== ========== ================================================================

A write of an entry that holds a relation and changes only its reference
price is accepted. When a new spread is accepted, each leg takes it in its
first free link. When a spread is removed, its links are cleared and each
leg drops it from the link that names it.

Register access timing
----------------------

A wait state is an access cycle in which PREADY is low. A write below
0x200 is decoded in its setup cycle, and every other access in the cycle
after it. A table command (SESS_CMD or INSTR_CMD written with 1 or 2)
raises its table request in the first access cycle, and PREADY follows the
table's acknowledge by one cycle. The following table gives the wait states
of every access. An access that ends with PSLVERR takes the same number,
and PSTRB and PPROT have no effect on it.

.. table:: APB wait states

   ===================================================== =============
   Access                                                Wait states
   ===================================================== =============
   Write below 0x200, other than a table command         0
   Write at 0x200 or above                               1
   Read, at any address                                  1
   INSTR_CMD write of 2, engine stopped, entry in no     2
   relation and no new spread
   INSTR_CMD write of 2, engine stopped, entry in a      10
   relation or a new spread, accepted or refused
   INSTR_CMD read of 1, engine stopped or running        2
   SESS_CMD write of 2                                   2 to 6
   SESS_CMD read of 1                                    4 to 8
   ===================================================== =============

A SESS_CMD write or read goes to the session table of the port that owns
the session. Its fixed part is 2 wait states for a write and 4 for a read,
because a read also takes the throttle state from the token stage of the
port, which acknowledges it two cycles later than a write. Message traffic
has the table RAM first, so the request is held off while the decode stage
of the port holds a message other than a heartbeat. When the request has
waited three cycles, the port drops TREADY for one cycle, so the hold-off
is at most 4 cycles, and at most 4 messages of the port pass ahead of the
request. A disabled or idle port adds no hold-off.

An INSTR_CMD command is granted the router's table RAM in the cycle in
which its request is raised, ahead of every message and of the
all-instruments walk. A message or walk step that needs the RAM in that
cycle waits one cycle. An INSTR_CMD read therefore takes 2 wait states
while messages flow, during a walk and under any backpressure on the
report, market-data and journal channels. An INSTR_CMD write is refused
unless the engine is stopped, so it meets no message. A write of an entry
in no relation that makes no spread is acknowledged in the cycle after its
request and takes 2 wait states. A write of an entry that holds a relation,
or of a new spread, reads the entry and both legs, checks the rules and
writes the entry and both legs before the acknowledge. It takes 10 wait
states whatever its outcome.

A SESS_CMD or INSTR_CMD write of 0 or 3 starts no table access and takes 0
wait states, as does an INSTR_CMD write refused with RUNNING. The unit test
``csr_timing`` (``make test T=csr_timing``) checks the register block's part
of every row against a table model with a known acknowledge delay, and the
router tests ``router_relations`` check that the router acknowledges every
instrument write 1 or 9 cycles after its request. The top-level test
``top_apb_timing`` (``make test T=top_apb_timing``) counts the wait states
on the APB pins of every register of the map and of both windows while
stopped, of SESS_CMD accesses to a port that takes messages at line rate,
and of INSTR_CMD reads while messages flow, during a walk and with the
report and market-data channels or the journal held not ready for 4,000
cycles, against the bounds above.

Activity Enables
================

Each unit that can sit idle has an enable. A port is enabled by
PORT_ENABLE, a lane by LANE_ENABLE, and the journal writer and the two
output channels by ACTIVITY. A unit whose enable is low keeps every RAM
deselected and holds every flop, except that a port still injects a
pending kill. PORT_ENABLE may change at any time, with the effect given in
the ingress section. LANE_ENABLE may change only while the engine is
stopped (STATUS.IDLE). An ACTIVITY bit may be set at any time and cleared
only while the engine is stopped. A run with the journal or an output
channel disabled stalls the engine at that unit, with nothing lost, until
the enable is set again. With every port sending heartbeats only, no RAM
of the engine is enabled, in every mirror mode.

Reset
=====

The engine has one clock domain and one reset. A low ``rst_n`` resets every
control flop of every unit. While ``rst_n`` is low, every ``in_tready``,
``rpt_tvalid``, ``md_tvalid``, ``jrn_awvalid``, ``jrn_wvalid``,
``apb_pready``, ``apb_pslverr``, ``mir_out_tvalid`` and ``mir_in_tready``
is low, so no port accepts or offers a transfer. After reset the registers
hold their reset values, every session and instrument is unconfigured, every queue is
empty, both channel sequence numbers and both published counts start from
0, the journal record index starts from 0 and the next sequence number is
0. Bursts outstanding on the journal port at reset are forgotten, so the
journal's AXI4 subordinate must be reset together with the engine.
MIRROR_CTRL.MODE is OFF, so mirror in takes and discards beats from the
first cycle after reset. Tables must be loaded again after reset. No RAM
content is relied on. An access on any port in the first cycle after reset
is handled normally.

Each engine of a mirrored pair has its own reset, and a reset of one
engine alone leaves the other running. The following table gives what the
peer sees.

.. table:: Reset of one engine of a pair

   ============= ===========================================================
   Engine reset  What the peer sees
   ============= ===========================================================
   Standby       ``mir_in_tready`` is low during reset. The primary's
                 mirror queue fills, and its releases, ports and outputs
                 wait, until it is detached or the standby leaves reset. The
                 standby then comes up in OFF and discards every beat, so the
                 primary drains
   Primary       ``mir_out_tvalid`` is low during reset, so a beat shown
                 before reset is withdrawn without a transfer, and
                 ``mir_out_published`` reads 0, so a QUIET standby consumes
                 no more beats. The primary comes up in OFF and sends
                 nothing, and the standby waits until failover
   ============= ===========================================================

An engine of a pair that has been reset alone cannot rejoin. Attaching a
standby needs a reset of both engines.

Concurrent Requests
===================

The following table gives the outcome wherever two requests can meet on
one resource.

.. table:: Outcomes of concurrent requests

   ========================================= =====================================================
   Requests                                  Outcome
   ========================================= =====================================================
   Two messages with the same ordering       The rotating priority decides, and the order is the
   timestamp on different ports              same on every replay.
   Two messages on one order, slot, level    Sequence order decides. Each sees the result of every
   or instrument                             message before it, whatever their spacing.
   Cancel of an order that a fill has        The cancel is rejected with UNKNOWN_ORDER when the
   completed                                 fill came first in sequence.
   Stale cancel after its slot was reused    Rejected with UNKNOWN_ORDER by generation, unless 256
                                             reuses of that slot have passed.
   Orders at one price level                 Time priority by sequence number. A quantity decrease
                                             by replace keeps the place.
   Phase change and orders of its            The change applies exactly between two messages in
   instrument                                sequence order.
   APB session-table write and traffic of    Takes effect at no defined sequence number. In-band
   that session                              messages are the replay-safe path.
   APB instrument-table write                Allowed only while stopped, so never meets traffic.
   APB instrument-table read and a phase or  The read returns the entry as the router's table
   reference change                          holds it in the cycle of the grant. A change for one
                                             instrument is written when the router issues the
                                             message. An all-instruments walk writes every phase
                                             it moves in one cycle after its last lane command,
                                             so a read during the walk returns the old phase,
                                             even after that instrument's PHASE update has left.
                                             A read never returns an older value than an earlier
                                             read of the same entry.
   Kill and the session's own messages       Messages accepted by the port before the kill are
                                             sequenced before it and processed, and later ones are
                                             rejected with SESSION_KILLED.
   KILL_SESSION write and beats of the       The injected kill takes the place of one input beat.
   target's port                             Beats accepted before it are sequenced before it.
   HOLD_WINDOW, PORT_ENABLE, LANE_ENABLE or  HOLD_WINDOW and PORT_ENABLE take effect at no defined
   MAX_QUANTITY write during traffic         message. LANE_ENABLE may change only while stopped.
                                             MAX_QUANTITY takes effect at no defined message.
   JRN_CONSUMER write and the journal        Either value may be used for the next burst. No
   writer                                    unreleased record is overwritten with either.
   Release and a full mirror-out or boundary The release waits, as it waits for the journal or the
   queue (PRIMARY)                           router. No record is dropped.
   Record, boundary and digest for mirror    Records and boundaries go first and a digest takes a
   out in the same cycle                     later free cycle. Its place among the records is
                                             free, but it always follows its own boundary and the
                                             earlier digests. It can pass an idle-close boundary
                                             that waits for the boundary queue.
   Drain of a message and the transfer of    The message's first output beat waits until its
   its record (PRIMARY)                      record has been taken on mirror out.
   Release and an idle close                 They never meet. An idle close is decided only in a
                                             cycle without a release, and its boundary comes
                                             before the next record on the link.
   Detach write and releases or mirror-out   The detach acts between two releases. The beat shown
   beats                                     in the first access cycle of the write is completed
                                             and no other beat follows, so whether a queued record
                                             is sent is free.
   Failover write and mirror-in beats        They never meet, because a standby takes no beat
                                             while CTRL.RUN is low, which the failover needs,
                                             except after a link error, when it discards every
                                             beat. Beats still queued in mirror in and every beat
                                             after the failover are discarded.
   Failover write and beats held under QUIET Beats consumed before the write stay consumed. The
                                             held beats and every later beat leave on the output
                                             ports.
   Change of a published count and the QUIET The gate compares every cycle. A count seen late only
   gate                                      delays consumption, and a count that falls holds more
                                             beats.
   BOUNDARY beat and a record in flight      The boundary can be taken while the record is in
                                             flight, and is checked against that record's
                                             sequence number. A boundary in error raises
                                             LINK_ERROR only after the record has been released.
   Received digest and own digest of one     They are compared once both are queued, whichever
   interval                                  comes first.
   Session replay and a session-table access A read returns the entry before or after a record of
   through the registers on one port         that session, and a write takes effect at no defined
   (STANDBY)                                 record, so a write can make the standby differ from
                                             the primary.
   MIRROR_CTRL or MIRROR_IDLE write during   Only a detach or a failover is taken, under the
   traffic                                   mirror write rules.
   ========================================= =====================================================
