..
   ==========================================================================
   specification.rst
   Zapalerin-FEC functional specification
   ==========================================================================

###########################################
Zapalerin-FEC functional specification
###########################################

1. Design
=========

Zapalerin-FEC is a concatenated BCH forward error correction subsystem for one
OTU4 port. The transmit path takes aligned client rows, inserts the frame
alignment signal and the multiframe alignment signal, encodes an outer
BCH(3920,3824) code per row and an inner BCH(996,956) code per block of eight
rows, inserts the FEC area and scrambles the frame. The receive path finds the
frame at any bit offset, descrambles it, holds every word for a fixed delay,
computes all syndromes while the block arrives, decodes two blocks at a time in
the syndrome domain for up to six iterations, corrects the held bits in place
and delivers the rows to the client at the fixed delay.

The code follows the six-iteration concatenated BCH scheme of "A Six-Iteration
Concatenated BCH Code and Its High-Speed Decoder for 100 Gb/s Optical
Communications" (section II.B), with the closed-form locator solution, the
limited-correction early iterations and early termination of "More on Folded
BCH FEC" (slides "Decoding Overview" and "(t-1) Limited Correction
Iterations"). The FEC is proprietary and makes no claim to G.975.1.

Everything runs on one clock, ``i_clk``, at 425 MHz, with one synchronous
active-low reset, ``i_rst_n``. Ports and registers are given in the interface
specification (doc/interface.rst). This document gives every rule that the
reference model and the RTL share.

2. Frame
========

2.1 Words and rows
------------------

A row is 4,080 bytes, or 32,640 bits, carried as 102 words of 320 bits. Bit
``p`` of a row (0 to 32,639) counts from the first bit on the line. Byte ``b``
of a row holds bits ``8b`` to ``8b+7``, most significant bit first. Word ``w``
of a row holds bits ``320w`` to ``320w+319``. On every 320-bit bus, bus bit 319
carries the first line bit, so row bit ``p`` is bus bit ``319 - (p mod 320)``
of word ``p div 320``.

A frame is four rows. A block is two frames, eight rows numbered 0 to 7, and
starts with the frame whose MFAS has its low bit clear. Block row ``r`` is
frame row ``r mod 4``.

The row layout follows from the code sizes, as the next table shows.

.. table:: Row layout

   ===================  ===========================  ======================================
   Row bits ``p``       Words                        Content
   ===================  ===========================  ======================================
   0 to 30,591          0 to 95 (first 192 bits)     Overhead and payload (3,824 bytes)
   30,592 to 31,359     95 (last 128 bits) to 97     Outer parity, 8 codewords of 96 bits
   31,360 to 32,639     98 to 101                    Inner parity, 32 codewords of 40 bits
   ===================  ===========================  ======================================

The first 30,592 bits of a row are called its payload in this document, and
include the overhead bytes. A block holds 244,736 payload bits.

2.2 Frame alignment and multiframe
----------------------------------

Bytes 0 to 5 of frame row 0 carry the frame alignment signal (FAS), the bytes
0xF6, 0xF6, 0xF6, 0x28, 0x28, 0x28. Byte 6 of frame row 0 carries the
multiframe alignment signal (MFAS), which increments by one, modulo 256, from
frame to frame.

2.3 Scrambler
-------------

The scrambler is frame synchronous, with generator polynomial
1 + x + x^3 + x^12 + x^16. Its sequence ``y`` starts with sixteen ones and
continues as

``y[k] = y[k-1] xor y[k-3] xor y[k-12] xor y[k-16]`` for ``k >= 16``.

Bit ``y[0]`` is added to the first bit after the FAS (the most significant bit
of MFAS), and the sequence runs on through the four rows of the frame. The 48
FAS bits are never scrambled. Every other bit of the frame, the FEC area
included, is scrambled. The sequence restarts at every frame.

3. Codes
========

3.1 Fields
----------

The inner code works over GF(2^10) with primitive polynomial x^10 + x^3 + 1.
The outer code works over GF(2^12) with primitive polynomial
x^12 + x^6 + x^4 + x + 1. In both fields ``a`` denotes the root of the
primitive polynomial, and an element is written as a bit vector whose bit
``i`` is the coefficient of ``a^i``.

3.2 Generator polynomials
-------------------------

The inner generator ``g_in(x)`` is the product of the minimal polynomials of
``a^1``, ``a^3``, ``a^5`` and ``a^7`` in GF(2^10), of degree 40. The outer
generator ``g_out(x)`` is the product of the minimal polynomials of ``a^1``,
``a^3``, up to ``a^15`` in GF(2^12), of degree 96. The inner code is BCH(1023,983)
with t = 4, shortened to length 996. The outer code is BCH(4095,3999) with
t = 8, shortened to length 3,920. The coefficients of both generators are
listed in the package ``zf_pkg`` and are checked against an independent BCH
implementation by the model tests.

3.3 Codeword polynomials and encoders
-------------------------------------

