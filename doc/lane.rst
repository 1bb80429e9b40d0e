==================================================
Hongshui-ME Matching Engine: Matching Lane
==================================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

``hsm_lane`` holds the order book of the instruments assigned to one lane
and runs every command that the router sends to it, strictly in command
order. Its events are drained by the output merger. The following table
lists its units.

.. table:: Units of hsm_lane

   ============================ ================================================
   Unit                         Job
   ============================ ================================================
   ``hsm_matcher``              Event queue and hold, trailing stage, engine and
                                book mux instances
   ``hsm_matcher_command``      Command sequencing, adds and rests, phase
                                commands, tops check and tops step
   ``hsm_matcher_aggressor``    Aggressor registers, rest values and sweep
                                request
   ``hsm_sweep``                Price-time sweep of the opposite side
   ``hsm_sweep_fok_check``      FOK pre-check steps
   ``hsm_sweep_fok``            Level totals and record sums of the FOK pre-check
   ``hsm_sweep_hand_off``       Book ports of the sweep handed to the implied
                                fill engine
   ``hsm_sweep_implied``        Implied fills: candidate, run and fill
                                decision, events
   ``hsm_sweep_implied_heads``  Source levels and head records of implied
                                fills, fill and cancel steps
   ``hsm_sweep_implied_port``   Head reads, record jobs and level writes of
                                implied fills
   ``hsm_sweep_implied_held``   Level events of source levels held to the end
                                of an implied run
   ``hsm_cancel``               Cancel, replace and mass cancel
   ``hsm_uncross``              Uncross: price search hand-off, level and record
                                read requests, registers
   ``hsm_uncross_engine``       Uncross steps: occupancy rows, auction event and
                                allocation, book requests
   ``hsm_uncross_gather``       Level totals of the uncross, one quad a cycle
   ``hsm_auction``              Uncross price search (see the auction unit
                                specification)
   ``hsm_lane_book_mux``        Sharing of the book ports between the three
                                engines
   ``hsm_implied``              Relation copy, phase flags, copies of the
                                source books of each link, implied candidates
                                and tops step
   ``hsm_implied_sides``        Best levels and totals of each slot's own
                                book, change flags
   ``hsm_implied_config``       Relation writes and slot allocation
   ``hsm_implied_look``         Candidate selects for the command engine and
                                the sweep
   ``hsm_implied_tops``         Fetches and publication of implied tops
   ``hsm_order_store``          Record banks, slot valid flags, free-slot queue
   ``hsm_price_ladder``         Level banks, occupancy bitmaps, best prices,
                                instrument table copy
   ``hsm_lane_bank``            One RAM bank with its write queue and read merge
   ``hsm_free_queue``           FIFO of freed slots
   ============================ ================================================

The engines talk through the lane interfaces ``hsm_store_if``,
``hsm_ladder_if``, ``hsm_sweep_if``, ``hsm_cancel_if`` and
``hsm_uncross_if``. At any time one engine owns the book ports,
and only the owner requests level, best-price and bitmap writes. The
trailing stage writes only in a cycle in which the owner does not write, so
requests never collide. The book mux relies on both rules, and the lane
checker asserts them.

The book lives in two banked RAMs. The order store keeps one record per
resting order, and the price ladder keeps one entry per price level with the
head and tail of the level's queue and its visible and hidden totals. The
orders of a level form a doubly linked list through their records. Every
RAM read is qualified by flops that reset: the slot valid flags for records
and the occupancy bitmaps for levels, so no RAM needs an initialization
pass.

Writes to both RAMs are posted. Each bank has a short write queue that
drains whenever the bank is not being read, and a read returns the RAM word
merged with every queued write to the same address. A command therefore
never waits for its own writes, and a later command reads what an earlier
command wrote whatever the spacing between them. The last writes and the
level event of an add or cancel run in a trailing stage, which overlaps the
first cycle of the next command.

Events and book changes depend only on the command sequence. Command
spacing, event backpressure and queue fill levels change only when things
happen, never what happens.

Interface
=========

The following table lists the parameters.

.. table:: Parameters of hsm_lane

   ==================== ========= ======== =====================================
   Parameter            Full size Layout   Meaning
   ==================== ========= ======== =====================================
   ``LANE``             0 to 3    0        Lane number, placed in order IDs
   ``LANE_INSTRUMENTS`` 256       64       Instruments of the lane, power of 2
   ``LANE_SLOTS``       32,768    4,096    Order slots, a power of 2 from 64
                                           to 32,768
   ==================== ========= ======== =====================================

The following table lists the ports.

.. table:: Ports of hsm_lane

   ========== ========= ===========================================================
   Port       Direction Use
   ========== ========= ===========================================================
   ``clk``    input     Engine clock
   ``rst_n``  input     Synchronous reset, active low
   ``cmd``    lane      Commands (valid, ready, ``lane_cmd_t``) and instrument
                        table writes (``cfg_write``, ``cfg_local``,
                        ``cfg_instrument``, ``cfg_base``)
   ``events`` source    Events (valid, ready, ``event_t``)
   ========== ========= ===========================================================

``cmd.ready`` is low during reset and in the first cycle after it. A table
write is taken in any cycle after reset and must not arrive while commands
are in flight. The router writes the table only while the engine is
stopped.

Storage
=======

The following table lists the storage of one lane. Sizes are given for the
full size.

.. table:: Lane storage

   ====================== ========================================== ======== ==============
   Store                  Size                                       Kind     Qualified by
   ====================== ========================================== ======== ==============
   Order records          4 banks of 8,192 × 160 bits, interleaved   RAM      valid flags
                          on slot bits [1:0], five 32-bit slices
   Record write queues    6 entries a bank                           flops    reset
   Slot valid flags       32,768 bits, read 128 to a row             flops    reset
   Free-slot queue        6,554 words of five 23-bit entries, head   RAM and  reset
                          group of 5 and tail buffer of 10 entries   flops
   Levels                 4 banks of 32,768 × 94 bits, interleaved   RAM      bitmaps
                          on level bits [1:0]
   Level write queues     4 entries a bank                           flops    reset
   Occupancy bitmaps      512 rows of 256 bits                       flops    reset
   Best prices            512 entries of valid and level             flops    reset
   Instrument table copy  256 × 42 bits (global instrument, base)    flops    written first
   Command FIFO           4 commands                                 flops    reset
   Uncross rows           2 × 256 bits                               flops    written first
   Uncross quad FIFO      8 × 140 bits                               flops    reset
   Event FIFO             8 events                                   flops    reset
   ====================== ========================================== ======== ==============

The occupancy bitmaps are 131,072 flops a lane at full size (512 rows of
256 bits), the largest block of flops in the engine. They stay in flops,
because a bitmap held in RAM would add accesses to every add and cancel
beyond their budgets of 4 and 5 book RAM accesses. The flop count of the
whole lane is given by ``make synth`` in the README. Each row has a clock
gate of its own (``hsm_clock_gate``), opened only by a write to that row
and in reset. Synthesis turns a one-bit write into an enable per bit and
leaves such enables without a gate, so the row gate is placed in the RTL
to keep the bitmaps still while nothing is written.

The instrument table copy is kept in flops at every size (parameter
``FLOPS_ONLY`` of ``hsm_ram_sp``), because every cancel reads it. At full
size this costs 10,794 flops a lane (256 words of 42 bits and the 42-bit
read register) and saves the two 256 × 32 macros that the wrapper would
otherwise use. Each word has its own write enable and is written only
while the engine is stopped, and a read loads only the read register.
The price ladder synthesized alone at full size, by hand with the project
synthesis script and ``syn/hsm_unit.sdc``, has 149,411 registers against
138,617 with the table in macros, and 2,145 µm² more area. No path into
or out of the table misses the clock there.

The fields of a record take 127 bits, so they fit the 128-bit record of
the requirements, but the record is stored as five 32-bit slices of 160
bits. The RAM macros have no write mask, so a field group can be written
without a read only when it has a column of macros of its own. A record
has five slices, each with its own write enable, so the link
updates of an unlink write one slice and need no read. The NEXT slice
carries the fields that every order of a level shares, which lets a
neighbour's next link be written whole. No field of another order can
share the PREV slice, which is why a record takes five slices rather than
four 32-bit ones. The following table gives the layout.

.. table:: Order record

   ======= ======== ==============================================================
   Slice   Bits     Fields
   ======= ======== ==============================================================
   NEXT    31:0     next slot [31:17], side [16], level [15:8], local instrument [7:0]
   PREV    63:32    previous slot [46:32], bits 63:47 unused
   QTY     95:64    open quantity [95:80], visible remaining [79:64]
   ID      127:96   generation [119:112], display quantity [111:96]
   OWNER   159:128  session [151:140], firm [139:128]
   ======= ======== ==============================================================

The head of a level has its previous link pointing to itself and the tail
has its next link pointing to itself. An unlink therefore knows from the
record alone whether the order is a head, a tail or alone, and which
neighbour links to write. A level entry holds head slot, tail slot, visible
total and hidden total (15, 15, 32 and 32 bits). The visible total is the
sum of the visible remainders, and the hidden total the sum of open minus
visible. A level row of the RAM is addressed by local instrument, side and
level bits [7:2].

