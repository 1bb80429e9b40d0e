=====================================
Auction search (hsm_auction)
=====================================

1. Design
=========

``hsm_auction`` finds the uncross price of one instrument. One instance
sits in every lane. The lane reads the book and presents the level totals
of the band four levels (one quad) at a time, first the offers in ascending
order and then the bids in descending order. The unit returns the price
level, the executable volume, the imbalance and the surplus side that the
rules of the interface specification (section Auction) select. It never
reads the book itself.

The offer pass builds the supply curve. Every offer quad adds its four level
totals to a running supply sum, and the unit writes the supply below the
quad and the four prefix sums inside the quad into a scratch RAM at the
quad index. The bid pass runs the other way. It keeps a running demand sum,
reads the scratch word of every quad that holds offers and forms the demand
``D`` and supply ``S`` of each of the four levels. It then forms ``V``,
the imbalance and the distance to the reference for each level and for the
gap of empty quads above the quad, and keeps the best candidate in a
pipelined comparison tree. Both passes take one quad per cycle, and no step
searches a RAM.

The unit has two parameters. ``LEVELS`` is 256 (64 quads) and must not be
changed. ``CUM_W`` is 41. A level total is at most 2^33 − 1 (a 32-bit
visible and a 32-bit hidden total), and 256 of them sum to less than
256 × 2^33 = 2^41, so no cumulative sum can wrap. The interface
specification bounds the sums far lower at the full size, but the unit does
not rely on that bound.

2. Ports
========

Every port is synchronous to ``clk``. The following table lists the ports.

.. table:: Ports of hsm_auction

   ================ ====== ============= ===========================================================
   Port             Dir    Width         Meaning
   ================ ====== ============= ===========================================================
   ``clk``          in     1             Clock, 600 MHz
   ``rst_n``        in     1             Synchronous reset, active low
   ``start``        in     1             One-cycle pulse that begins an uncross. Allowed only
                                         while ``busy`` is low
   ``ref_level``    in     34, signed    Reference price minus band base, sampled with ``start``.
                                         Any value, also outside 0 to 255
   ``quad_valid``   in     1             A quad of level totals is presented
   ``quad_side``    in     1             Side of the totals, 0 bid, 1 offer
   ``quad_index``   in     6             Quad number, level bits [7:2]
   ``quad_total``   in     4 × 33        Open quantity (visible plus hidden) of the four levels,
                                         packed. Element *i* (bits 33\ *i* + 32 to 33\ *i*) is
                                         level 4 × ``quad_index`` + *i*, 0 for an empty level
   ``side_end``     in     1             End of the quads of one side. ``quad_valid`` is low
                                         in the same cycle
   ``quad_ready``   out    1             A quad or ``side_end`` is taken in a cycle in which
                                         ``quad_ready`` is high
   ``busy``         out    1             An uncross is running
   ``result_valid`` out    1             One-cycle pulse with the result
   ``crossed``      out    1             ``V`` > 0 at the uncross price
   ``price_level``  out    8             Uncross price as a level of the band
   ``volume``       out    ``CUM_W``     Executable volume ``V`` at that level
   ``imbalance``    out    ``CUM_W``     ``|D − S|`` at that level
   ``surplus_side`` out    1             0 when ``D`` ≥ ``S``, 1 when ``S`` > ``D``
   ================ ====== ============= ===========================================================

``quad_side`` is not needed by the unit, which knows the side from the
pass. It is checked against the pass by the bound checker. The volume flag
is named ``crossed`` because ``cross`` is a keyword of SystemVerilog and
cannot name a port.

3. Handshakes
=============

The handshakes follow the rules below. Cycle 0 is the cycle in which
``start`` is high.

* ``busy`` is registered. It is high from cycle 1 up to and including the
  cycle in which ``result_valid`` is high, and low in every other cycle.
  ``start`` may be asserted in any cycle in which ``busy`` is low, so the
  next uncross can start in the cycle after ``result_valid``.
* ``quad_ready`` is high in two windows and low at all other times. The
  offer window opens in cycle 1 and closes after the cycle in which the
  first ``side_end`` is taken. ``quad_ready`` is then low for exactly two
  cycles. The bid window opens in the next cycle and closes after the cycle
  in which the second ``side_end`` is taken.
* Inside a window the unit takes a quad or a ``side_end`` in every cycle in
  which it is presented, so quads can arrive back to back. ``quad_ready``
  never depends on ``quad_valid`` or ``side_end``. The lane holds
  ``quad_valid``, ``side_end`` and the data until they are taken, and may
  leave idle cycles between quads.
* ``result_valid`` is high for one cycle, exactly 16 cycles after the cycle
  in which the second ``side_end`` is taken. ``crossed``, ``price_level``,
  ``volume``, ``imbalance`` and ``surplus_side`` are valid in that cycle
  and hold their value until the next result. When ``crossed`` is 0 the
  other four are 0. They are 0 after reset.
