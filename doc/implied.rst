====================================================
Hongshui-ME Matching Engine: Implied Spread Matching
====================================================

1. Design
=========

A spread instrument is a calendar spread of two outright instruments of
one lane. Buying one spread buys one lot of its front leg and sells one lot
of its back leg, and the spread price is the front price less the back
price, in the same ticks. Only spreads of two legs at a ratio of 1:1 exist.
A spread price can be negative, so band bases are signed. A spread and its
two legs form one relation.

Resting orders of two books of a relation imply liquidity in the third.
An incoming order takes implied liquidity as it takes real liquidity, in
price priority, and one implied fill trades the incoming order with the
head orders of both source books at once. The lane publishes the best
implied price and quantity of every instrument and side of a relation as
implied top updates on the market-data channel.

Each lane keeps a copy of the relations of its instruments and the phase of
each instrument in a relation, in the implied unit ``hsm_implied``. A
relation is active while all three of its instruments are OPEN, and only
active relations imply prices. Implied prices are first generation only:
they come from real orders, never from other implied prices.

Instruments in no relation behave exactly as in release 1.0, with the same
outputs, cycles and RAM accesses.

2. Spreads in the Instrument Table
==================================

2.1 Entry fields
----------------

An instrument table entry holds a kind and two links besides the fields of
release 1.0. The following table gives them.

.. table:: Relation fields of an instrument entry

   =========== ======= ============ =========================================
   Field       Width   Register     Meaning
   =========== ======= ============ =========================================
   kind        1       INSTR_INFO   0 outright, 1 spread
                       [13]
   link valid  2       INSTR_INFO   Read only. Bit 0 for link 0, bit 1 for
                       [15:14]      link 1
   link 0      10      INSTR_LEGS   Spread: front leg. Outright: a spread of
                       [9:0]        which it is a leg
   link 1      10      INSTR_LEGS   Spread: back leg. Outright: its second
                       [25:16]      spread
   =========== ======= ============ =========================================

Software writes the legs of a spread in INSTR_LEGS before the INSTR_CMD
write. The links of an outright are kept by the register block and are
never written by software. An INSTR_CMD read loads INSTR_LEGS and the link
valid bits from the entry. Every INSTR_CMD write of 2 leaves its outcome in
INSTR_STATUS.

2.2 Rules
---------

Table writes happen only while the engine is stopped. A write that breaks
a rule below completes with PSLVERR and has no effect, and INSTR_STATUS
gives the code of the first rule that failed, in the order of the
following table. An accepted write gives code 0.

.. table:: Instrument write outcomes

   ==== ============= ==========================================================
   Code Name          Write refused
   ==== ============= ==========================================================
   0    OK            none, the write was accepted
   1    RUNNING       the engine is not stopped
   6    LOCKED        the entry holds a relation (a configured spread, or an
                      outright with a link) and the write changes its lane,
                      local index, base, kind, configured flag, phase or legs,
                      other than the removal of a spread
   7    OPEN          removal of a spread while it or a leg is OPEN
   2    LEGS          new spread whose legs are equal, include the spread
                      itself, or are not both configured outrights on the
                      spread's lane
   7    OPEN          new spread written OPEN, or with a leg that is OPEN
   3    LEG_FULL      new spread with a leg that is already a leg of two
                      spreads
   4    SAME_LEGS     new spread whose two legs are already joined by a
                      configured spread, in either order
   5    SLOTS         new spread that would need more than the 64 relation
                      slots of its lane
   ==== ============= ==========================================================

A new spread is a write with kind 1 and the configured flag set to an entry
that holds no relation. A write of an entry that holds a relation and
changes only its reference price is accepted. A spread is removed by
writing its entry with the configured flag clear or with kind 0. Its legs
then drop it from their links.

Every instrument that takes part in a relation, spread or leg, holds one of
the 64 relation slots of its lane. A new spread needs one slot for itself
and one for each leg that is in no relation yet. Together the rules give
the following properties.