Slots come from a never-used counter (slot 0, 1, 2 and so on with
generation 0) until every slot has been used, then from the head of the
free-slot queue. A freed slot enters the tail of the queue with its
generation plus one. The queue keeps its oldest entries in the head group
and its newest in the tail buffer, and moves five entries per RAM access
between them. When the head group is empty and words wait in the RAM, an
add waits for the refill one or two cycles and never takes a slot from
elsewhere, so allocation follows the command sequence only. An IOC or FOK
order takes a transient ID ``{1, LANE, count}`` from a 23-bit counter and
holds no slot.

Commands
========

Schedule
--------

A command is taken from the command FIFO in the last cycle of the
command before it. The following table gives the cycles of each command,
counted from the cycle after it is taken, with the book RAM accesses of
each cycle. Record and level writes are posted and reach the RAM in a later
idle cycle of their bank.

.. table:: Command schedule

   ================== ===== ==================================================================
   Command            Cycle Work
   ================== ===== ==================================================================
   Add                0     Bitmap row of the own side read, best prices of both sides read
   \                  1     Crossing and occupancy decided, slot or transient ID taken,
                            ACK. Level read when the level is occupied
   \                  2     Occupied level: record written with the old tail as previous
                            link, valid flag set, next command taken. Empty level: record
                            and level written, bitmap bit set, best price updated, LEVEL
   \                  3     Occupied level, in the trailing stage: old tail's next link
                            written, level written, LEVEL
   Cancel             0     Record read, valid flag row read
   \                  1     Record and valid flag captured, order checks compared
   \                  2     Stale and owner checks. Level read and instrument table read,
                            first link written, valid flag cleared, slot queued for reuse.
                            An order alone at its level clears its bitmap bit and reads
                            its row, whose search gives the next best price when that
                            level was best
   \                  3     Second link written for an order in the middle of its level,
                            CANCELLED, next command taken
   \                  4     Trailing stage: level written, LEVEL, best price updated
   Kept replace       0-1   As a cancel
   \                  2     Checks, QTY slice written, level read, REPLACED
   \                  3     Next command taken. Trailing stage: level written, LEVEL
   Moved replace      0-3   As a cancel, without freeing the slot. In cycle 3 the own row
                            is read at the new level
   \                  4-5   As add cycles 1 and 2, with the same order ID and slot
   Crossing add       1     ACK, first opposite level read, sweep started
   Phase              0     Waits for the trailing stage, then writes the phase flag of
                            its instrument (``match`` gives OPEN). No event
   Tops check         0     Taken in place of the end of a message that may have moved a
                            best level of an instrument in a relation, or that meets
                            ``dirty`` high. Trailing stage runs
   \                  1-2   Decision once the implied unit reports ``settled``: cycle 1,
                            or 2 after a trailing stage write. ``dirty`` low ends the
                            message. Otherwise, once the step before has ended, a step
                            without a fetch is started beside the next command, which is
                            taken in the same cycle, and a step with a fetch follows
   Tops step          0     ``tops_start`` with ``tops_owns``, only for a step with a
                            fetch. The implied unit owns the level read port, the best
                            lookup and the event path
   \                  n     ``tops_done`` ends the message and takes the next command
   Quick step         0     ``quick_arm`` in the cycle of the last book write of a message
                            that ends as without relations (see below). The next command
                            may already be running
   \                  2     The implied unit starts the step beside the next command, or
                            once the step before has ended
   ================== ===== ==================================================================

An add or replace of an instrument in a relation looks up the best implied
price opposite its side beside the real best prices (cycle 0 of an add,
cycle 3 of a moved replace, and cycles 0 and 1 of a replace for its
post-only check). An add crosses when either price reaches its level, an
FOK only on the real one. A sweep that starts on implied liquidity alone
reads no level in cycle 1. An uncross writes the phase flag of its
instrument as OPEN when it ends. A message needs the tops check when it
holds a command on an instrument in a relation that may move a best level
(a crossing add, an add in OPEN that rests at or better than the best of its
side, a cancel or replace, an uncross), a phase command, or a mass cancel
while any relation exists. Every other command keeps the release schedule,
including an add of an instrument in a relation that rests behind its best,
which issues every 3 cycles.

Two kinds of message skip the tops check: a non-crossing add in OPEN that
rests at or better than its best without a replace, and a cancel that
leaves the best price of its side in place. Each must be the only command
of its message that may move a best level. Such a message changes only
the best price or best-level total of its own instrument, so its tops can
change only in the slots of that instrument's relations. It ends at the
cycle of the release schedule and arms a quick step (Tops step), so the
next command is taken before the implied unit has seen the write.

The sweep reads the head record of the best opposite level and takes two
cycles for each fill: one to read the next record and one to fill against
it. The occupancy row is read beside every record and the next level is
held in a flop, so the first fill at the next level comes four cycles
after the last fill at the previous one. The row is read whether or not the
record is the tail, because the tail compare on the RAM word would come too
late for the enable of the row registers. An
iceberg whose visible part is used up while other orders wait behind it
moves to the tail of the level with three record writes over three cycles.
At the end of the sweep the remainder is cancelled (IOC, FOK or
STP_AGGRESSOR) or rests as a non-crossing add from cycle 2.

Implied fills
-------------

A sweep that is not an FOK also takes implied liquidity from
``hsm_implied``. The sweep shows the aggressor's local instrument and side
on ``cand_instr`` and ``cand_side`` and receives the best implied candidate
of the opposite side as a level of the aggressor's band, with its two
sources in the order of their fill events. The unit registers the slot
that matches ``cand_instr``, so the candidate follows a new instrument one
cycle later. The sweep therefore drives ``cand_instr`` from ``look_instr``,
which the command engine holds from the cycle it takes the command, one
cycle before the aggressor registers load. An implied fill never changes
the aggressor's book and a real fill never changes a source, so implied
fills come in runs at the boundaries of real levels. A run starts before
the first real level and wherever the sweep would move on from an emptied
real level or end there. It goes on while the candidate reaches the limit
and is strictly better than the next real level, so the real level goes
first at equal price. A sweep started with ``real_cross`` low begins with a
run and has no real level.

The implied engine ``hsm_sweep_implied`` owns the book ports during a run.
It keeps the level entry and the head record of each source in flops and
reads a missing head in the cycle after its level, through the level data.
The fill quantity comes from compares taken when the head records are
captured. A fill takes the steps in the following table. Each step emits
one event and moves only with ``go``, so the event reserve of 5 is
unchanged.

.. table:: Steps of an implied fill

   ==== ===================================================================
   Step Work
   ==== ===================================================================
   0    IMPLIED of the aggressor, remaining quantity and the book actions
        of both heads decided
   1    IMPLIED of source A
   2    IMPLIED of source B
   3    LEVEL with a total of 0 for each source level that the fill
        emptied, source A first
   ==== ===================================================================

A source level that still holds orders after a fill or a self-trade cancel
gives its LEVEL event when the run ends. The engine keeps the side,
instrument, price and visible total of such a level for each relation of
the run and each source, which is at most four levels for an outright in
two relations. A later change of the level updates its entry and emptying
it drops the entry. The run ends when the candidate no longer goes ahead
of the next real level, when the remaining quantity is used up and when
self-trade prevention stops the sweep. The kept levels then give their
events one a cycle, in ascending instrument number of the relation's
spread and source A before source B, before the real sweep reads its next
level or the sweep ends. The spread is source A of a candidate whose two
sources lie on one side (an aggressor that is the front leg) and source B
otherwise.

The record writes, level writes, slot releases and best-price writes of a
fill go out beside these steps, at most one of each a cycle and source A
before source B. A used-up head leaves its level, or moves to the tail
with three record writes when it is an iceberg with others behind it, or
shows again in place when it is an iceberg alone. A head that is only
partly filled stays in the flops. Record writes go out in the order tail
links, quantities, moved heads, then the links of new heads. A head read
waits only for the tail link and quantity writes of its own source and
goes out in the cycle of the last of them, and the next fill may go out in
the cycle of the last record write of the fill before. The order behind a
head used up whole is read in the fill cycle itself, because no write of
the fill changes its record other than its ``prev`` link, which the engine
does not read. A kept level is
written after each fill or cancel, but one cycle later after the fill of
an iceberg, whose new shown part reaches the level then. A level emptied
by a fill clears its bitmap bit and reads its row in the fill cycle, and a
second emptied level or one emptied by a cancel does so in the next cycle,
ahead of the level writes. The new best level from the row search is
written to the best price and read at once, and it is kept if the next
candidate names it. The last LEVEL event of an emptied level takes the
next candidate in its own cycle once the candidate is trusted.

The candidate reflects a book change ``CAND_LATENCY`` cycles later, so a
new candidate is taken no earlier than two cycles after the engine wrote
the best price of a source. The trailing stage of the command before runs
a cycle ahead of the start, so the candidate is taken in the cycle after
the start. The levels that the candidate of the start cycle names are read
from that cycle on and kept when the taken candidate names them again.

Self-trade prevention compares the aggressor's firm with both heads before
the fill. Cancel-aggressor stops the sweep with nothing filled.
Cancel-resting cancels each same-firm head (CANCELLED with reason
STP_RESTING), source A first, each followed at once by LEVEL when it
empties its level, and the run goes on. Cancel-both does the same and then
stops.

