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
port's session table and watermark, writes the verdict into the message and
queues it with its ordering timestamp (``key_ts``) in a 256-entry port FIFO.
The sequencer reads the FIFO head and the port watermark through
``hsm_port_if``. Heartbeats move the watermark and are never queued.

Every message other than a heartbeat is queued, accepted or rejected, so the
sequencer and journal see every message that the gateway sent. The session
table holds 256 sessions (``port`` × 256 to ``port`` × 256 + 255). Its
flags are flops and its entries are in a single-port RAM, which software
reaches through the session table window of the register block.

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
                                     release frontier
   ``cfg``            ingress        ``port_enable``, ``max_quantity``,
                                     ``kill_req``, ``kill_session``
   ``session_table``  unit           Table window, 8-bit address, 131 bits
   ``kill_ack``       output         Kill request taken (see section 8)
   ``idle``           output         FIFO empty and no beat in the pipeline
   ================== ============== =========================================

``tlast`` is ignored, because every beat is one message. ``cfg.run`` does not
affect the unit. Messages are accepted while the engine is stopped and held
in the FIFO.

Pipeline
========

Stages and latency
------------------

A beat passes four registered stages before the FIFO. The following table
gives what each stage does.

.. table:: Ingress stages

   ========= ============ ====================================================
   Cycle     Stage        Work
   ========= ============ ====================================================
   n         accept       TVALID and TREADY high. ``tod`` and the
                          quantity limit compare are taken with the beat.
   n+1       decode       Type decode, session flags, session RAM read,
                          field checks that need no entry, ``tod`` + 2^30
   n+2       check        Entry-based checks, future-limit and watermark
                          compares, watermark update, verdict, ``key_ts``,
                          firm stamp
   n+3       push         FIFO write
   n+6       head         Entry shown at the FIFO head
   ========= ============ ====================================================

The fixed ingress latency, from the cycle a beat is accepted to the first
cycle its entry is the FIFO head, is 6 cycles when the FIFO was empty. A
valid heartbeat accepted in cycle n into an empty port is seen on the
watermark output in cycle n+4.

Each stage holds one 64-bit compare at most, built from two 32-bit compares
of the high and low halves computed in parallel. The pipeline never stalls,
so a port accepts one beat per cycle for as long as the FIFO has room.

Flow control
------------

TREADY is high when all of the following hold:

* ``rst_n`` is high,
* ``cfg.port_enable[PORT]`` is high in this cycle and was high in the last
  cycle out of reset,
* the FIFO holds fewer than 253 entries,
* no table request has waited its limit (section 5.2).

The threshold of 253 leaves room for the three messages that can be in the
pipeline. The port therefore holds up to 256 messages. TREADY is low in the
cycle in which the enable rises, which includes the first cycle after reset
when the port is enabled. A beat offered in that cycle is accepted in the
next.

Checks
======

Order of the checks
-------------------

The checks below are applied to every message other than a heartbeat, in
this order. The first one that fails gives the verdict, which replaces
``msg.verdict``. A message that passes all of them gets verdict 0.

.. table:: Ingress checks

   ===== ========================= ==== ======================================
   Order Reason                    Code Fails when
   ===== ========================= ==== ======================================
   1     UNKNOWN_TYPE              1    Type is not 1, 2, 3, 4 or 6
   2     WRONG_PORT                2    ``session[11:8]`` differs from PORT
   3     SESSION_UNCONFIGURED      3    Configured flag clear
   4     SESSION_KILLED            5    Killed flag set
   5     SESSION_DISABLED          4    Enabled flag clear
   6     TS_BEHIND                 9    Timestamp below the watermark
   7     TS_AHEAD                  10   Timestamp above ``tod`` + 2^30
   8     BAD_FIELD                 7    A field rule below
   9     NO_PRIVILEGE              6    Control without ``priv_control``, or
                                        mass cancel by firm without
                                        ``priv_firm``
   10    QTY_LIMIT                 11   Add or replace with quantity above
                                        ``cfg.max_quantity``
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
   Control        action 3, or kill with ``target[11:8]`` not PORT
   ============== ===========================================================

THROTTLED (code 8) is not produced yet (section 8).

Timestamps and watermark
------------------------

A timestamp is valid when it is at least the watermark and at most
``tod`` + 2^30, where ``tod`` is the value in the accept cycle. The sum is
formed on 65 bits, so it cannot wrap. A message with a valid timestamp
takes it as ``key_ts`` and sets the watermark to it, whatever its verdict.
A message with an invalid timestamp takes the watermark as ``key_ts`` and
leaves the watermark alone. A rejected message with a valid timestamp is
therefore ordered as if it had been accepted, and replays keep its order.

A heartbeat (type 5) with a valid timestamp sets the watermark to it. A
heartbeat with an invalid timestamp is dropped. Heartbeats pass the
pipeline in order with messages, never read the session RAM and never enter
the FIFO.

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
   Session flags and entry  decode cycle (accept cycle + 1)
   Watermark                check cycle, after every earlier beat
   ======================== ===================================================

Firm stamp
----------

``port_entry_t.firm`` and ``priv_firm`` come from the session entry when the
session is on this port and configured. They are 0 for a session of another
port and for an unconfigured session. ``injected`` and ``msg.late`` are
written as 0.

Session Table
=============

Storage
-------

The configured, enabled and killed flags of the 256 sessions are flops,
cleared by reset. The 128-bit ``session_entry_t`` words are in a 256 × 128
single-port RAM built from four 256 × 32 slices. The RAM is never cleared,
so an entry must be written before its configured flag is set, which the
window does in one access. A beat other than a heartbeat whose session is
on this port and configured reads its entry in the decode cycle. No other
beat enables the RAM.