* ``quad_valid`` and ``side_end`` are ignored while ``quad_ready`` is low.
  ``start`` is ignored while ``busy`` is high.

4. Input order
==============

One uncross is presented in the following order.

#. ``start`` with ``ref_level``.
#. Every quad that holds an offer, with ``quad_side`` 1 and the offer
   totals, in ascending ``quad_index`` order, each index once.
#. ``side_end``.
#. Every quad that holds an order of either side, with ``quad_side`` 0 and
   the bid totals, in descending ``quad_index`` order, each index once. A
   quad that holds offers only is presented with four zero totals.
#. ``side_end``.

A quad that is empty on both sides is never presented. A side without any
order presents no quad, and its ``side_end`` follows at once. Every quad of
the offer pass must appear again in the bid pass, because the bid pass reads
the scratch word of such a quad and carries the supply across the quads that
hold no offer. The bound checker flags every break of these rules. The
result of an uncross presented out of order is not defined, but the unit
always returns a result and never hangs.

5. Cycle count
==============

When the lane presents every quad and ``side_end`` in the first cycle in
which ``quad_ready`` is high, an uncross with ``Na`` offer quads and ``Nb``
bid-pass quads (the quads that hold an order of either side) asserts
``result_valid`` in cycle

   ``Na + Nb + 20``

counted from the ``start`` cycle as cycle 0. The offer quads are taken in
cycles 1 to ``Na``, the first ``side_end`` in cycle ``Na + 1``, the bid
quads in cycles ``Na + 4`` to ``Na + Nb + 3`` and the second ``side_end``
in cycle ``Na + Nb + 4``. With idle cycles from the lane, every idle cycle
inside a window adds one cycle, and the result still comes exactly 16
cycles after the second ``side_end`` is taken. An empty book (``Na`` and
``Nb`` both 0) gives its result in cycle 20. A full book of 64 quads on
both passes gives it in cycle 148.

6. Pipeline
===========

Both passes run through one pipeline that never stalls. A quad taken in
cycle *t* is in stage *k* in cycle *t* + 1 + *k*. Every wide sum is kept as
a low half of 21 bits and a high half, and no stage adds more than 24 bits.
Inside a quad the halves are summed apart, with room for the carries of
four low halves, and a running sum adds the low half one stage before the
high half. The 24-bit sums of a running low half and a quad low half form
their upper 12 bits for both carries of the lower 12 and pick one, which
keeps the carry chain short in whatever adder synthesis chooses. The following table lists the stages.

.. table:: Pipeline stages

   ======= ===============================================================
   Stage   Work
   ======= ===============================================================
   0       Quad registered, offer flag of the quad looked up, index of the
           bid-pass quad taken before it kept for the gap
   1       Pair sums of levels 0 and 1 and of levels 2 and 3. Scratch read
           for a bid-pass quad that holds offers. Gap bounds
   2       Offer pass: prefix sums of levels 0 to *i*. Bid pass: suffix
           sums of levels *i* to 3, scratch word or supply floor taken,
           reference clamped into the gap. Low half of the running supply
   3       Offer pass: scratch word written, high half of the running
           supply. Bid pass: low halves of ``D`` and ``S`` of the five
           candidates, low half of the running demand, distances
   4       High halves of ``D`` and ``S``, high half of the running demand
   5       Low halves of ``D − S`` and ``S − D``, high halves both with
           and without the borrow of the low half
   6       High halves picked by the borrow, ``V``, imbalance, surplus
           side, candidate key
   7–12    Best of the five candidates in three rounds, each a compare
           stage and a select stage
   13–14   Compare with the running best and select
   ======= ===============================================================

The five candidates of a bid-pass quad are its four levels and the gap of
empty quads between it and the bid-pass quad taken before it. All levels of
a gap share one ``D`` (the demand above the quad) and one ``S`` (the supply
at level 3 of the quad), so the gap is one candidate, at the reference
clamped into the gap. The gaps above the highest and below the lowest
presented quad have no demand or no supply and are never candidates.

After the second ``side_end`` the unit waits until the last quad has left
stage 14, compares the two running bests and registers the result.

7. Scratch storage
==================

The supply curve of the offer pass is kept in one ``hsm_ram_1r1w`` of 64
words, addressed by quad index. The word is written only for a quad that
holds offers, and read only for such a quad in the bid pass. A 64-bit
register marks the quads written in the current uncross, so no word is read
that the current uncross did not write and the RAM needs no clearing. The
following table gives the word layout.

.. table:: Scratch word (189 bits)

   =========== ====== ===============================================
   Field       Bits   Content
   =========== ====== ===============================================
   ``below``   41     Supply of every level below the quad
   ``part[i]`` 4 × 37 Offer total of levels 0 to *i* of the quad, as a
                      14-bit high half and a 23-bit low half whose sum
                      is high × 2^21 + low
   =========== ====== ===============================================