The following table gives the cycles of implied fills without event
backpressure, as the tests ``sweep_implied`` and ``sweep_lane_implied``
measure them.

.. table:: Implied fill cycles

   ====================================================== ======
   Interval                                               Cycles
   ====================================================== ======
   Start of a sweep without ``real_cross`` to the first   5
   implied fill
   Start to the first implied fill ahead of the first     6
   real level
   Fill to fill, both levels kept, one or both heads used 3
   up whole
   Fill to fill, iceberg shown again alone at one head    3
   Fill to fill, iceberg moved at one head                4
   Fill to fill, icebergs moved at both heads             6
   Fill to fill, level of source A or source B emptied    5
   Fill to fill, both levels emptied                      6
   Real fill to the implied fill after its level          6
   ====================================================== ======

A crossing add therefore gives its first implied fill 2 cycles later than
its first real fill would come. A fill at kept levels gives three events
and the lane passes one event a cycle, so it takes 3 cycles. A moved
iceberg costs its three record writes on the one record write port, and
an emptied level waits for its new best price to reach the candidate.

Forwarding
----------

Neighbouring commands meet on the same state in the places listed below.
Each has a fixed outcome.

* Record and level RAMs. A read returns the RAM word merged with the queued
  writes of its address, so it sees every write posted up to and including
  its own cycle. A write posted in the same cycle as a read of the same
  slot is seen by that read.
* Slot valid flags. A set or clear is held for one cycle in a pending
  register. Both row reads see it, and the flag read also sees a change
  requested in its own cycle.
* Occupancy bitmaps. A bit write is held for one cycle in a pending
  register before it reaches its row, so the late write request drives no
  row enable. Every row read forwards the pending write. The occupancy bit
  of a row read also forwards a bit written in the same cycle. The row
  itself and the next-level search see the row before that write. They meet a write of the same row only when a cancel
  empties a best level and searches from it, and that level is left out of
  the search. A checker asserts that no other write meets a row read.
* Best prices. The lookup forwards a best price written in the same cycle,
  which happens when the trailing stage of a cancel updates the best price
  while the next add looks it up.
* Free-slot queue. A command frees its slots before the next command
  allocates, and a freed slot is visible to the allocation of the next
  command at any spacing. An add that frees its own slot after a full fill
  does so as the last step of its message.

The tops of a message are computed from the book exactly as the message
left it. A tops step with a fetch keeps the next command out until it ends,
and any other step holds the book writes of the next command until it has
read its sources (Tops step). A quick step holds them from the cycle after
its arm, which is the first cycle in which the next command could write. A checker asserts that no command is taken
while the implied unit owns the ports, that no book write of an instrument
in a relation comes during such a step or before a source read of the
other kind, and that every step starts on a settled unit.

The trailing stage runs only beside the first cycle of the next command,
which neither writes nor emits events. A checker asserts this.

Event order
-----------

Every message ends with an event whose ``last`` bit is set. Events wait in a
one-entry hold register until the next event arrives or the command ends,
so the final event of a message is marked ``last`` when the command ends,
including a mass cancel whose length is not known in advance. A command
with ``last`` set that gives no event produces one ``EVT_NONE`` event with
``last`` set. The uncross commands of a walk carry no end mark, so the
event that ``CMD_END`` marks is the last event of the walk, and the walk
ends with ``EVT_NONE`` only when none of its uncrosses gave an event. The order of events within a message is the one that the
interface specification gives. The following table lists the events and the
fields that each carries. Fields not named are zero.

.. table:: Lane events

   ============= ===================================================================
   Event         Fields
   ============= ===================================================================
   ACK           side, instrument, session, order ID, quantity, client ID
   REJECT        reason, and side, instrument, session, order ID, quantity and
                 client ID copied from the command
   FILL          side, instrument, session, order ID and client ID of the
                 aggressor, quantity, leaves (aggressor open after the fill), price
                 (``base + level``), contra session, contra order ID, contra leaves
   CANCELLED     reason, side, instrument, session and order ID of the order,
                 quantity cancelled, client ID of the command for REQUESTED, IOC,
                 FOK and STP_AGGRESSOR, zero for STP_RESTING, MASS and KILL
   REPLACED      side, instrument, session and order ID of the order, new open
                 quantity, client ID of the replace
   LEVEL         side, instrument, price (``base + level``), visible total
   AUCTION       instrument, price (uncross or reference price), volume in
                 quantity, surplus side, imbalance in client ID bits 31:0
   Uncross FILL  ``auction`` set, side 0, instrument, session, order ID and
                 leaves of the bid, quantity, price, contra session, contra
                 order ID and contra leaves of the offer, client ID 0
   NONE          ``last`` only
   ============= ===================================================================

An add that would cross and is post-only is rejected with POST_ONLY before
the free-slot check, so a post-only order that would cross is never
rejected with NO_FREE_SLOT. A cancel or replace is checked for a stale ID
first, then for ownership, then, for a replace, for the instrument.

Replace of an iceberg
---------------------

A replace never changes the display quantity of an order. The shown part
after the replace depends on whether the order keeps its place. The
following table gives the rule, with an iceberg of display quantity 10 and
open quantity 50 of which 3 are still shown as the example.

.. table:: Shown part after a replace

   ============ =========================================== ==========================
   Case         Shown part                                  Example
   ============ =========================================== ==========================
   Kept place   min(shown part before the replace, new      New quantity 40 shows 3,
                quantity)                                   new quantity 2 shows 2
   Moved        min(display quantity, open quantity left    New quantity 40 at another
                after its fills)                            price shows 10
   ============ =========================================== ==========================

The shown part of an order that keeps its place is not refreshed to the
display quantity, because that would add displayed quantity ahead of the
orders queued behind it, while an ordinary refresh goes to the tail. A
moved order rests as a new add does. The hidden part is the open quantity
less the shown part in both cases, and an order with display quantity 0
shows its whole open quantity.

Mass cancel and kill
--------------------

A mass cancel reads the valid flags one 128-slot row at a time and jumps to
the next aligned group of four slots that holds an order. The four slots of
a group sit in different banks, so their records are read in one cycle and
compared with the target session or firm (a kill compares the session).
The next group is read while the current one is compared, so a group
without a match costs one cycle, and a group read beside a match is read
again later. Each match is read again and
cancelled with the cancel sequence, in slot order, because the cancel
before it may have moved its links. The lane takes no other command until
the scan has ended, so the orders of other sessions keep their places.

A scan costs two cycles for each 128-slot row and one for each group of four
slots that holds an order, plus the cancel sequence of every match. No
event leaves the lane between matches. A scan without a match over a full
store of 128 slots or more therefore keeps the lane silent for
17 × ``LANE_SLOTS`` / 64 + 2 cycles (1,090 cycles at 4,096 slots), and the
next command waits behind it. A testbench that judges the engine drained
from quiet outputs must wait longer than that.

FOK pre-check
-------------

An FOK order is acknowledged and then checked before any fill. With STP
none, the pre-check reads the opposite occupancy row, keeps the levels
between the best opposite level and the limit, and reads the lowest such
level of each bank, four levels per cycle, adding their visible and hidden
totals in a pipelined adder tree of one adder a stage. The comparison of
the sum with the quantity takes one more cycle. With an STP mode it walks the resting
records in price-time order, reading one record every three cycles, and
applies the self-trade rule of the interface specification. The order is
cancelled with reason FOK and no fill when the sum falls short.

Uncross
-------

``CMD_UNCROSS`` runs the opening uncross of one instrument in three steps:
the level totals are gathered and handed to the price search, the auction
event is emitted, and the volume is allocated head against head. The
uncross engine owns the book ports for the whole command.

The gather reads the offer row and then the bid row of the instrument
(cycles 0 and 1) and starts the price search in cycle 2. The offer pass
then visits, in ascending order, every quad of four levels that holds an
offer, and the bid pass visits, in descending order, every quad that holds
an order of either side. A quad is picked from a pending-quad flop vector
by a priority tree, read from the four level banks in the next cycle
(only the banks whose level is occupied on the side of the pass, and no
read at all for a bid-pass quad without a bid), captured, and summed to
33-bit visible plus hidden totals in a fourth cycle. An eight-entry FIFO
decouples this pipeline from ``quad_ready``. A quad is picked only while
the FIFO has an entry for every quad in flight, because the merged RAM
data is valid for one cycle only. Each pass ends with a ``side_end``
token. One quad is read per cycle, so the search is fed at its full rate.

When the search answers, the engine emits ``EVT_AUCTION`` with the
uncross price ``base + price_level``, the volume in ``quantity``, the
surplus side in ``side`` and the imbalance in ``client_id[31:0]``. Without
a cross the event carries the reference price and zeros, and the command
ends there.

The allocation keeps the level entry and the head record of the current
level of each side in flops. The first levels are the best prices. The
fill quantity is the smaller of the two shown parts and the volume left,
and the comparisons that choose it are taken in the cycle that captures a
head record, so the fill cycle needs one subtraction a field. Each fill
gives one ``EVT_FILL`` with ``auction`` set, the bid in the main fields and
the offer in the contra fields, the uncross price and client ID 0. A head
whose shown part is used up then takes one of the actions in the following
table, bid side first.