* Every relation lies inside one lane.
* An outright is a leg of at most two spreads, so an outright and its
  relations touch at most five distinct books.
* An outright that is a leg keeps its lane, index, base, kind and phase
  until its spreads are removed, and its phase changes only in-band.
* A relation starts and ends at a phase barrier, because a spread is
  written or removed only while none of its three instruments is OPEN.

2.3 Phases and relation activity
--------------------------------

The lane learns the phases of its related instruments in sequence order.
An instrument becomes OPEN at the end of its uncross, which every entry
into OPEN runs. An instrument in a relation that leaves OPEN sends its lane
a phase command at the barrier, for a single-instrument change and within
an all-instruments walk. Instruments in no relation see no phase command.

A relation becomes active at the barrier at which its last instrument
becomes OPEN, and inactive at the barrier at which one of its instruments
leaves OPEN. The barrier that activates a relation reads the best price and
the best-level visible total of its six book sides once, because the lane
does not follow the books of an inactive relation.

3. Implied Prices
=================

For an active relation with spread S, front leg F and back leg K, let
``l(X side)`` be the band level (price less base) of the best price of that
book side, and ``C = base(F) - base(K) - base(S)``. The following table
gives the implied prices as levels of the target's band.

.. table:: Implied levels of one relation

   ========== ============================== ==============================
   Book       Implied bid                    Implied ask
   ========== ============================== ==============================
   S (in)     l(F bid) - l(K ask) + C        l(F ask) - l(K bid) + C
   F (out)    l(S bid) + l(K bid) - C        l(S ask) + l(K ask) - C
   K (out)    l(F bid) - l(S ask) + C        l(F ask) - l(S bid) + C
   ========== ============================== ==============================

An implied price exists when both of its source sides hold orders and its
level lies in 0 to 255. The price is the target's base plus the level. Its
quantity is the smaller of the visible totals of the two source best
levels. The two sources of each entry are named in the order of the table
row, the first operand first. That order is the order of their fill
reports and level updates.

An outright in two active relations has, per side, the better of its two
implied prices. At equal price both quantities are summed in its implied
top, and in a sweep the relation whose spread has the lower instrument
number is used first.

The lane holds the offset ``C`` of a relation saturated to 12 bits signed.
A saturated offset never gives a level in 0 to 255, as no exact offset
outside -255 to 510 does.

4. Matching
===========

4.1 Sweep
---------

An incoming add, or a replace that moves and crosses, in OPEN sweeps over
its instrument's real opposite best and the implied opposite best of each
active relation of its instrument. At each step the best price is taken.
At equal price the real book goes before implied liquidity. The sweep stops
at the order's limit as before, and a market order's limit is its band
edge. A limit, market or IOC order and a crossing replace take implied
liquidity alike.

An implied fill trades the aggressor with the head orders of both source
best levels at once. Its quantity is the smallest of the aggressor's
remaining quantity and the shown parts of the two heads. Each source order
trades at the price of its own level, and the aggressor at the implied
price. The best levels and heads are taken again after every fill. A source
head whose shown part is used up while hidden quantity remains is refreshed
at the back of its level, as after a real fill.

Implied fills never change the aggressor's own book, and real fills never
change the books of the sources. A sweep therefore takes implied fills
before it starts a real level or once a real level is used up, never in
the middle of one.

4.2 Self-trade prevention
-------------------------

Self-trade prevention compares the aggressor's firm with the firm of each
source head before the fill. The following table gives the outcome when
either head belongs to the aggressor's firm.

.. table:: Self-trade prevention on implied fills

   ================ ========================================================
   Mode             Outcome
   ================ ========================================================
   Cancel aggressor The sweep stops before the fill and the remainder is
                    cancelled with STP_AGGRESSOR. No source order changes.
   Cancel resting   Each same-firm head is cancelled with STP_RESTING, the
                    first source first, and the sweep goes on from the next
                    best price
   Cancel both      Each same-firm head is cancelled with STP_RESTING, then
                    the remainder with STP_AGGRESSOR
   ================ ========================================================