Every codeword bit has a degree. A codeword is the polynomial
``c(x) = sum c_d x^d`` over its bits. Both encoders are systematic. The message
occupies the high degrees, ``m(x) x^(n-k)``, and the parity is
``m(x) x^(n-k) mod g(x)`` at degrees ``n-k-1`` down to 0. Positions that the
shortening removes (degree 996 and above for the inner code, 3,920 and above
for the outer) are zero.

3.4 Syndromes
-------------

For a received word ``r(x)`` the inner syndromes are ``S_j = r(a^j)`` for
``j`` = 1, 3, 5 and 7 in GF(2^10), and the outer syndromes are ``S_j = r(a^j)``
for ``j`` = 1, 3, ..., 15 in GF(2^12). Even syndromes follow as
``S_2j = S_j^2``. A codeword whose odd syndromes are all zero is called clean.
A bit at degree ``d`` contributes ``a^(jd)`` to ``S_j``.

4. Bit-to-codeword map
======================

4.1 Outer code
--------------

Outer codeword ``j`` of block row ``r`` (block-wide index ``8r + j``, 0 to 63)
holds the row bits ``p < 31,360`` with ``p mod 8 = j``. Its code index is
``i = p div 8`` (0 to 3,919) and its degree is ``3919 - i``. Payload bits take
degrees 3,919 to 96 and outer parity bits take degrees 95 to 0. Every word
carries 40 bits of each of the row's eight outer codewords.

4.2 Inner code
--------------

The payload bits of a block form a stream ``n = 30592 r + p`` for block row
``r`` and ``p < 30,592``, so ``n`` runs from 0 to 244,735. Column
``q = n div 256`` runs from 0 to 955, and bit ``n`` belongs to inner codeword
``c = (n + q) mod 256`` at degree ``995 - q``. The 40 parity bits of inner
codeword ``c`` sit in block row ``c div 32`` at
``p = 31360 + 40 (c mod 32) + k`` for ``k`` = 0 to 39, at degree ``39 - k``.
The inner code covers payload only, never outer parity.

4.3 Crossings
-------------

An inner payload position (codeword ``c``, degree ``D >= 40``) gives
``q = 995 - D`` and ``n = 256 q + ((c - q) mod 256)``, then
``r = n div 30592`` and ``p = n mod 30592``. Its outer codeword is
``8r + (p mod 8)`` at degree ``3919 - (p div 8)``.

An outer position (block-wide codeword ``J``, degree ``d``) gives
``r = J div 8`` and ``p = 8 (3919 - d) + (J mod 8)``. For ``p < 30,592`` it
gives ``n = 30592 r + p``, ``q = n div 256``, and inner codeword
``c = (n + q) mod 256`` at degree ``995 - q``. Outer parity positions
(``p >= 30,592``) and inner parity positions (``D < 40``) cross no codeword.

4.4 Properties
--------------

The map has three properties, each checked over a whole block by the model
tests.

- Every payload bit lies in exactly one inner and one outer codeword, and every
  inner codeword holds exactly 956 payload bits.
- Every inner codeword holds 14 or 15 bits of each of the block's 64 outer
  codewords.
- No inner codeword holds more than two bits of any 320-bit word.

5. Receive framing
==================

5.1 Frame search
----------------

The aligner sees the line as a bit stream and keeps a window of the previous
and the current input word, 640 bits. Out of frame, it compares the 48 bits at
every offset ``o`` from 0 to 319 of the window (the first window bit being the
first bit of the previous word) with the FAS, and requires an exact match. The
lowest matching offset is taken. The match makes that position a candidate,
and the next FAS is expected exactly 408 words later at the same offset. An
exact match there declares in-frame (IF) at that offset. A miss returns the
aligner to the search, starting with the next word.

In frame, the FAS is checked at its expected position every 408 words. A FAS
with at most 3 of its 48 bits wrong is good. Five bad FAS in a row declare
out-of-frame (OOF). Loss of frame (LOF) is declared when OOF persists for
``LOF_TIME`` frame periods, and cleared when IF persists for ``LOF_TIME``
frame periods.

At the operating point (section 7.6) an exact FAS match fails in 16.8% of
frames, but a FAS is bad with probability 3.7e-5, so a false OOF occurs with
probability 6.6e-23 per frame. At the raw bit error rate of 4.96 x 10^-3 the
figures are 21.2%, 9.9e-5 and 9.3e-21, which is still one false OOF in about
4 million years at the OTU4 frame rate.

5.2 Alignment, flywheel and relock
----------------------------------

The aligner emits one aligned word for every input word, at a fixed latency.
After reset the offset is 0 and the first aligned word is word 0 of frame
row 0.
The aligned word is the 320 window bits that start at the current offset, and
its frame position (frame row, word) comes from a flywheel counter. While OOF,
the aligner keeps the last offset and the flywheel runs on, so words keep
flowing at the same rate. When IF is declared at the offset and word phase
that the flywheel already has, nothing changes but the in-frame state. When IF
is declared anywhere else, the offset and the flywheel are reloaded and the
aligner signals a relock with the first aligned word of the new alignment,
which is word 0 of frame row 0.

5.3 Multiframe
--------------