.. table:: Uncross actions on a used-up head

   ================================ ==============================================
   Case                             Action
   ================================ ==============================================
   Open quantity 0, others behind   Next order's previous link written, valid
                                    flag cleared, slot freed, next head read
   Open quantity 0, alone           Valid flag cleared, slot freed, bitmap bit
                                    cleared, row searched for the next level,
                                    best price written, LEVEL with total 0
   Hidden quantity left, alone      Shows ``min(display, open)`` again in place,
                                    no RAM access
   Hidden quantity left, others     Moved to the tail with three record writes,
   behind                           as in the sweep, next head read
   ================================ ==============================================

A head that is only partly filled stays in flops. When the volume is
allocated, each side whose level still holds orders writes its level entry
and the quantity slice of its head and emits a LEVEL event, bid side first.
Slots are freed in event order, the bid before the offer when one fill
takes both. Self-trade prevention, post-only and time in force play no
part.

The following table gives the cycles of one uncross. ``Na`` is the number
of quads that hold an offer and ``Nb`` the number that hold an order of
either side. The search part is the latency of ``hsm_auction`` from the
cycle in which the second ``side_end`` is taken to ``result_valid``, which
the auction unit specification gives as 16 cycles. The figures are checked
by ``lane_uncross_perf``.

.. table:: Uncross cycles, counted from the cycle the command is taken

   ============================================= =========================================
   Part                                          Cycles
   ============================================= =========================================
   Occupancy rows and search start               3
   Gather, up to the second ``side_end`` taken   ``Na + Nb + 8``
   Search, to ``result_valid``                   16
   No cross: auction event and end, to the next  3
   command
   Cross: result to the first fill               7
   Each fill, to the next fill                   see below
   End steps after the last fill's action        3
   ============================================= =========================================

An uncross without a cross therefore takes ``Na + Nb + 30`` cycles. The
level of the best bid is read beside the auction event, and the offer level
beside the capture of the bid head. The cycles from one fill to the next
depend on what the fill used up, as the following table gives. A fill that
ends the allocation leaves out the reads of the next heads.

.. table:: Cycles between uncross fills

   ======================================================= ======
   Fill                                                    Cycles
   ======================================================= ======
   One head leaves, its level keeps orders                 2
   One iceberg shows again alone at its level              3
   Both heads leave, both levels keep orders               4
   One head leaves and empties its level                   5
   One iceberg moves behind other orders                   5
   Both heads leave and both levels empty                  7
   Both heads are icebergs that move behind other orders,  9
   or the bid moves and the offer's level empties
   ======================================================= ======

A head that leaves or empties its level takes its action in the fill cycle,
and an offer head does so beside the level event of an emptied bid level.
The new shown part of an iceberg joins the level totals in the cycle after
its action, and a fill or an end step waits for it.
Every step that ends reads the next missing level or head at once when its
address is held in a flop. A level found by the row search of an emptied
level waits one cycle, because the search result would reach the RAM
address in the cycle it is formed. Level reads and bitmap clears of the
uncross are decoded from flops and ``go`` alone, which the checker compares
with the state machine.

An uncross with ``F`` fills takes at most ``Na + Nb + 34 + 9 F`` cycles.

An all-instruments change to OPEN sends one ``CMD_UNCROSS`` without its
end mark for every configured instrument of the lane that enters OPEN, in
ascending order, and ``CMD_END`` last. The lane runs them one after the
other. The only thing an uncross waits for is room in the event FIFO, and
the walk is the oldest message at the merger, so the lane's events drain
and the walk cannot deadlock. A walk of 256 instruments takes the sum of
the single uncrosses above. Without a cross every uncross takes at most
``64 + 64 + 30`` cycles, so 256 of them take at most 40,448 cycles, and an
uncross with ``F`` fills adds at most ``4 + 9 F``. The test ``lane_uncross_walk`` runs one walk
over 256 random crossed books of 60 orders each at the full size with 70%
event readiness and random command spacing, in 53,294 cycles.

Implied Unit
============

``hsm_implied`` keeps the lane's copy of its spread relations, the phase of
every instrument that holds a relation slot, and the best price and
best-level visible total of each of their book sides. From these flops it
gives the command engine and the sweep their implied candidates, and in a
tops step it publishes the implied tops that changed. It holds no RAM. The
relation writes and slot allocation sit in ``hsm_implied_config``, the
lookup and candidate selects in ``hsm_implied_look`` and the tops step in
``hsm_implied_tops``. The checker ``hsm_implied_chk`` is bound to the unit.

Slots
-----

A lane has 64 slots. A relation write (``cfg_relation``) gives its spread,
front and back a slot each. A leg that already holds a slot keeps it, and
any other member takes the lowest free slot. A removal frees the spread's
slot and the slot of each leg that is left in no relation. An add takes two
cycles for each member and one for the links after the cycle of the write,
so it is done when the next relation write comes 8 cycles later. A removal
takes three cycles after the write, to match the links, drop them and
move the ranks. ``related`` is set for every instrument
that holds a slot. A slot that is taken starts closed, with its book
unknown and its last published tops none. The following table lists the
state of a slot.

.. table:: Slot state

   ==================== ======================================================
   Field                Content
   ==================== ======================================================
   Instrument           Local index, instrument number, rank by instrument
                        number among the used slots, phase
   Links                Up to two relations, each with its sources A and B
                        (local index, slot, instrument number and band
                        base), offset C, role, the phase of both sources,
                        activity and mark
   Own book             Best price, best-level visible total and their known
                        flags, per side
   Source copies        Best price of both sides of A and B of each link
   Candidates           Best implied price of each side and its link
   Last published top   Exists, level and quantity, per side
   ==================== ======================================================

Each slot holds its own copy of the best prices, instrument numbers and
bases of its sources, so a candidate is formed from the flops of its slot
and the sweep candidate is one select of those flops. For an instrument
without a slot the candidate sources read zero. The sources follow the order of the fill events. The
following table gives them with the implied level of a side, where A is
taken on the side of the target.

.. table:: Sources of a link

   ============ ========== ========== =================== ===================
   Target       Source A   Source B   Side of B           Level
   ============ ========== ========== =================== ===================
   Spread       Front      Back       Opposite            A − B + C
   Front leg    Spread     Back       Same                A + B − C
   Back leg     Front      Spread     Opposite            A − B + C
   ============ ========== ========== =================== ===================

A relation is active while all three members are open. The phase writes of
the engine set the phase of an instrument that holds a slot and are ignored
for any other. A change of activity marks the relation and sets the six
source sides unknown, so the next tops step fetches them.

Book copy
---------

The unit watches the ladder port after the book mux and so sees the writes
of every engine. The following table gives the rules for one book side.

.. table:: Book copy updates

   ================================ =========================================
   Seen on the port                 Effect
   ================================ =========================================
   Best write                       Sets the best. A new level or a change
                                    to empty leaves the total unknown (zero
                                    when empty)
   Level write to the best level    Sets the total, after a best write of
                                    the same cycle
   Read data of the best level      Sets the total, one cycle after a read
                                    that was made (``read``, or
                                    ``read_occupied`` with ``row_occupied``)
   ================================ =========================================

Writes and reads of instruments without a slot load no register, so traffic
without relations leaves the unit still. A change of the best price or total
of a source of an active relation marks that relation in its three slots.
``dirty`` is high while any relation is marked. It rises two cycles after a
book change on the port and one cycle after a phase write. ``settled`` is
high when no change seen on the port is still on its way to the marks and
candidates: two cycles after a write or a phase write, and three after a
read, when no other change came meanwhile. The command engine asks for it
before every tops step.

Candidates
----------

The candidate of a slot side is the better implied price of its active
links. A price exists when both sources are non-empty and the level lies in
0 to 255. At equal price the link whose spread has the lower instrument
number is taken. The candidates are registered, and ``look_*`` and
``cand_*`` are selects of those registers. They reflect every book change
seen on the port two or more cycles earlier (``CAND_LATENCY``). The side of
``look_side`` and ``cand_side`` is that of the aggressor, and the
candidate lies on the other side. For a buy aggressor it is the implied
ask, and a lower level is better. After an activation the candidates of
the relation are valid once the tops step that follows it has fetched its
sources.

Tops step
---------

``tops_start`` starts the step in the cycle after the command engine has
found the unit settled with ``dirty`` high. The first slot and the first
fetch are chosen in the cycle before, which is an idle cycle or a cycle
after the last slot read of the step before. The step fetches every
unknown side of the marked relations. One best lookup through
``fetch_instr`` serves both sides of an instrument, and a side that is not
empty then reads its level with ``fetch_read``. The step then takes the
slots of the marked relations two a cycle, lowest instrument number first
by the rank that each relation write keeps. Prefix flags over the ranks
(at least one and at least two pooled ranks below) pick the two lowest in
one cycle, and two read lanes select their slots side by side. Each lane
forms the bid and the ask of its slot together, with both relations of an
outright combined and their quantities summed at equal price, and compares
both with the last published tops. A slot marked
only because its own book changed is not formed again, because its own
tops do not read its own book. Changed tops leave in the cycle after their
compare, two to an ``EVT_IMPLIED_TOP`` event, paired with tops left
waiting in a 16-entry queue, and only in cycles with ``go``. The last
event of a step may carry one top. ``tops_done`` pulses with ``go`` in the
cycle after the last compare once every top has left, which may be the cycle
of the last event.