4.3 Order types
---------------

An FOK order uses real liquidity only, in its pre-check and in its fills,
because an exact pre-check over implied depth would need a walk of two
books per relation. A post-only add or replace is rejected with POST_ONLY
when its price reaches the real opposite best or the implied opposite
best. This includes a replace that keeps its place, which can reach an
implied price through an implied cross (section 4.4). The uncross ignores implied liquidity, and self-trade prevention has
no part in it.

4.4 Implied crosses
-------------------

Resting orders never trade among themselves, so the three books of a
relation can imply a cross among resting orders. This has two sources.

* An uncross leaves a book that, with the books of its relation, implies a
  price through the real opposite best.
* An implied price outside its target's band lets an order rest. With F
  and K on bands of 1,000 to 1,255 and S on 0 to 255, an F ask at 1,010
  and a K bid at 1,050 imply an S ask of -40, outside the band. An S buy at
  5 then rests, and it implies an F bid of 1,055 and a K ask of 1,005.

Such a cross stays until an incoming order trades through it, and a
published implied price may cross the real opposite best meanwhile.

5. Events
=========

5.1 Implied fill
----------------

An implied fill gives three execution reports and three trade updates,
all flagged implied. The reports come in the order aggressor, first
source, second source. The following table gives the outputs of one
implied fill in order within each channel.

.. table:: Outputs of one implied fill

   ======================== ================================================
   Output                   Content
   ======================== ================================================
   Report, aggressor        Fill, aggressor 1, implied 1, the aggressor's
                            session, instrument, side and order ID, the fill
                            quantity, the implied price, its open quantity
                            after the fill
   Report, each source      Fill, aggressor 0, implied 1, the source order's
                            session, instrument, side and order ID, the fill
                            quantity, its own level price, its open quantity
                            after the fill
   Trade, each of the three Trade, implied 1, the instrument and price of the
                            report, the fill quantity, side of the aggressor
                            for the aggressor's instrument and the side
                            opposite the source order for a source instrument
   ======================== ================================================

A source level gets its level update as a real level does, once the
sweep is done with it. A fill or cancel that empties a source level is
followed at once by the level update of that level, with a visible total
of 0, first source first when both empty. A source level that still holds
orders gets its level update, with its visible total at that point, when
the implied run that changed it ends. A run ends before the sweep goes on
to a real level and when the sweep stops, ahead of the events of the
order's remainder. The updates at the end of a run
come in ascending instrument number of the relation's spread, and first
source before second source within a relation. The level updates of one
level therefore follow its last fill or cancel of the run, and a source
level changed by several fills of a run gets one level update.

A source order cancelled by self-trade prevention gives its cancel report
at the point where the sweep meets it, and its level gets its update by
the same rule.

5.2 Implied tops
----------------

The lane keeps for every instrument and side in a relation the last
implied top that it published: whether an implied price exists, its level
and its quantity. All are none after reset and when a relation is added.
At the end of every message on a lane, after the message's own events, the
lane publishes every implied top that differs from the last published one,
including a change to none. Updates of one message come in ascending
instrument number, and bid before ask within an instrument, packed two to
a market-data beat. The last beat of a message may carry one.

Implied tops can change after a message that changed a best price or a
best-level visible total of a source of an active relation, after a mass
cancel or kill (published once, at the end of its scan) and after a
barrier that activates or deactivates a relation.

The implied tops of a message are computed from the book exactly as that
message left it, whatever the spacing of the next command. The next
command may start while the tops are formed, but its first write to a best
price or a best-level total waits until the tops have read their sources,
so a command never changes a book that the tops of the message before it
still read.

5.3 Market-data beat of implied tops
------------------------------------

An implied top update is a market-data beat of type 6 with the common
header (channel and global sequence numbers, type and late flag). The
following table gives its fields. A top is published as a level of its
band, so its price is the instrument's base plus ``level``.