The multiframe count is also a flywheel that advances by one at every frame
start. After reset the first frame has count 0. The count is loaded only when
two consecutive frames in frame carry received MFAS values ``m`` and ``m + 1``
(after descrambling), and the multiframe is then locked. Until then it is
unlocked, and the count runs on without being loaded. While it is locked, every received MFAS is compared
with it. When three consecutive frames carry MFAS values that all differ from
the count and follow one another (``m``, ``m + 1``, ``m + 2``), the count is
reloaded from the received value. If that changes its low bit, the block phase
moves and the aligner signals a relock. A single errored MFAS byte therefore
never moves the block boundary, and a wrongly loaded count is replaced within
three frames. A relock of the frame always unlocks the multiframe.

5.4 Tags
--------

Every aligned word carries a tag: its block row (0 to 7, from frame row and the
low bit of the multiframe count), its word (0 to 101), an in-frame flag (IF
and multiframe locked), and the relock flag. The descrambler works on the
aligned word with the flywheel's frame position.

6. Receive store and delay
==========================

6.1 Delay
---------

The receive delay is 2,652 words, 26 rows. Output word ``k`` is aligned word
``k`` after every correction, and it leaves the client bus a fixed number of
cycles after line input word ``k + 2,652`` was accepted. The output valid
pattern therefore repeats the input valid pattern, and the delay holds with
OTU4-rate gaps. After reset the client valid stays low until 2,652 words have
been accepted. The requirement's target is 32 rows. It is not met, because the
transmit store must hold a block of eight rows, and the storage limit of
1.1 Mbit then leaves room for at most 27 receive rows. The client bus carries
zeros in the FEC columns (row bits 30,592 to 32,639).

6.2 Store
---------

The receive store is a delay line of 2,652 words addressed by a free-running
pointer that nothing restarts. A relock or a short row therefore never moves
data relative to the output. Each 320-bit word is stored as five 64-bit pieces.
Piece ``j`` (0 to 4) holds bus bits ``319 - 64j`` down to ``256 - 64j``.
Piece ``j`` of store word ``a`` goes to macro ``(5a + j) mod 52``, at macro
row ``(5a + j) div 52``. The 52 macros are single-port, 256 words of 64 bits,
with no write mask.

Tags are not stored. The output side regenerates them with its own counter,
which it corrects from a short queue of the points where the input tag did not
follow its predecessor (relock, in-frame changes, reset).

6.3 Macro class
---------------

Because 5 x 2,652 is a multiple of 52, the macro that holds a payload bit is
fixed, up to one rotation for the whole block, by its class. Bit ``p`` of block
row ``r`` lies in block word ``i = 102 r + p div 320`` and piece
``j = (p mod 320) div 64``, at bit ``63 - (p mod 64)`` of the piece, and its
class is ``(5i + j) mod 52``.

7. Decoding
===========

7.1 Codeword decoding
---------------------

A codeword is decoded only if it is not clean. The locator ``L(x)`` and its
length ``l`` are those of the Berlekamp-Massey algorithm run on the syndromes
``S_1`` to ``S_2t``. The hardware runs the simplified inversionless form for
binary codes, which gives the same length and the locator up to a nonzero
factor. The decode is accepted when all of these hold:

- ``l <= t`` and the degree of ``L(x)`` is ``l``.
- ``L(x)`` has ``l`` distinct roots, each of the form ``a^(-d)`` with
  ``0 <= d < n`` (996 inner, 3,920 outer). The error positions are these
  degrees ``d``.
- For the inner code in iterations 1 and 2, ``l <= 3``.

The inner code finds the roots of locators up to degree 4 in closed form. The
outer code finds them in closed form up to degree 3, and with a Chien search
over the 3,920 valid positions for degrees 4 to 8. Both methods give the same
accepted positions.

7.2 Halves
----------

An iteration is an inner half and then an outer half. A block runs at most
``ITERATIONS`` iterations (1 to 6, from its settings). Within a half every
decode reads the syndromes as they were when the half began. Each accepted
position flips its bit in the receive store, and, where the position crosses a
codeword of the other code, adds ``a^(jd)`` for that code's ``j`` to the
crossing codeword's syndromes. The syndromes of an accepted codeword become
zero. All of a half's updates take effect before the block's next half begins.
The result of a half therefore does not depend on decode order or timing.

7.3 Decode order and budgets
----------------------------

The decodes of a half are taken in a fixed order. An inner half takes its
codewords by index, 0 to 255. An outer half takes first the outer codewords
whose locator has degree 3 or less, by index, and then those with degree 4 to
8, by index.

Chien budget. In an outer half, the first ``CHIEN_BUDGET`` = 16 codewords by
index whose locator length is 4 to 8 with matching degree get a Chien search.
The rest are deferred to the next iteration and counted as Chien deferrals.