A quick step needs no request and no marks. The command engine arms it
with ``quick_arm`` in the cycle of the last book write of its message and
names the instrument of that write on ``quick_instr``. The unit lists the
slots of the relations of that instrument from the relation copy two
cycles ahead, which are the only slots whose tops the write can change,
and keeps the list at the arm. The list is formed from ``quick_instr`` as
it stands two cycles before the arm, so the engine must name the
instrument from that cycle on. The command engine does, because it holds
the instrument of the command while the command runs. The step starts two cycles after the arm,
when the copies hold the write, or in the cycle after the done cycle of
the step before, and then runs as a step beside the next command over the
listed slots. It fetches nothing, because such a message never leaves a
best level without its total. Its start clears the marks, which by then
hold those of its own write. A write in the cycle of the last slot read
may arm the next quick step.

A step that has a fetch to make (``tops_fetch``) is started with
``tops_owns`` and owns the level read port, the best lookup and the event
output to its end. The book must not be written during it, and it clears
the marks in its done cycle, which drops the marks of its own fetches.

Any other step runs beside the next command, which the command engine
takes in the cycle in which it asks for the step, or in the cycle that
ends the message of a quick step. Only an add, cancel or replace is taken
while the step still has slots to read. The step reads
only the unit's copies of the best prices and best-level totals, and a
book write reaches them one cycle later. The following writes of the next
command therefore wait, so that the tops read the book as the message left
it.

* A write of the current cycle (an add at an empty level, or a crossing
  add that starts the sweep) waits while ``tops_hold`` is high. It falls
  in the cycle of the last slot read.
* A state whose first write of a level or best price comes one or two
  cycles later (the append of an add to an occupied level, and the checks
  of a cancel or replace) waits while ``tops_hold_next`` is high. It falls
  one cycle earlier than ``tops_hold`` when the next read is the last and
  the tops queue has room for the tops of both cycles, so neither read can
  wait.

Both holds are high from the cycle after a quick arm to the start of its
step, and in the start cycle of a step asked for by the command engine.

Writes of records, valid flags and bitmap rows are not read by the step
and do not wait. The step clears the marks in its start cycle, because the
next command may mark slots again before the step ends. The last entry of
a message whose step runs beside the next command carries a step mark in
the eight-entry event queue of ``hsm_matcher``, or takes the mark alone
when it has no event. Once that entry has left, the step has the event
output to itself until its done cycle closes the message, and the entries
of later commands wait in the queue. The engine moves on only while the
queue has 5 free entries. The next step waits for the step before to end,
and may start in the cycle after its done cycle, so at most two marks are
out: a running step and a quick step armed behind it. A tops check waits
until no mark is out.

The following table gives the cycles of a step from the ``tops_start``
cycle with ``go`` held high.

.. table:: Tops step

   ======== ============================== ======================================
   Phase    Cycles                         Work
   ======== ============================== ======================================
   Fetch    1 a side, from cycle 0         Level read of a marked side whose best
                                           is known and whose total is not
   \        2 for the first side of an     Best lookup of both sides, then best
            unknown best, 1 for the other  written and level read. No lookup is
                                           made in cycle 0
   Settle   1                              After a fetch that read a level
   Slots    1 for two slots                Slots with a changed source or
                                           activity, or the listed slots of a
                                           quick step, by ascending instrument
                                           number
   Tops     2                              Tops formed and compared. Changed tops
                                           leave two to an event, and the last
                                           compare gives ``tops_done``
   ======== ============================== ======================================

A change of the best of an outright in two spreads marks five slots and
changes four tops, and its step takes 4 cycles without a fetch
(``implied_cycles``). A cancel that empties that best reads the new best
level once and takes 6. The activation of two relations with ten level
reads takes 24.

As a quick step, the step of an add or cancel at the best of such an
outright starts two cycles after the book write and reads its four slots
in two cycles, which ends before the next command of the same kind
writes. Such commands therefore keep the release schedule and issue every
4 cycles, the four events of each message (ACK or CANCELLED, LEVEL and two
of tops) filling the event output (``top_implied_figure_hot``).

Checker
-------

``hsm_implied_chk`` holds the assertions of the following table. Each rule
on the handshakes and the state is also written as one clocked expression
over registered history (``f_`` and the same name), the form that the
proof flow reads.

.. table:: Assertions of hsm_implied_chk

   ===================== ====================================================
   Assertion             Rule
   ===================== ====================================================
   ``a_cfg_spacing``     Relation writes at least 8 cycles apart
   ``a_cfg_idle``        A relation write only while the unit is idle
   ``a_start_idle``      A step starts only after an idle cycle or a done
                         cycle
   ``a_start_settled``   No step starts in the cycle after a book write of
                         an instrument in a relation
   ``a_start_flag``      ``tops_start`` only in the cycle after ``settled``
   ``a_start_no_fetch``  A step without ``tops_owns`` has no fetch to make
   ``a_quick_arm``       No quick arm while one waits, other than in its
                         start cycle
   ``a_quick_alone``     No ``tops_start`` while a quick step is armed
   ``a_owned``           ``tops_owns`` steady for the whole step
   ``a_hold_free``       No ``tops_hold`` during an owned step
   ``a_hold_step``       ``tops_hold`` only during a step or an armed quick
                         step
   ``a_hold_next``       ``tops_hold_next`` only with ``tops_hold``
   ``a_hold_first``      ``tops_hold`` low in the done cycle, unless a quick
                         step is armed
   ``a_no_book_write``   No book write of an instrument in a relation during
                         an owned step or while ``tops_hold`` is high
   ``a_read_unwritten``  No source read of a step after a book write of an
                         instrument in a relation in the same step
   ``a_lookup``          The best lookup driven by ``fetch_instr``
   ``a_emit_go``         Events only with ``go``
   ``a_emit_kind``       Events of kind ``EVT_IMPLIED_TOP`` without ``last``
   ``a_emit_none``       A top of none has level and quantity zero
   ``a_pair_order``      The two tops of an event in order
   ``a_step_order``      Tops of a step in ascending instrument number, bid
                         before ask
   ``a_fetch_owned``     ``fetch_read`` only in an owned step
   ``a_done_go``         ``tops_done`` only with ``go``
   ``a_done_alone``      ``tops_done`` in a cycle with no fetch
   ``a_done_once``       ``tops_done`` for one cycle, then idle or a new start
   ``a_clear_done``      Marks cleared only at the end of an owned step or
                         the start of another
   ``a_quiet``           ``quiet`` only when settled, without marks and step
   ``a_dirty_marks``     No fetch to make while ``dirty`` is low
   ``a_related``         ``related`` in step with the used slots
   ``a_ranks``           Slot ranks in instrument order after each relation
                         write
   ===================== ====================================================

Flops and timing
----------------

The slot count is the parameter ``SLOTS`` of ``hsm_implied``, 64 by
default, which the lane keeps. A layout can build the unit with fewer
slots (8, with 64 lane instruments, is linted and simulated). The slot
index, the ranks and every per-slot array follow ``SLOTS``, but no port
width depends on it. ``related`` stays ``MAX_LANE_INSTR`` bits wide, with
the bits above ``LANE_INSTRUMENTS`` held at zero, and the local index,
level, total and event fields of both interfaces keep their package
widths. A unit with fewer slots than the register block allows must not
be given more slots' worth of relations, because only the register block
refuses a relation write.

The unit was synthesized alone at full size (256 lane instruments, 64
slots) with ``syn/hsm_unit.sdc`` by ``make synth SYNTH_UNITS=hsm_implied:4``.
The following table gives its figures for one instance.

.. table:: Synthesis of hsm_implied at full size

   =========================== ==============================================
   Figure                      Value
   =========================== ==============================================
   Cells                       306,389
   Flops                       38,660
   Slack before repair         −92 ps on 319 endpoints, from the
                               ``best_write_instr`` port of the book
                               monitor into the best-level totals
   Slack of the layout         +9 ps, from the ``look_instr`` port to the
   estimate                    ``look_level`` port
   =========================== ==============================================

The layout estimate meets, which is the pass criterion of ``make synth``.
Alone, the unit takes ``best_write_instr`` at the arrival of its port
budget. In the lane the book mux picks it by the owner flags, and the
totals fail before repair only on the late write enable. The whole lane is given by ``make synth`` in the README, and the paths that
still fail before repair in the whole engine are listed under ``make
synth-onelane`` in ``dv/known_issues.txt``.

Most of the flops hold per-slot copies (source best prices, instrument
numbers and bases of every link, best-level totals and last published
tops), which keep 64-way selects out of the candidate and tops paths. The
architecture plan estimated about 9,300 flops for the totals and last
published tops alone, which are 9,344 here.

Before repair, synthesis times nets by their fan-out alone and leaves them
unbuffered, so the late book ports must reach the slots through few wide
nets. The following measures shorten these paths without adding a cycle
to any latency.

* A best write is compared with the instrument of every slot and source
  twice, once on the book port and once on the fetched update, and the step
  state picks the result. No select lies between the port and the compares.
* The best and source copy registers load on every hit, also with their
  own value, so no value compare is in their enables. In each slot side the
  held total is compared with the written, the read and a zero total ahead
  of the late hit flags, which then pick one compare result, and the total
  register loads only on a level write, a level read or a cleared best.