Window access
-------------

The window word is ``{session_flags_t, session_entry_t}`` (131 bits, flags
in bits 130:128). ``req`` is held until ``ack``. A write stores the flags
and the whole entry in one RAM cycle. A read returns the flags and the
entry in ``rdata`` during the ``ack`` cycle.

Traffic owns the RAM. A request is granted in the first cycle in which the
decode stage does not read the RAM, and ``ack`` follows one cycle after the
grant. When a request has waited 3 cycles without a grant, TREADY is held
low for one cycle so that a free RAM cycle follows. ``ack`` therefore comes
at most 5 cycles after ``req`` rises.

A write acknowledged in cycle n applies to every beat accepted in cycle
n-1 or later. Beats accepted earlier use the previous flags and entry. A
write from the register block during traffic therefore takes effect at no
defined point in the message sequence. In-band control messages are the
replay-safe path.

Port Enable and Status
======================

A port is disabled by clearing its bit of ``cfg.port_enable``. TREADY drops
in the same cycle. Beats already accepted still pass the pipeline and are
queued, and the sequencer drains the FIFO as usual. ``port.active`` is
high while the port is enabled or holds any beat, so the disable takes
effect for ordering once the port is empty.

When the enable rises, ``port.frontier_ts`` is taken in that cycle and sent
down the pipeline like a heartbeat that is always valid when it is not
below the watermark. The watermark is raised to it if it is higher, in
order with the beats ahead of it. On an empty port the raised watermark is
seen on the watermark output 4 cycles after the enable rises.

The watermark output (``port.watermark``) follows the internal watermark
one cycle late while the FIFO is empty, and holds its value while the FIFO
holds an entry. It therefore never exceeds the ``key_ts`` of a queued
message that the sequencer has not yet taken, including one still inside
the FIFO between its write and its appearance at the head. While the FIFO
holds entries the head covers the port, and the output catches up in the
cycle after the FIFO empties.

``idle`` is high when the decode, check and push stages are empty and the
FIFO is empty.

Reset
=====

``rst_n`` clears the pipeline, the FIFO, both watermarks, the session flags
and the table handshake. While ``rst_n`` is low TREADY is low and the
session RAM is not enabled. A table request cut by reset may or may not
have written the RAM, and its flags are cleared in any case. Session
entries survive reset but are unusable until the session is written again,
because every configured flag is clear.

Not Yet Built
=============

The following parts of the ingress function are not in this release of the
unit.

.. table:: Functions not yet built

   ====================== ====================================================
   Function               State
   ====================== ====================================================
   Token-bucket throttle  No THROTTLED verdict. ``refill_ts``, ``tokens``,
                          ``burst`` and ``refill_ns`` are stored and read
                          back through the window but not used.
   In-band kill           A valid kill control message is queued, but the
                          port does not set the target's killed flag.
   APB kill injection     Not built. No kill is injected, ``cfg.kill_req``
                          is never acknowledged and ``kill_ack`` stays low.
   ====================== ====================================================

The pipeline has room for these functions. The killed flags already exist
and are written through the window. The in-band kill will set the flag in
the check stage, in port order. An APB kill will take the accept slot in a
cycle with TREADY low, as the frontier raise does, carry ``injected`` set
and the watermark as ``key_ts``, and pulse ``kill_ack`` for one cycle when
it enters the pipeline.

The throttle needs a token read in the decode stage and a write-back of
``tokens`` and ``refill_ts`` (bits 127:48 of the entry, three of the four
RAM slices) from the push stage. A single-port RAM cannot take a read and a
write-back in every cycle, so the token state will move to a RAM with one
read and one write port. Back-to-back messages of one session will then be
served by forwarding the token state of the check and push stages to the
check stage, and a window write will update any forwarded copy of its
session.

Verification
============

The unit testbench (``dv/unit/ingress``) is class-based and self-checking.
Its reference model applies the checks, the timestamp rule and the window
write rule of this document in acceptance order and predicts every FIFO
entry. The testbench compares each entry taken from the FIFO head with the
model field by field. It also checks the watermark output against the
model, the latency figures of section 3.1, line rate, the window read data
and its bound, TREADY in reset and while disabled, and the session RAM
access count. Concurrent assertions in ``hsm_ingress_chk`` cover the
handshake, watermark monotonicity, ``key_ts`` order at FIFO entry, the
invariants of an accepted message, the RAM owner and the table handshake.

The following table lists the tests. All of them passed in this release.

.. table:: Ingress unit tests

   ========================= ==== ============================================
   Test                      Seed Stimulus
   ========================= ==== ============================================
   ingress_random_1          1    Mixed traffic, every verdict required
   ingress_random_2          2    Mixed traffic, every verdict required
   ingress_random_wrap32     11   Time of day crossing 2^32 ns
   ingress_reset             3    Five resets, port toggling, table traffic
   ingress_reset_sparse      12   Eight resets under light traffic
   ingress_enable            8    Frequent disable and re-enable
   ingress_line_rate         4    One beat per cycle, exact future limit
   ingress_line_rate_carry   9    Future limit past 2^64 ns
   ingress_csr_race          5    Line rate with table requests
   ingress_csr_heavy         10   Table requests in 30% of cycles
   ingress_latency           6    Sparse beats, latency measured
   ingress_fifo_full         13   Rare pops, FIFO full
   ingress_heartbeats        7    Heartbeats only, no SRAM access
   ========================= ==== ============================================