Flip budget. Each half may flip at most ``FLIP_BUDGET_IN`` bits (inner half) or
``FLIP_BUDGET_OUT`` bits (outer half) of each macro class. A decode that is
accepted under section 7.1 but would take a class past its budget is deferred
and counted as a flip deferral. It makes no change, and later decodes of the
half are still considered. The values are 20 and 13, the largest class loads
of an inner and an outer half that the model shows at the operating point
(section 7.6) when no flip budget applies. Section 9.2 derives the flip
storage and the flip deadline from them.

Group budget. The crossing corrections of a half are counted per update group
of the codewords they cross (section 8.6). An inner half may make at most
``GROUP_BUDGET_IN`` = 16 crossing corrections into each outer group, and an
outer half at most ``GROUP_BUDGET_OUT`` = 12 into each inner group. A
correction on a parity bit crosses no codeword and does not count. A decode
that is accepted under section 7.1 but would take a group past its budget is
deferred and counted as a flip deferral, like a decode deferred by the flip
budget.

Correction cap. An inner half accepts at most ``INNER_CAP`` = 160 corrected
bits in all. A decode that would take the half past the cap is deferred and
counted as a flip deferral in the same way. With the group budgets, the cap
can only be reached with corrections on inner parity bits. At the operating
point the model gives the same residual errors for caps of 512, 192 and 160,
with no decode deferred by the cap (``build/model/zf_ber --p 3.83e-3 --blocks
4000 --budgeted-only --group-in 16 --group-out 12`` with ``--cap-in``).

The cap sets the depth of the inner flip store of the crossing update unit,
which is written by the inner halves of both lanes. Every slot holds one inner
half, so the store receives at most ``INNER_CAP`` flips per slot. The inner
half of a slot takes its first result no earlier than ``INNER_LATENCY`` + 1 =
13 cycles after the boundary cycle ``B`` of the slot, and its first flips
enter the store 4 cycles later, at ``B`` + 17. Under the lateness rule of
section 9.2 every flip of a slot is taken by 32 cycles after the slot's last
cycle, which is cycle ``B`` + 31 of the next slot. The flips of one inner half
can therefore still be queued while the inner half of the next slot, which
belongs to the other lane, writes its first flips. The next inner half of the
same lane begins two slots later, and its first flips enter the store 122
cycles after the earlier half's flips must all have been taken. The store thus
holds the flips of at most two inner halves, 2 x ``INNER_CAP`` = 320, and it
has 320 entries. The bound rests on the lateness rule, which the requester
does not enforce by itself. An overflow fails the store's ``a_no_overwrite``
assertion.

A decode is accepted only when every one of these budgets holds after its own
corrections and those of the accepted decodes before it in decode order. A
deferred decode is counted once, whichever budget deferred it. No budget
depends on a queue level, a cycle count or the traffic of the other lane.

7.4 Early stop
--------------

A block whose syndromes are all clean when it is admitted is not decoded. A
block whose syndromes are all clean at the end of a half stops there.

7.5 Outcome
-----------

A block stops for one of three reasons: it is clean, it has run its iterations,
or a relock cut it (section 8.4). When it stops, its uncorrectable count is the
number of inner codewords and the number of outer codewords that are not clean,
taken as section 8.5 gives.
A payload bit that is flipped twice is counted twice by the corrected-bit
counters, which leave parity bits out (section 11).

7.6 Operating point
-------------------

The operating point is a raw bit error rate of p = 3.83 x 10^-3, with
independent errors on every line bit. The residual-error target (fewer than
10 payload bit errors in 4 x 10^9 payload bits with the budgeted schedule)
and the budget values of section 7.3 refer to it. The unbudgeted count that
is reported beside the target comes from the same decode with six
iterations and the limit of three inner errors in iterations 1 and 2, but
with no Chien, flip, cap or group budget and no Chien candidate rule. Both
counts are given as the mean over seeds of 4 x 10^9 payload bits each.

The value comes from "A Six-Iteration Concatenated BCH Code and Its
High-Speed Decoder for 100 Gb/s Optical Communications" (section II), which
gives a net coding gain of 9.19 dB at an output bit error rate of 10^-15 for
the code rate 3824/4080 and simulates BPSK over AWGN at Eb/N0 of 5.50 and
5.51 dB. With Eb/N0 per line bit, hard decisions give
p = 0.5 erfc(sqrt(Eb/N0)), which is 3.86 x 10^-3 at 5.50 dB and
3.83 x 10^-3 at 5.51 dB, and the coding gain of 9.19 dB corresponds to
3.81 x 10^-3. Counting Eb/N0 per payload bit instead gives
p = 0.5 erfc(sqrt(R Eb/N0)) = 4.96 x 10^-3 at 5.5 dB, a rate at which the
stated coding gain would be 9.49 dB, so that reading is not used. Residual
errors are reported at both rates.

8. Schedule
===========

8.1 Admission
-------------

A block is admitted at its last word when all of its 816 words arrived in
frame, starting at block row 0 word 0, with no relock among them, and when its
decode setting is on. Its settings (decode enable and iteration count) are
those in force in the cycle in which its last word is accepted at the line
input. Every other block passes undecoded at the same delay and is counted.

8.2 Slots and lanes
-------------------