* The change flags of the port are the hits of the cycle before, masked by
  the registered change of the slot, so the late change feeds one flop a
  slot and no flag enable.
* Whether a level write or read is at the new best is decided once for the
  unit, with one flag per side.
* The dirty flag reduces the next marks twice, as they stay with and
  without a clear, and the late ``marks_clear`` of the tops step picks one
  of the two results.
* The slot list of a quick step loads in every cycle, with no enable formed
  by comparing the new list with the held one.
* Each link holds its offset with the sign of its leg (``link_bias``, 13
  bits), so that ``link_front`` selects only the second source ahead of the
  adder.
* The candidate registers load while the candidate is valid or a link is
  active, an enable taken from flops.
* Each read lane compares every candidate top with the last published one
  beside the quantity sums, the summed quantity by a test without a carry
  chain, and registers a change flag, so the tops queue and the event output
  start from flops. Every changed top is written at the queue tail and the
  head steps over the tops that leave at once, which keeps ``go`` off the
  entry writes.
* The implied price of each link is formed in one carry-save stage and a
  prefix adder (``price_sum``), because inside the lane synthesis built the
  written sum of three operands as a ripple chain of full adders.
* The tops step takes its two heads as one-hot ranks from prefix flags of
  at least one and at least two marked ranks below, with no adder, and the
  pool count as a thermometer to five (``hsm_implied_pick``). The heads
  read their slots from a rank-to-slot table formed from the ranks. The
  quantity sums of two links use a prefix adder, because synthesis builds a
  written ``+`` there as a ripple chain, which missed the clock before
  repair.

The same text always gives the same netlist, but any edit of the unit
draws its cells anew, and edits elsewhere in the unit have moved the
candidate, tops, totals and dirty-flag paths by up to 100 ps either way
before repair. Every edit of the unit therefore needs ``make synth``
again.

Tests
-----

The testbench ``tb_implied`` drives relation writes, phase writes and a
book stream from its own book, runs tops steps with random ``go``, and
compares every candidate and every emitted top with a model written from
the implied price table. Half of the steps without a fetch run without
``tops_owns``. In the random tests such a step may take a level write at a
best level once ``tops_hold`` is low, and its tops must still be those of
the book at its start while the next step publishes the change. Every
tops event and done pulse outside a step fails the test, and so does a
done pulse without ``go``. The wide and quick tests draw the instrument
numbers at random, so the rank order differs from the local and the
write order, and each checks that its stimulus reached the slot counts and
the full tops queue it was written for. A step without a fetch that still
owes more than 20 tops after 40 cycles has passed a full queue, because
with room in the queue it would have read all 64 slots by then. The
following table lists the tests.

.. table:: Implied unit tests

   ==================== =====================================================
   Test                 Content
   ==================== =====================================================
   ``implied_directed`` Hand-computed tops and candidates of one relation,
                        offset −15 and saturated offsets, band edges 0 and
                        255 and one level outside, an outright in two
                        relations (better price, summed equal price, tie
                        order), activation and deactivation, fetched totals
                        after a best write without level write, reads that
                        give the total, and six fetches at every activation
   ``implied_slots``    21 relations and a 22nd that takes the 64th slot,
                        removal and reuse up to 64 slots again
   ``implied_random_*`` Random book operations, phase changes and relation
                        writes on 64 instruments in strips, 3,000 steps on
                        seeds 1 and 2 and 12,000 on seed 3
   ``implied_full_*``   The slot test and 3,000 random steps at 256 lane
                        instruments
   ``implied_cycles``   Cycles of the tops step for a best change of an
                        outright in two spreads (at most 6) and for a cancel
                        that empties that best (at most 8)
   ``implied_wide``     A ring of 32 outrights and 32 spreads on all 64
                        slots, then random strips: steps over 3, 4, 5, 7
                        and 64 slots from best changes and activity
                        changes of 1 to every related instrument, with
                        random ``go``
   ``implied_wide_go``  The same with ``go`` held low for up to 60 cycles
                        at a time, so the tops queue fills, also at 256
                        lane instruments (``implied_full_wide_go``)
   ``implied_quick_*``  Quick steps armed back to back on the ring, each in
                        the last slot read of the step before, with full,
                        random and stretched ``go``. ``implied_quick_hot``
                        writes one leg of two spreads, ``implied_quick_mixed``
                        any related instrument, each named on
                        ``quick_instr`` two cycles before its arm
   ==================== =====================================================

Flow control
============

The engine moves on from a step that writes, emits or reads only when the
event FIFO has 5 free entries, every record bank queue has 3 free entries
and every level bank queue has 2. That covers every push before the next
check, so the event FIFO and the write queues never overflow and nothing is
dropped. Every event of an implied fill and every implied top event is
pushed in a step of its own under that check, and a checker counts the
pushes since the last cycle with 5 free entries and asserts that they never
exceed 5. Event backpressure therefore stalls the engine, then the command
FIFO, then the router. A cycle that captures RAM data never stalls, because
the merged read data is valid for one cycle only.

Reset
=====

``rst_n`` clears the engine state, the FIFOs, the write queues, the valid
flags, the bitmaps, the best prices, the free-slot queue pointers, the
never-used counter and the transient counter. The instrument table copy
must be written again after reset. RAM contents are never read without a
qualifying flag, so their value after reset does not matter.

Register Enables
================

Every register of the engines loads only in the states that write it, and
a control flag loads only when its value changes. The following table gives
the enables of the wide registers. An idle lane therefore loads none of its
engine registers.

.. table:: Register enables

   ====================== ===================================================
   Registers              Enable
   ====================== ===================================================
   Matcher aggressor      Add lookup, moved replace
   Matcher slot and ID    Slot or transient ID taken, moved replace
   Remaining quantity     Add lookup, moved replace, end of the sweep
   Resting part and price Decision cycle with ``go``
   Sweep start values     Start window (``arm``)
   Sweep head record      Record capture
   Sweep level            Level capture, fill, iceberg refresh
   FOK sums and rows      FOK states that change them
   Cancel target          Order read, record capture of a mass cancel, pick
   Cancel record and      Record capture
   order checks
   Cancel scan word       Row load, next quad
   Uncross level, head    Level or record capture, fill, action of the side
   and slot of a side
   Uncross result         ``result_valid``
   Bitmap pending write   Bit write
   Row read registers     Row read
   Slot flag pending      Set or clear request
   change
   ====================== ===================================================

The sweep reads the occupancy row beside every record and the cancel reads
it for every order alone at its level, so these row reads load the row
registers more often than the search needs. The enables of those registers
would otherwise wait for a RAM compare or a best-price compare.

Performance
===========

The following table gives the measured issue intervals and access counts,
all from the test ``lane_perf`` with no event backpressure. The access
counts of this table cover the record and level RAMs only, with the
free-slot queue and instrument table accesses beside them. The table copy
is held in flops, so its read is no SRAM access. The access target counts
every SRAM of the lane, and its figures are given in the second table
below.

.. table:: Measured performance

   ====================================== ============= ============= ==================
   Quantity                               Target        Measured      Other RAMs
   ====================================== ============= ============= ==================
   Issue interval, non-crossing add       4 cycles      3 cycles      none
   Issue interval, cancel                 4 cycles      4 cycles      none
   Issue interval, replace moved          6 cycles      6 cycles      none
   Fill at one level                      2 cycles      2 cycles      none
   Fill at the next level                 none          4 cycles      none
   Book accesses, add to an occupied      none          4             none
   level
   Book accesses, add to an empty level   none          2             none
   Book accesses, cancel                  none          5 worst,      free queue 0.17,
                                                        4.17 mean     table copy 1
                                                                      (flops)
   Mass cancel scan, no match             4 slots a     3.66 slots a  none
                                          cycle         cycle
   Kill, 256 orders                       none          4.52 cycles   free queue 0.2
                                                        an order
   FOK first fill over k levels, STP none none          14 + k/4      none
                                                        cycles, 15
                                                        for one level
   ====================================== ============= ============= ==================

The test ``lane_full_mass`` fills a full-size store with 32,768 orders of
one session, kills them and fills the store again from the free-slot
queue. The following table gives the accesses per order that it prints.

.. table:: Accesses of a full store

   ============= ================ ==================
   Phase         Book accesses    Free-queue accesses
   ============= ================ ==================
   Fill          3.98             0
   Kill          5.95, scan reads 0.20
                 included
   Rebuild       3.98             0.20
   ============= ================ ==================

A kill of 32,768 orders therefore holds the lane for about 150,000 cycles.
The FOK figure counts from the cycle the command is taken to the cycle its
first fill is formed, and the test checks it against 15 + k/4 for 1, 16
and 256 levels.

The top-level test ``top_sram_accesses`` counts every SRAM access of the
lane per command, free-slot queue included. It runs on one lane of 64
instruments and 4,096 slots. Each lane RAM wrapper tells the test whether
the build maps it to macros or to flops, and the test counts the macros
alone and lists every lane RAM with its mapping and its count. The
instrument table copy is a flop array and is not counted. The test runs
each stream backlogged, then 48 adds and 60 cancels one at a time, first on
a fresh store and again once every slot has been used and slots come from
the free-slot queue. The following table gives the result. The book column
counts the record and level RAMs alone.