.. table:: Implied top beat

   ================ ========= ===== =========================================
   Field            Bits      Width Meaning
   ================ ========= ===== =========================================
   instrument 0     142:133   10    Instrument of the first top
   side 0           143       1     0 implied bid, 1 implied ask
   exists 0         144       1     An implied price exists
   level 0          152:145   8     Level of the implied price, 0 if none
   quantity 0       184:153   32    Implied quantity, 0 if none
   two              185       1     The beat carries a second top
   instrument 1     195:186   10    Second top, as the first, 0 if absent
   side 1           196       1
   exists 1         197       1
   level 1          205:198   8
   quantity 1       237:206   32
   reserved         255:238   18    Zero
   ================ ========= ===== =========================================

Execution reports of fills carry the implied flag in bit 252 and trade
updates in bit 243. Both are zero for every other output.

6. Budgets
==========

The following table gives the budgets of implied matching. The figures
measured on this tree are given in the README with the make target of each.

.. table:: Budgets of implied matching

   ============================================== ================================
   Quantity                                       Budget
   ============================================== ================================
   Instruments in no relation                     release 1.0 cycles and accesses
   Issue interval, non-crossing add of an         4 cycles
   instrument with relations that changes no
   best level
   Implied fill                                   at most 4 cycles
   Lane RAM accesses of adds and cancels of       release 1.0 figures, plus one
   instruments with relations                     read of the new best level by a
                                                  cancel that empties a best level
   Release to acknowledgement, implied fills      24 cycles
   Release to first fill, first fill implied      32 cycles
   ============================================== ================================

A resting add at or better than its best and a cancel that keeps its best
price change only their own book, so their tops step reads only the slots
of their instrument's relations. Such a command ends as an instrument
without relations does, and its step runs beside the next command, whose
first book write waits until the step has read its sources. Any other
command that may move a best level takes the tops check at the end of its
message.

The following table gives the lane cycles of the commands of an outright
in two spreads, from the cycle a command is taken to the cycle the next is
taken, without backpressure, and of implied fills, as measured by
``make test T=top_implied_figure_cycles``. A command that changes an
implied top is measured in a run of like commands, in which its tops step
runs beside the next command. The add at a new best level alternates with
the cancel that empties that level again, whose tops step reads the new
best level and keeps the next command waiting.

.. table:: Lane cycles with relations

   ================================================== =======================
   Command                                            Cycles
   ================================================== =======================
   Add joining the best level                         4
   Add at a new best level                            4
   Cancel at the best level, level kept               4
   Cancel that empties the best level                 13
   Non-crossing add that changes no best level        3, as in release 1.0
   Implied fill, fill to fill, source levels kept     3
   Implied fill, a source level emptied               5, or 6 when both empty
   ================================================== =======================

A replace of an instrument in a relation always takes the tops check,
which adds one or two cycles when no implied top changes. An add or cancel
at the best of an outright in two spreads gives four events (ACK or
CANCELLED, LEVEL and two events of two tops each) and the lane passes one
event a cycle, so 4 cycles is also the event bound of such a command. As
the hot instrument, adds joining the best, adds at a new best and cancels
at the best each reach 150 M messages/s with three market-data beats a
message, as measured by ``make test T=top_implied_figure_hot``. An
implied fill needs three report beats and three market-data beats, and one
more market-data beat for each source level that it empties. A source
level that a run leaves holding orders adds one market-data beat at the
end of the run.
An add or cancel that changes the best of an outright with two spreads
changes four implied tops (for B's best bid in A-B and B-C: the A-B ask,
the A bid, the B-C bid and the C bid), two market-data beats with its level
update three. As the hot instrument at 150 M messages/s that is 450 M
beats/s of the 600 M beats/s of the channel, so a spread mix can be limited
by the market-data port. The throughput of the spread mix is measured
beside the 300 M messages/s target, which stays measured on the traffic of
the requirements.