The time base is the slot, 136 aligned words. The slot grid starts at the word
after an admitted block's last word whenever no block is in a lane or waiting.
Consecutive blocks are 816 words, six slots, apart, so the grid stays aligned
to the block grid. Each slot has an inner unit and an outer unit. There are two
lanes. Lane 0 has the inner unit in even slots of the grid and lane 1 in odd
slots. A block runs its halves in consecutive slots of one lane, inner half in
the lane's inner slots and outer half in its outer slots.

At admission, the block enters the lane that has the inner unit in the first
slot, if that lane is free. Otherwise it waits one slot and enters the other
lane, which is then due for the inner unit and free. A lane is free once its
block has stopped. With blocks arriving every six slots, every other block
waits one slot, and the last half of any block ends at most 13 slots (1,768
words) after its last word.

8.3 Timing within a slot
------------------------

What a half does is set only by the rules of section 7, taken in decode order.
How long it takes is free: the corrections of a half may land at any time
before the next half of the lane reads the syndromes that they change, and
nothing in the decision of a decode depends on when it lands.

The inner half of a lane reads that lane's inner syndromes once all of the
previous outer half's updates have landed. The key-equation solver of the
lane's next outer half reads its outer syndromes once all of the inner half's
updates have landed. The outer decodes of a half take effect only from the
start of that half's own slot. The Chien searches of a slot start at the slot
boundary. Flips travel on their own path and are not waited for (section 9).

The worst case of each kind of half at full rate follows from the count rules
and the drain of the update groups (section 8.6). It is given in the next
table in cycles from the boundary cycle ``B`` of the half.

.. table:: Worst case of a half

   ==========================================  ==================  ==================
   Step                                        Inner half          Outer half
   ==========================================  ==================  ==================
   Last result at the crossing update unit     B+77                B+127
   Drain of one group (section 8.6)            22                  18
   Landing check                               1                   2
   Solver read of the 64 outer codewords       32                  0
   Evaluation                                  1                   1
   End of the half                             B+133               B+148
   Bound                                       136                 160
   ==========================================  ==================  ==================

The inner half takes its last result ``INNER_LATENCY`` + 1 cycles after its
last read at B+64. The outer half takes its last result no later than
``OUTER_DONE_LATENCY`` = 127 cycles after its commit in the boundary cycle.
The bounds are ``SCHED_INNER_BOUND`` and ``SCHED_OUTER_BOUND``, which an
assertion checks at every half.

Each kind of half meets its own bound, but the two worst cases do not fit one
after the other in one lane, whose two slots give 272 cycles. An outer half
that ends at B+148 holds the lane's next inner half until its updates have
landed, 12 cycles into that slot, and the inner half would then end at slot
cycle 145. In general the inner half ends at slot cycle 117 +
``GROUP_BUDGET_IN`` + ``GROUP_BUDGET_OUT``, so both worst cases together fit
only when the two budgets add up to at most 19, or when the outer half's last
result comes earlier. The scheduler also evaluates a half only at the end
cycle of its slot, so an outer half that runs past it is not evaluated. Both
stand in the known-issues list.

8.4 Relock cut
--------------

A relock with an aligned word in slot ``k`` of the grid stops every block in a
lane at the end of the half that it runs in slot ``k``, and counts it as cut. A
block that waits for its lane in slot ``k`` is not started, passes undecoded
and is counted as cut. The grid restarts at the next admitted block.

8.5 Handoff at the block boundary
---------------------------------

The next block's syndromes start to accumulate in the cycle after a block's
last word, so all syndromes of an admitted block move in its admission cycle
into the banks of the lane that will decode it. That lane is free for the
move. Its previous block has stopped, or ends its last outer half in the
admission slot, or, for a block that waits, runs its last half in the waiting
slot after its last read of the outer syndromes.

The last half of a block is the outer half of iteration ``ITERATIONS``. Its
accepted decodes flip their bits, but add nothing to the block's inner
syndromes and clear none of its outer syndromes, since neither is read again.
The stop counts of section 7.5 are taken as follows:

- A block that stops clean counts no inner and no outer codeword.
- Otherwise, its inner count is the number of inner codewords not clean at
  the end of its last inner half, and its outer count is the number of outer
  codewords not clean at the end of its last half, decodes of that half
  included.

8.6 Update groups
-----------------

Syndrome increments reach the banks through one port per update group and
bank kind. Outer group ``g`` holds the outer codewords with ``cw mod 8 = g``,
and inner group ``g`` the inner codewords ``32g`` to ``32g + 31``, so the
crossings of one codeword of either code spread evenly over the other code's
groups. The groups and their ports are listed in the next table.

.. table:: Update groups

   ============  ============  ============================  ============  =========
   Bank          Groups        Codewords of group g          Written by    Budget
   ============  ============  ============================  ============  =========
   Outer         8             ``8k + g``, k = 0 to 7        Inner halves  16
   Inner         8             ``32g + k``, k = 0 to 31      Outer halves  12
   ============  ============  ============================  ============  =========