.. table:: Lane SRAM accesses per command

   ================================ ====== ============= ============= ======
   Command                          Target Fresh store   Reused store  Book
   ================================ ====== ============= ============= ======
   Add to an occupied level, mean   4      4.00          4.20          4.00
   Add to an empty level, mean      4      2.00          2.20          2.00
   Add, worst single command        4      4             5             4
   Cancel at an occupied level,     5      4.70          4.70          4.50
   mean
   Cancel of an order alone at its  5      1.20          1.20          1.00
   level, mean
   Cancel, worst single command     5      6             6             5
   ================================ ====== ============= ============= ======

The cancels at an occupied level are half tails and half orders in the
middle of their level, which write two links. Every fifth freed slot
writes a free-queue word, so the mean cost of a cancel meets its target
but a cancel that unlinks a middle order and spills a word takes 6
accesses. Once slots come from the free-slot queue, every fifth add reads
a word back, so the add target is missed by 0.20 on average and by one
access at worst.

The miss is accepted as a design decision. Meeting the worst case would
need a free-slot queue without RAM, which holds the 8-bit generation of
every free slot in flops (262,144 flops a lane at full size). The leakage
and clock load of those flops cost more power than the fifth of an access
a command that the RAM queue adds. The target counts every lane RAM, so
the miss stays listed among the known issues with the figures above.

The top-level test ``top_hot_instrument`` sends every message to one
instrument with all ports backlogged and no backpressure, and logs the
cycle in which the lane takes each command. The following table gives the
rate after the first 200 commands of each phase and the lane cycles against
the bound of 4 cycles an order and 2 a fill, with fills counted by the
reference model.

.. table:: Hot instrument

   =============================== ========= ============ ==================
   Phase                           Rate      Lane cycles  Bound
   =============================== ========= ============ ==================
   Non-crossing adds               200 M/s   3.00 a       4 a command
                                             command
   Cancels                         150 M/s   4.00 a       4 a command
                                             command
   20% crossing adds, 20% cancels  133 M/s   9,672        10,278
   =============================== ========= ============ ==================

Taken one at a time, crossing adds exceed 4 cycles plus 2 a fill by 1.4 to
2.3 cycles on average (7.35 cycles for one fill, 5 cycles over at worst).
The excess comes from the start of the sweep and from the 4 cycles that a
move to the next level costs. The mix stays within the bound because a
non-crossing add takes 3 cycles.

Timing
======

One lane at the layout size (64 instruments, 4,096 slots) was synthesized
on its own by hand, outside the make targets. The project synthesis script
ran with ``hsm_lane`` as the top, the file list ``rtl/hsm.f``, the
slow-corner libraries and macro libraries of ``make synth`` and the unit
constraints ``syn/hsm_unit.sdc`` (600 MHz, 0.3 of the cycle on each side of
a port). The following table gives the result, with ideal clocks and wires
estimated from fan-out, before any layout repair.

.. table:: Synthesis of one lane alone

   ========================= ===========================================
   Quantity                  Value
   ========================= ===========================================
   Cells                     268,712 (61,239 registers)
   RAM macros                71 of 2,048 × 39, 3 register files of
                             128 × 64
   Area                      279,049 µm²
   Worst setup slack         −64 ps, on 3 endpoints
   Total negative slack      −75 ps
   Layout estimate           Clock met with 54 ps to spare
   ========================= ===========================================

Before the write fields of the book mux defaulted to the matcher's own,
the same run missed by 13 ps on 56 entries of a record write queue
(277,361 cells, 61,189 registers, estimate met with 61 ps to spare). An
add that rests at an empty level writes its record only when the
occupancy bit shows the level empty, and the mux selected the record by
that request ahead of the bank select and the queue load enables. These
endpoints no longer fail. The three that fail now run in the uncross from
the used-up flags through a 32-bit subtraction, built by synthesis as a
ripple-carry chain, back to those flags and to ``left_done``. The same
path met in a run that differed only in how the order store reads its
pending flag change (+21 ps worst, 273,642 cells), so its slack follows
the adder that synthesis picks. The latest path of the layout estimate
runs from the write slot of a record bank queue through the merged read
data to the hidden quantity of the sweep. In the synthesis step of ``make
pnr`` (the whole engine with one lane of this size) no lane endpoint
fails before repair, the worst having 42 ps to spare, and the path from
the bank counts through the bank choice to the valid rows, once 54 ps
short, no longer exists.

The first run of the lane with the uncross missed by 165 ps on about 500
endpoints. The following table lists the paths that were shortened, each
without a change to the cycle figures of the lane.

.. table:: Timing changes of the lane

   ================================== =============================================
   Path                               Change
   ================================== =============================================
   ``go`` to the bitmap rows          Bit writes wait one cycle in a pending
                                      register, which every row read forwards
   Row address to the occupancy bit   The level is held as a group number and a
                                      decoded bit, and the bit is picked from the
                                      held row in the next cycle
   Row address                        Owner flags and an add lookup flag select it
                                      by AND-OR
   Row address of an implied clear    The source of a level clear is picked as if
                                      ``go`` were asserted, so ``go`` and the job
                                      picks stay off the bitmap row select
   Best-price lookup                  Only the trailing stage's write is
                                      forwarded, from its own flops
   Level and best-price write fields  Picked by the owner flags, so the late
                                      write requests of the engines gate only
                                      the two write enables
   Level data to the record address   The book mux takes the head slot from the
                                      level data after every other mux
   Row read enables                   Read with every sweep record and for every
                                      cancelled order alone at its level
   Uncross book requests              Level and record reads, valid flag clears
                                      and bitmap clears decoded from flops and
                                      ``go``, checked against the state machine
   Event FIFO room                    Registered from the next fill level
   Resting part, price, level price   Formed a cycle before use
   FOK sums                           Saturated at 2^16, so the adders are 17
                                      bits wide
   Level totals after a refresh       Upper half picked by the carry of the lower
                                      half, and in the uncross a cycle after the
                                      action
   Reference difference of an uncross Split over the two row cycles
   Next shown part of an iceberg      From the held record, not from the RAM word
   Kept replace deltas                Compare registered in the check cycle
   FOK range                          Registered in the row cycle
   Price search key stage             High differences formed for both borrows a
                                      stage early (auction unit specification)
   Price search low sums              Upper half picked by the carry of the lower
                                      half (auction unit specification)
   ================================== =============================================

Synthesis sizes adders and buffers to the time that is left, so a path
near the limit moves by some tens of ps from one run to the next when
unrelated logic changes.

At the full size (256 instruments, 32,768 slots) the lane was first short
by 1.5 ns before repair. The failing paths ended on the address, enable
and row-select pins of the RAM macros, whose nets reached up to 48 macros
unbuffered, and started at the occupancy bit and the level data that
decide a read. The following table lists the changes made for the full
size, again without a change to the cycle figures or the RAM access counts
of the lane.

.. table:: Timing changes for the full size

   ================================== =============================================
   Path                               Change
   ================================== =============================================
   Occupancy bit to the level banks   An add or rest read goes out under
                                      ``read_occupied`` and the ladder ANDs the bit
                                      into the bank enables last
   Valid flag of a resting order      Set in the rest cycle ahead of the occupancy
                                      bit, again with the record when the level is
                                      occupied
   Cancel checks to the level read    Stale, owner, instrument, kept-place and
                                      alone compares registered with the record
                                      capture, which a checker compares with the
                                      held record
   Queued writes to the read data     Newest hit of each slice picked from flops,
                                      so the data meets one AND-OR
   Quad sums of the uncross gather    Low 11 bits added in the capture cycle, their
                                      carry taken into the upper part in the sum
                                      cycle
   RAM macro inputs                   Address, write enable and write data gated
                                      with the row select in the RAM wrapper, so
                                      each net reaches one row of macros (3 of the
                                      48 of a level bank)
   Slot valid flag rows               Set and clear requests wait one cycle in a
                                      pending register, so every row enable is
                                      decoded from flops. Both row reads take the
                                      rows with the pending change applied, from
                                      the logic that forms the row writes
   Record write fields                The matcher's own fields are the default of
                                      the store write mux, so its late request
                                      steers no field, and the sweep's record data
                                      passes only the last mux
   Bitmap clock-gate enables          The pending bitmap row is also held as two
                                      one-hot halves, so each latch enable is an
                                      AND of two flops
   ================================== =============================================

The following table gives the full-size lane synthesized as ``make synth
SYNTH_UNITS=hsm_lane:4`` runs it, before the changes, after those up to the
RAM macro inputs, and after all of them in the ``make synth`` run of the
release tree. Slacks before repair use ideal clocks and fan-out wires, and
the estimate is the layout estimate of the synthesis log. All columns hold
the instrument table copy in flops (10,794 registers).

.. table:: Full-size lane alone

   ========================= ================ ================ ================
   Quantity                  Before           Macro inputs     Release tree
   ========================= ================ ================ ================
   Cells                     945,535          964,431          922,179
   Registers                 200,283          200,226          200,352
   Area                      1,091,116 µm²    1,088,726 µm²    1,093,628 µm²
   Worst slack before repair −1,502 ps        −17 ps           +29 ps
   Total negative slack      −2,419,564 ps    −757 ps          0 ps
   Layout estimate           Met, 4 ps spare  Met, 60 ps spare Met, 28 ps spare
   ========================= ================ ================ ================