The array is larger than the flop limit of the wrapper and maps to three
128 × 64 register files, of which 64 words are used. The last offer word
can be written as late as the third cycle after the first ``side_end``, and
the first bid-pass read comes one cycle after that, which is why the bid
window opens two cycles late. The bid pass carries a supply
floor register. It starts at the total supply and steps down to ``below``
at every quad that holds offers, and a quad without offers takes the floor
as the supply of all its levels.

8. Selection
============

Each candidate is reduced to one 100-bit key, in which a larger key is the
better candidate under the rules of the interface specification. The
following table gives the key, most significant field first.

.. table:: Candidate key

   ============ ====== ===============================================
   Field        Bits   Content
   ============ ====== ===============================================
   volume       41     ``V``
   balance      41     Imbalance, inverted
   nearness     9      Distance to the clamped reference, inverted
   lowness      8      Price level, inverted
   surplus      1      Surplus side, carried along
   ============ ====== ===============================================

Two keys are compared as five 20-bit chunks in one stage, and the chunk
results are combined in the select stage. Distinct levels give distinct
keys, so the order is total and the winner does not depend on the order in
which candidates meet. Two running bests therefore take the quads in turn,
which gives each of them two cycles for a compare and a select, and they
are compared once at the end. A key with ``V`` of 0 can win only when no
level crosses, and the result is then forced to zero.

The reference is clamped once, at ``start``, to the range −1 to 256 on its
full 34-bit signed value. Below the band every distance is the level plus a
constant, and above it a constant minus the level, so the clamped reference
orders every pair of levels as the real one does and the distances fit in 9
bits.

9. Reset
========

``rst_n`` is synchronous and active low. It returns the unit to idle at the
first clock edge in reset, and ``busy``, ``quad_ready`` and
``result_valid`` stay low until reset ends. It clears the pipeline valid flags, the offer-quad flags, the wait
counter and the result outputs. Data registers and the scratch RAM are not
reset. They are loaded at ``start`` or with a valid quad before any use,
and an uncross cut by reset leaves nothing that the next one reads. A
``start`` is accepted in the first cycle after reset.

10. Checker
===========

``hsm_auction_chk`` is bound to every instance by ``hsm_auction_bind``. The
following table lists its assertions.

.. table:: Assertions of hsm_auction_chk

   ======================= ===================================================
   Assertion               Rule
   ======================= ===================================================
   ``a_start_idle``        ``start`` only while ``busy`` is low
   ``a_busy_rise``         ``busy`` high in the cycle after ``start``
   ``a_result_once``       One result for each ``start``
   ``a_result_ends``       ``busy`` low in the cycle after the result
   ``a_busy_open``         ``busy`` only inside an uncross
   ``a_result_delay``      Result exactly 16 cycles after the second
                           ``side_end``
   ``a_result_zero``       Result fields 0 when ``crossed`` is 0
   ``a_result_volume``     ``volume`` not 0 when ``crossed`` is 1
   ``a_result_hold``       Result fields change only with ``result_valid``
   ``a_drained``           No quad in the pipeline at the final compare
   ``a_ready_busy``        ``quad_ready`` only while busy
   ``a_turn``              ``quad_ready`` low for two cycles after the first
                           ``side_end``
   ``a_quad_hold``         A quad holds valid and data until taken
   ``a_end_hold``          ``side_end`` holds until taken
   ``a_end_alone``         ``quad_valid`` and ``side_end`` never together
   ``a_nothing_after_end`` No quad or ``side_end`` outside the two passes
   ``a_quad_side``         ``quad_side`` 1 in the offer pass, 0 in the bid pass
   ``a_offer_ascending``   Offer quads in ascending index order
   ``a_bid_descending``    Bid-pass quads in descending index order
   ``a_offers_revisited``  Every offer quad appears again in the bid pass
   ======================= ===================================================

11. Timing
==========

The unit alone was synthesized by hand with the project synthesis script,
outside the make targets, with ``SYNTH_TOP`` set to ``hsm_auction``, a file
list of the package, the RAM wrapper and the two unit files, the slow-corner
libraries of ``make synth`` and the constraints of ``syn/hsm.sdc`` applied to
``hsm_auction`` (600 MHz). The following
table gives the result, with ideal clocks and wires estimated from fan-out.

.. table:: Synthesis of hsm_auction alone

   ========================== ==========================================
   Quantity                   Value
   ========================== ==========================================
   Cells                      19,244
   Registers                  5,184
   Area                       3,671.6 µm², of which 825.6 µm² in the
                              three register files
   Worst setup slack          +28 ps
   Total negative slack       0
   Layout estimate            Clock met with 3 ps to spare
   ========================== ==========================================

Synthesis sizes the adders to the time that is left, so the slack stays
small by design rather than by a long path. Every stage holds at most one
add of 24 bits or one set of 20-bit compares. Layout was not run on the
unit.