Each port writes ``GROUP_RATE`` = 1 codeword a cycle, so corrections of one
codeword never meet at a bank port in one cycle. The drain of a group after
the last result of a half is therefore at most its budget less one cycles
beyond ``XUPD_INC_LATENCY``: all of a group's crossings can come from the last
result (four inner decodes of four positions, or the last Chien decodes), and
the group writes one of them each cycle. That gives 7 + 15 = 22 cycles for an
inner half and 7 + 11 = 18 for an outer half, the drain rows of section 8.3.

The budgets are the largest that fit those rows. They cost residual errors,
because the largest group loads at the operating point are about 60 in an
inner half and 55 in an outer half. The model figures are given in the next
table (``build/model/zf_ber --p 3.83e-3 --blocks 4000 --budgeted-only`` with
``--group-in`` and ``--group-out``, 9.8 x 10^8 payload bits).

.. table:: Group budgets in the model

   ==============  ===============  =================  ==================
   Inner budget    Outer budget     Residual errors    Group deferrals
   ==============  ===============  =================  ==================
   64              64               209,063            0
   24              16               323,265            195,998
   20              8                808,707            342,252
   18              10               697,675            408,715
   16              12               728,414            521,729
   14              14               927,372            691,863
   12              16               1,263,867          925,823
   ==============  ===============  =================  ==================

A rate of two writes per port would double the power units of the ports
(2,571 cells for a GF(2^12) unit and 854 for a GF(2^10) unit) and, with
codewords tied to a sub-port by index, shorten no worst-case drain.

9. Corrections and flips
========================

9.1 Flip path
-------------

Each macro class has its own flip storage, in request order, and its own
read-modify-write engine. A flip names a macro, a macro row and a macro bit
(``i_flip``), and its payload mark says whether the corrected-bit counters
count it (section 11). A class takes at most one flip every two cycles, the rate of its
engine. ``o_flip_ready`` of a port is therefore low while a lower-numbered port
offers a flip to the same macro, while that macro's class took a flip in the
cycle before, and during reset. A flip that is not taken is held by the
requester until it is. A flip is a read of the 64-bit macro word and a write of
it with the flip mask, in two consecutive cycles in which the macro has no
stream access. The write of the input word and the read of the output word
take 10 of the 52 macros each cycle and always have priority. When the next
flip of the class names the same macro row as the one being written and
another bit, both are applied by the same write. No flip is ever pending for a
word when the word is read for output.

9.2 Deadline
------------

The storage depth and the deadline follow from the count rules of section 7.3,
the offer timing of the decode schedule and the service rate of a class. Full
rate is the worst case, because gaps in the input only remove stream accesses.

Offers. In every slot one lane runs an inner half and the other an outer half,
so a class is offered at most ``N = FLIP_BUDGET_IN + FLIP_BUDGET_OUT`` flips
per slot, and it takes at most one flip every two cycles. A flip taken in
cycle ``c`` is stored in cycle ``c + 1``. The flips of a slot are those of the
two halves that run in it. The bounds of this section hold only if the
requester (zf_xupd) keeps three rules for every macro class:

- Lateness. Every flip of a slot is taken between the first cycle of the slot
  and ``FLIP_LATE`` = 32 cycles after its last cycle.
- Age order. No flip of a slot is taken while a flip of an earlier slot to the
  same class is still to be taken. Within a slot the order is free.
- One offer per macro. No two ports offer flips to the same macro in the same
  cycle. The store then takes every offer in its first cycle or, if the class
  took a flip in the cycle before, in the next one. A flip that must be taken
  by cycle ``x`` must therefore be offered by cycle ``x - 1``.

The store cannot impose the age order through ``o_flip_ready``. It sees at
most one offer per macro, a flip carries no slot, and the requester holds an
offer unchanged until it is taken, so holding back a newer flip only delays it
and every flip queued behind it. Without the age order, the flips of the next
slot that are taken ahead of a slot's last flip add to the backlog below. With
the budgets of section 7.3 the last flip would then land 71 cycles after the
slot (``B`` = 13, ``L`` = 37), on the read of the block's first word.

Two assertions at the flip ports of zf_bufctl measure the rules in
simulation. ``a_flip_take_wait`` checks that an offer that no lower port
contends is taken within one cycle. ``a_flip_take_margin`` checks that, when
a flip is taken, at least 37 words are still to be written before the word
that overwrites its target. A flip taken within the lateness rule always meets
this, because the first word of a block is overwritten by the word presented
69 cycles after the block's last slot (see Deadline below). The age order is
not checked at the store, because a flip carries no slot.

Service. At full rate a macro has a stream read and a stream write in two
consecutive cycles every 10 or 11 cycles. A class that holds flips through
``L`` consecutive cycles lands at least

``S(L) = floor(20 L / 52) - 1``

of them, from any state of its engine. This was enumerated over all 52 phases
of the stream for ``L`` up to 300.

Stability. A class must land a full slot of flips within a slot, so
``N <= S(136) = 51``. Above that, a run of slots at their budgets outgrows any
storage.