With the changes up to the RAM macro inputs, 68 endpoints still failed by
17 ps at worst. They were flags of the slot valid rows, whose row enables
followed the set request from the matcher state through the unbuffered
fan-out of 256 rows, and seven bitmap clock-gate latches ended at zero
slack. No endpoint fails after all the changes. On the release tree the
worst path runs from the scan word of the cancel engine into the scan bits
of the order store (``scan_bits``), and the latest path of the layout
estimate runs in the uncross from ``used`` to ``left_done``. The first run
after all the changes met by 39 ps before repair and by 58 ps in the
estimate. The full-size lane was not laid out.

Layout
======

At the layout size the lane is past 40,000 cells, so ``make pnr`` lays it
out in parts, each from a flat-port wrapper in ``rtl/pnr/`` that turns the
lane interfaces into ports. The following table gives the lane layouts and
the units that each contains.

.. table:: Lane layouts

   ================ ============================= ======================================
   Layout           Top                           Contents
   ================ ============================= ======================================
   ``matcher``      ``hsm_pnr_matcher``           ``hsm_matcher`` whole: command
                                                  engine, book mux, event hold,
                                                  trailing stage and the cancel,
                                                  sweep and uncross engines
   ``order_store``  ``hsm_pnr_order_store``       ``hsm_order_store``
   ``price_ladder`` ``hsm_pnr_price_ladder``      ``hsm_price_ladder`` with 8
                                                  instruments
   ``cancel``       ``hsm_pnr_cancel``            ``hsm_cancel``
   ``sweep``        ``hsm_pnr_sweep``             ``hsm_sweep`` with the FOK sums
   ``uncross``      ``hsm_pnr_uncross``           ``hsm_uncross`` with the price search
   ``auction``      ``hsm_auction``               Price search alone
   ``implied``      ``hsm_pnr_implied``           ``hsm_implied`` with 8 relation
                                                  slots
   ================ ============================= ======================================

The command engine (``hsm_matcher_command``) and the book mux
(``hsm_lane_book_mux``) are laid out only inside the ``matcher`` layout,
because their ports are the lane interfaces of the three engines. The
layout holds the engines too, so the paths from the book mux into the
engines are routed and timed. Its ports face the order store, the price
ladder, the command input of the lane and the event FIFO, 2,644 pins with
the clock and reset, so the die is sized at 40% utilization with the pins
on M4 and M6 (horizontal) and M5 and M7 (vertical), as for the engines
laid out alone. Every port is timed with the unit budgets of
``syn/hsm_unit.sdc``.

The following table gives the result of the matcher layout in ``make pnr``
and ``make equiv`` on the release 1.1 tree.

.. table:: Matcher layout

   ========================= ===========================================
   Quantity                  Value
   ========================= ===========================================
   Cells                     62,459 after synthesis, 68,861 after layout
   Area, utilization         10,533 µm², 43%
   WC setup, hold slack      +38 ps, +62 ps
   BC setup, hold slack      +376 ps, +16 ps
   Routed nets               72,687 of 72,687
   Router DRC violations     0
   Equivalence with the RTL  Proved, 40 s
   ========================= ===========================================

The implied unit is laid out with 8 of its 64 relation slots, from the
same configuration and port budgets, because it has 269,878 cells at 64
slots and full size and 35,516 at 8 slots and 64 instruments. Every
per-slot array follows the slot count and no port width depends on it
(Implied unit, Flops and timing). On the release 1.1 tree the layout has
38,365 cells in 5,106 µm² at 53% utilization, meets WC setup and hold by
+202 ps and +75 ps and BC by +441 ps and +34 ps, has no DRC violation and
is proved equal to its RTL.

On the release 1.0 tree, before repair, the synthesis of this layout missed the clock by 224 ps on
36 endpoints. Of these, 35 start at the room inputs (``out_room``,
``store_write_room``, ``ladder_write_room``) and reach the event hold
register and the uncross registers through ``go``. A room input arrives at
0.3 of the cycle under the port budget, while inside the lane it comes from
the room flops of the bank queues and the event FIFO. The other runs from
the STP mode of the aggressor to the sweep level. Repair in layout closed
every one, and the worst WC setup endpoint of the routed layout is still
``used[1]`` of the uncross.

Verification
============

The lane testbench ``tb_lane`` drives commands into the lane and compares
every event, field by field, with a reference book written from the
interface specification. Each random test runs its command stream twice,
once with zero command spacing and no backpressure and once with random
spacing and 60% event readiness, and the two event streams must be equal.
After every run the book may not be crossed where matching is on, and the
open quantity traced from the event stream must equal the reference book,
with every fill and cancel within the open quantity of its order. The
order store has its own testbench ``tb_order_store``, which checks
allocation order, posted record writes with slice masks, quad reads, valid
flags and the scan rows against a reference store, with the free-slot queue
moving through its RAM. One phase reads the flags and scans right behind
every flag change. The following table lists the tests.

.. table:: Lane tests

   ======================== ====================================================
   Test                     Content
   ======================== ====================================================
   ``lane_basic``           Event order of rest, cancel of head, middle and
                            tail, owner and stale rejects, crossing sells and
                            IOC, market orders, call phase, end marks
   ``lane_reuse``           Slot reuse then a stale cancel, and a filled order, 300
                            IOCs, then the stale cancel of the filled order
   ``lane_exhaust``         Store of 64 slots filled, NO_FREE_SLOT, slot reuse
                            order, refills through the free-queue RAM
   ``lane_sweep``           One order on each of 256 levels swept, 200-level
                            sweeps with cancel-resting and cancel-aggressor
                            firing mid-sweep, and FOK orders over 256 levels
                            with same-firm orders in range, for each STP mode,
                            one short of the fillable quantity and exact
   ``lane_replace``         Kept place, moved order, crossing replace, zero
                            quantity, mismatch, stale, post-only, STP, shown
                            part of a replaced iceberg
   ``lane_types``           Post-only, iceberg refresh, FOK equal to visible
                            plus hidden and one short, FOK over eleven levels
                            of all four banks on both sides, FOK with every
                            STP mode, STP modes on adds
   ``lane_mass``            Mass cancel by session and firm on a sparse book,
                            no match, kill of a full store
   ``lane_mass_refill*``    Store of 4,096 and 64 slots filled from the
                            never-used counter, cancels, a mass cancel without
                            a match and adds right behind it, which take the
                            freed slots in order with generation 1. The scan
                            time is checked against the four-slots-a-cycle
                            bound
   ``lane_reset``           Four resets in mid-traffic, each followed at once
                            by new traffic
   ``lane_perf``            The figures of the performance table
   ``lane_random_*``        20,000 random commands on four instruments, with and
                            without replace, FOK, STP, iceberg, post-only and
                            mass cancel, on 256 and 64 slots
   ``lane_random_refill*``  The random stream with every option, started on a
                            store whose never-used slots are all taken, on
                            4,096 and 64 slots
   ``lane_full_*``          Full size (256 instruments, 32,768 slots): kill of
                            32,768 orders with one report each, sweeps,
                            20,000 random commands
   ``lane_uncross``         One side empty, no cross, tied volume, tied
                            imbalance with the reference inside, below, above
                            and outside the 32-bit level range, the
                            reference in the middle of the best run, crosses
                            at levels 0 and 255, hidden quantity that decides
                            the price, icebergs refreshed alone and behind
                            others on both sides, equal orders, and a walk of
                            four instruments sent back to back. The auction
                            results are also checked against hand-worked
                            values
   ``lane_uncross_exhaust`` Uncross of a full store of 64 slots, then adds
                            that take the freed slots in order
   ``lane_uncross_walk``    Full size: walk of 256 instruments with random
                            crossed books, with backpressure and spacing
   ``lane_uncross_perf``    The uncross cycle formula for eleven books, exact
                            for the search part and the fill intervals
   ``lane_random_uncross*`` The random stream with every option, with
                            instruments moving to a call phase and back
                            through single uncrosses and walks, on 256 and
                            64 slots
   ``order_store_*``        Order store against its reference, 64 and 4,096
                            slots, and a scan of two rows at 256 slots
   ``lane_relation*``       One spread relation of four instruments: phase
                            commands, uncross opening, tops after adds and a
                            best-emptying cancel, post-only add and replace
                            and FOK against implied prices, two adds back to
                            back, implied fill and a moved replace that
                            trades on implied prices, kill with tops at its
                            end, each with zero spacing and with spacing and
                            event backpressure, against hand-worked events
   ``sweep_implied*``       The store, ladder and sweep with a stand-in
                            candidate source: hand-worked implied fills, STP
                            on sources, icebergs at source heads, emptied
                            source levels, and 1,000 random sweeps against a
                            reference, with and without ``go`` held low
   ``sweep_lane_implied``   The whole lane with the implied unit, implied
                            fills against hand-worked events
   ======================== ====================================================

Limits
======

An FOK order with an STP mode skips the level totals and goes straight to
the walk of the resting records, one record every three cycles. The walk
applies the same sums and the self-trade rule, so the outcome is the same
as with the totals first, but its first fill or its cancel comes about
three cycles per resting record in range after the command, instead of
14 + k/4 cycles for k levels.