Occupancy. A class that was last empty in cycle ``s`` holds at most the flips
offered after ``s`` less ``S(t - s)`` in cycle ``t``. The flips offered in any
window of ``w`` cycles are at most

``W(w) = min(ceil(w / 2), max over window positions of the sum over slots of min(N, ceil(v / 2)))``

where ``v`` is the overlap of the window with the cycles in which the slot's
flips may be offered. The storage of a class therefore needs

``FLIP_DEPTH = 1 + max(W(w) - S(w))``

entries, over ``w`` from 1 to 544 (four slots, beyond which ``S`` grows faster
than ``W``). The extra entry covers the cycles between a flip's offer, its
storing and its read, which the bound does not resolve. With the budgets of
section 7.3 the depth is 18.

Deadline. Each class applies its flips in the order in which they were stored.
The flips of a block's earlier halves, and the flips of the other lane in the
same slots, are therefore counted ahead of those of the block's last half, and
by the age order no flip of a later slot is. When the last flip of a slot is
taken, ``FLIP_LATE`` cycles after the slot, the class holds at most
``B = max(W'(w) - S(w))`` flips, where ``W'`` counts only the flips of that
slot and the slots before it in windows that end with the take. ``B`` flips
land within the least ``L`` with ``S(L) >= B``, so the last flip of the slot
lands at most ``FLIP_LATE + 2 + L`` cycles after the slot: 60 cycles with the
budgets of section 7.3 (``B`` = 9, ``L`` = 26). The last
half of a block ends at most 1,768 words after the block's last word, and the
block's first word is read 71 cycles after the end of that slot (word 1,837
after the last word is presented 69 cycles after the slot ends, and the old
word at its address is read two cycles later). Every flip of a block
therefore lands before the block's first word is read.

A cycle-exact model of one class (``scripts/flip_service.py``) offers the flips
of a slot and of the slot before as late as allowed, the last one on the
block's first word, and those of the next slots as early as allowed. For the
budget pairs that it was run for, from 8 and 4 to 32 and 12, the peak stays
within ``FLIP_DEPTH`` and the last flip lands before the read (17 entries and
58 cycles with the budgets of section 7.3).

10. Transmit path
=================

The client transmit bus carries aligned rows, with a start-of-frame flag on
word 0 of frame row 0. The transmitter locks its frame counter to the first
start-of-frame after reset and then runs free. A later start-of-frame that
disagrees with the counter is reported and ignored. Words before the first
start-of-frame are dropped.

For every frame the transmitter writes the FAS into bytes 0 to 5 of frame row 0
and its own MFAS count into byte 6. The MFAS count starts at 0 with the first
frame, so every block starts at an even MFAS. It encodes the outer code per row
and the inner code per block over the payload with FAS and MFAS in place, fills
the FEC area, and scrambles. Client bits in the FEC area are ignored. Each
client word leaves the line bus 816 words (eight rows) later, so the line valid
pattern repeats the client one. The line valid stays low for the first 816
words after the first start-of-frame.

11. Counters
============

The corrected-bit counters count the flips of payload bits (section 2.1) by
the value of the bit before the flip (corrected ones, corrected zeros). A
correction of an inner parity bit (degree below 40) or of an outer parity bit
(degree below 96) flips the stored bit but is left out of these two counters.
The per-iteration correction counters count every corrected bit, parity
included. The corrected-bit counters equal the Hamming distance between input
and output payload for every block in which no payload bit is flipped twice. A
payload bit that one decode miscorrects and a later decode restores is counted
twice.
An exact count would need the received value of every flipped bit until
output, a second bit plane of about 0.8 Mbit that the storage limit does not
allow.

The full set of counters is listed in the interface specification. Every
counter is 32 bits wide and saturates.

12. Reset and settings
======================

There is one clock and one synchronous active-low reset. While reset is
asserted no input word is accepted, valid outputs are low and APB accesses
complete with an error response. The first input word and the first APB access
after reset are taken normally, and the receive path starts out of frame with
the multiframe unlocked.

Decode settings are sampled when a block's last word is accepted and travel
with the block, so every block is decoded under one setting. The scrambler and
descrambler enables take effect at the next frame boundary of their own path.

13. Conventions
===============

The following rules complete sections 5, 8 and 10. The reference model and
the RTL follow them.

13.1 Reset state
----------------

After reset the aligner is out of frame with offset 0, and the word before
the first input word counts as all zeros. The flywheel gives the first
aligned word frame word 0 (frame row 0, word 0), and the multiframe count of
that frame is 0. The descrambler is enabled. LOF is clear.

13.2 Frame search and confirmation
----------------------------------

A candidate found in the window of input word ``k`` is confirmed in the
window of input word ``k + 408``, which is aligned word ``k + 408`` and
becomes frame word 0. No search runs while a candidate waits. After a failed
confirmation or after OOF is declared, the search starts with the next input
word. OOF is declared at the fifth bad FAS in a row, and that frame is out of
frame.

13.3 Multiframe and tags
------------------------

The multiframe count advances at every flywheel frame start, a reload of the
flywheel included. MFAS is read after descrambling at frame word 0, and it is
used for loading and reloading only while in frame. A frame out of frame
breaks both the pair needed for a load and the run of three needed for a
reload. The count loaded or reloaded in a frame applies to that frame's own
words, so the relock of a reload is flagged on frame word 0 of the frame
that completes the run. A block row tag is ``4 * (count mod 2)`` plus the
frame row, also while the multiframe is unlocked.

13.4 Loss of frame
------------------

The LOF timer counts flywheel frame starts. It restarts at the frame start
where the in-frame state changes. LOF is declared at the frame start where
the timer reaches ``LOF_TIME`` while out of frame, and cleared likewise while
in frame.

13.5 Blocks and output
----------------------

A block event occurs at every aligned word tagged row 7, word 101, in frame
or not. A block is admitted only if none of its 816 words, its first
included, carries the relock flag. A relock in slot ``k`` cuts a block even
when the half of slot ``k`` would have been its last. Output ``sof`` is set on
frame word 0 by the regenerated tag, and output ``in_frame`` is the tag's
in-frame flag (in frame and multiframe locked). STATUS IN_FRAME is the
aligner's in-frame state alone, and OOF is its inverse.

13.6 Transmit
-------------

The transmit model samples ``scramble_en`` and ``fec_en`` when it sends line
word 0 of a frame, that is at the client word 816 words later than the first
word of that frame. With ``fec_en`` clear, the FEC area is filled with zeros
before scrambling. A start-of-frame flag on a word that is not frame word 0
of the locked counter is counted and ignored.

14. Area
========

14.1 Structure estimates
------------------------

The limit is 450,000 standard cells per instance, macros excluded. Each
unit was estimated structure by structure before its rework, from the bits
it holds and the cells that a bit or a small part costs in the ASAP7 slow
corner library when synthesized alone. A held flip-flop costs three cells
(flop, hold select, inverter) and one to two behind a clock gate of the
``zf_clock_gate`` wrapper. A bank bit with an increment and a clear costs
three cells behind a clock gate, and four without one. A general GF(2^12)
product costs about 190 cells. The estimates are given in the next table.

.. list-table:: Structure estimates
   :header-rows: 1
   :widths: 12 36 22 12

   * - Unit
     - Structure
     - Size
     - Estimate (cells)
   * - zf_rx_align
     - FAS search at 320 offsets, flywheel, descrambler
     - 
     - 16,600
   * - zf_rx_map
     - Inner syndrome ring, four cells a bit
     - 10,240 bits
     - 41,000
   * - 
     - Inner parity evaluation, slot placement, weights and control
     - 
     - 8,800
   * - 
     - Outer row registers and Horner accumulators behind 64 gates
     - 6,144 bits
     - 10,400
   * - zf_sched
     - Inner and outer lane banks, rotating behind a gate per codeword
     - 32,768 bits
     - 100,200
   * - 
     - Clean and zero tests, port decode, read heads, control
     - 
     - 17,700
   * - zf_inner
     - Four engines: Berlekamp-Massey, affine form, elimination, roots
     - 
     - 48,200
   * - zf_outer
     - Four Chien engines of 128 positions
     - 6,144 value bits
     - 76,800
   * - 
     - Key-equation solver, two paths
     - 282 products
     - 53,900
   * - 
     - Closed-form solver, locator and result stores behind gates, control
     - 10,176 stored bits
     - 45,200
   * - zf_xupd
     - Power units, eight GF(2^12) and eight GF(2^10)
     - 16 units
     - 27,400
   * - 
     - Group FIFOs, position maps, count rules of two fronts
     - 224 entries
     - 32,000
   * - 
     - Flip stores of 512 inner and 128 outer positions, port choice
     - 13,440 bits
     - 34,000
   * - zf_bufctl
     - Flip rings of 52 classes, depth 18, behind a gate per entry
     - 14,040 bits
     - 29,900
   * - 
     - Stream paths, 52 read-modify-write engines, merge, counters
     - 
     - 36,000
   * - zf_rx_out, zf_regs
     - Counters, snapshots, registers
     - 
     - 7,100
   * - zf_tx
     - Inner encoder states in two rings of 128 codewords
     - 10,240 bits
     - 34,700
   * - 
     - Held parity of the unsent half block behind 16 gates
     - 5,120 bits
     - 11,900
   * - 
     - Outer encoders, scrambler, store ports and control
     - 
     - 16,000
   * - zf_top
     - Wrappers and glue
     - 
     - 5,000
   * - Sum
     - 
     - 
     - 652,800

14.2 Floor against the limit
----------------------------

The sum of the estimates misses the limit by about 203,000 cells. The
structures that set the floor are the syndrome state (the lane banks of
zf_sched and the accumulators of zf_rx_map, about 141,000 together at three
to four cells a bit), the Chien engines and the two-path key-equation solver
of zf_outer (about 131,000), which the lane bound requires at this rate, and
the flip storage of zf_xupd and zf_bufctl (about 64,000), whose depth is set
by the correction cap and the class budgets. The synthesized figures of each
unit and of the full-size design are given in the README with the make target
that measured them.
