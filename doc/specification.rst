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

The unit list of the requirements is kept with two departures, each set by
the schedule of section 8:

- zf_inner has four engines, not three. With three, the inner read of a half
  takes 86 cycles instead of 64, and the inner half no longer ends within its
  slot at full rate.
- zf_outer searches 512 positions a cycle, as eight engines of 64 would, with
  four Chien engines of 128 positions that run in rounds of four jobs. The
  rounds let the roots of one round be listed while the next round searches.

As the requirements ask, corrections of one codeword that meet in a cycle are
merged. Two crossings of one codeword and lane that leave a group port in the
same cycle go to the bank as one write that carries the sum of their
increments (section 8.6).

Everything runs on one clock, ``i_clk``, at 425 MHz, with one synchronous
active-low reset, ``i_rst_n``. Ports and registers are given in the interface
specification. This document gives every rule that the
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
been accepted. The requirement's figure of 32 rows is the most that a row may
take through the decoder, so the delay of 26 rows meets it. The transmit store
must hold a block of eight rows, and the storage limit of 1.1 Mbit then leaves
room for at most 27 receive rows. The client bus carries zeros in the FEC
columns (row bits 30,592 to 32,639).

6.2 Store
---------

The receive store is a delay line of 2,652 words addressed by a free-running
pointer that nothing restarts. A relock or a short row therefore never moves
data relative to the output. Each 320-bit word is stored as five 64-bit pieces.
Piece ``j`` (0 to 4) holds bus bits ``319 - 64j`` down to ``256 - 64j``.
Piece ``j`` of store word ``a`` goes to macro ``(5a + j) mod 52``, at macro
row ``(5a + j) div 52``. The 52 macros are single-port, 256 words of 64 bits,
with no write mask.

The transmit store holds eight rows of 96 words (overhead, payload and outer
parity positions) in 15 more macros of the same kind, and the outer parity is
computed as a row leaves it. The 67 macros hold 1,097,728 bits, within the
limit of 1.1 Mbit.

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
``FLIP_BUDGET_OUT`` bits (outer half) of each macro class. The decodes of a
half also fall into rounds, and each round may flip at most ``FLIP_ROUND_IN``
(inner) or ``FLIP_ROUND_OUT`` (outer) bits of each class. An inner round is
32 consecutive inner codewords (``32k`` to ``32k + 31``). An outer round is
four consecutive decodes of four or more positions that are accepted under
section 7.1, which are Chien decodes, counted in decode order from the start
of the half. Outer decodes of three or fewer positions form no round and
count against the half budget only. A decode that starts a new round
restarts the round counts, whether or not it is deferred. A decode that is
accepted under section 7.1 but would take a class past either budget is
deferred and counted as a flip deferral. It makes no change, and later
decodes of the half are still considered.

The half budgets are 20 and 13, the largest class loads of an inner and an
outer half that the model shows at the operating point (section 7.6) when no
flip budget applies. The round budgets are both 8. They bound the flips that
the last decodes of a half put on one macro, which sets the flip tail of
section 9.3. At the operating point the model defers no decode by them and
leaves the same residual errors as without them: 2,975,321 in 16,345 blocks
with ``make ber MODEL_THREADS=2 MODEL_P_HIGH= MODEL_BER_ARGS=--budgeted-only``,
with and without ``--flip-round-in 0 --flip-round-out 0``. In a run of 1,000
blocks (``build/model/zf_ber --p 3.83e-3 --blocks 1000 --threads 2 --seed 1
--budgeted-only``), round budgets of 4 and 4 deferred 351 decodes, 6 and 4
deferred 48, and 6 and 6 deferred 4. The rule needs a room per class for the
half and one for the round, for each lane, and no comparison between
positions of different decodes.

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

The cap bounds the flips of an inner half to 160, and the inner flip store
holds two inner halves at the cap (section 9.2).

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

The admission slot of a block is the slot whose last word is the block's last
word. Which lane an admitted block takes is decided from the slots of the
lanes' halves alone (section 8.2), never from the cycle in which a half ends.

8.2 Slots and lanes
-------------------

The time base is the slot, 136 aligned words. The slot grid starts at the word
after an admitted block's last word whenever no block is in a lane or waiting.
Consecutive blocks are 816 words, six slots, apart, so the grid stays aligned
to the block grid. Each slot has an inner unit and an outer unit. There are two
lanes. Lane 0 has the inner unit in even slots of the grid and lane 1 in odd
slots. A block runs its halves in consecutive slots of one lane, inner half in
the lane's inner slots and outer half in its outer slots. A half belongs to
the slot in which it is due, even when it starts or ends after that slot's
last cycle (section 8.3).

At admission, the block enters the lane that has the inner unit in the next
slot, if that lane is free. Otherwise it waits one slot and enters the other
lane, which is then due for the inner unit, if that lane is free. With ``k``
the admission slot, the lanes are free as follows:

- The lane due in slot ``k + 1`` is free if it holds no block, or if its half
  of slot ``k`` is its block's last half. A lane holds no block at the
  admission when its block stopped at a half due before slot ``k``, even if
  that half was evaluated in slot ``k``.
- The other lane, due in slot ``k + 2``, is free if it holds no block, or if
  its half of slot ``k + 1`` is its block's last half, or if a relock in
  slot ``k`` cuts its block.

A block's last half is the outer half of iteration ``ITERATIONS``, or the half
of the slot in which a relock cuts it (section 8.4). A block that stops early
at its half of slot ``k`` frees its lane from the next admission on, whether
that half is evaluated before the admission cycle or after it. Every lane has
taken the step of slot ``k`` before the admission cycle (section 8.3), so the
rule reads only lane state that is settled then, and ``a_admit_lane_settled``
checks that at every admission while blocks are in decode.

With blocks arriving every six slots, every other block waits one slot, and
the last half of any block is due at most 13 slots (1,768 words) after its
last word. Every admitted block then finds a lane, which ``a_admit_has_lane``
checks, because a block that takes a lane at slot ``k + 1`` or ``k + 2`` runs
at most 12 halves, and the next block on the same lane comes 12 slots later.

8.3 Timing within a slot
------------------------

What a half does is set only by the rules of section 7, taken in decode order.
How long it takes is free: the corrections of a half may land at any time
before the next half of the lane reads the syndromes that they change, and
nothing in the decision of a decode depends on when it lands.

A half ends when its last update has landed. The scheduler then evaluates it
(early stop, last half, cut), whenever that happens. The lane's next half
starts at the later of two events: the slot boundary at which it is due, and
the evaluation of the lane's previous half. An outer half starts with its
commit to the outer decoder, which also waits until the lane's last solver
read is ``OUTER_COMMIT_GAP`` = 14 cycles old and the outer decoder has
delivered the other lane's half. A half that is still open at its slot's
last cycle therefore carries on, and its lane takes the boundary's step
(retire, enter, advance) once it has evaluated. There is no state in which an
open half is left without evaluation. The slot end is a deadline, and a half
that has not been evaluated by the next slot's end fails the assertion
``a_late_in_slot``.

The inner half of a lane reads that lane's inner syndromes once all of the
previous outer half's updates have landed. The key-equation solver of the
lane's next outer half reads its outer syndromes once all of the inner half's
updates have landed, ``KES_RATE`` = 4 codewords a cycle. Flips travel on
their own path and are not waited for (section 9).

The drain of a half is counted in codeword writes per group port and cycle.
A port writes ``GROUP_RATE`` = 2 codewords of its group a cycle, any two
(section 8.6). A group can take its whole budget from the last results of a
half, so its port needs ``ceil(budget / GROUP_RATE)`` writes after
``XUPD_INC_LATENCY``. The worst case of each kind of half at full rate is
given in the next table, in cycles from the cycle ``S`` in which the half
starts.

.. table:: Worst case of a half

   ==============================================  ============  ============  ==================================
   Step                                            Inner half    Outer half    Rule
   ==============================================  ============  ============  ==================================
   Landing check of the previous half              1                           One cycle
   Inner read of 256 codewords                     64                          ``IN_CW / INNER_ENGINES``
   Last result after the last read or the commit   13            130           ``INNER_LATENCY`` + 1,
                                                                               ``OUTER_DONE_LATENCY``
   First increment of the last result              6             6             ``XUPD_INC_LATENCY``
   Further writes of one full group                7             5             ``ceil(16 / 2) - 1``,
                                                                               ``ceil(12 / 2) - 1``
   Landing check                                   1             1             One cycle
   Solver read of 64 codewords                     16                          ``OUT_CW / KES_RATE``
   Evaluation                                      1             1             One cycle
   Evaluation at the latest                        S+109         S+143         ``SCHED_INNER_BOUND``,
                                                                               ``SCHED_OUTER_BOUND``
   Next half of the lane at the earliest           S+122         S+144         Gap of 14 after the last read,
                                                                               or the cycle after evaluation
   ==============================================  ============  ============  ==================================

An assertion checks the bounds ``SCHED_INNER_BOUND`` = 109 and
``SCHED_OUTER_BOUND`` = 143 at every evaluation, counted from the step cycle
``S``. Both are derived in the package from the rates and budgets above.

One iteration of a lane has two slots, 272 cycles at full rate. With both
worst cases one after the other the lane needs 122 + 144 = 266 cycles from
commit to commit, which leaves 6 cycles to spare. That is 2 short of the 8
that the target of 264 cycles would leave. The fixed latencies take 254 of
the 266 cycles and the drains the other 12. A third write a port cycle would
cut the drains to 8 cycles (262 in all), at the cost of a third power unit in
every group port. One cycle cut from ``XUPD_INC_LATENCY``, which counts
twice, would reach 264 as well.

From this bound, no lane ever falls behind the grid. Let ``B`` be the
boundary at which a lane's outer half is due and ``B - 136`` the one of its
inner half before it.

- If the inner half starts by ``B - 128`` (8 cycles after its boundary), it
  is ready to commit by ``B - 6``.
- The other lane's outer half was committed at ``B - 136`` and delivers its
  last decode by ``B - 6``, so the outer decoder is idle at ``B``.
- The commit therefore comes at ``B`` exactly, the outer half is evaluated by
  ``B + 143``, and the lane's next inner half starts by ``B + 144``, 8 cycles
  after its own boundary.

A block enters a lane at a boundary, at most 8 cycles late when the previous
block's last half is still open, so the chain starts within the same limit.
Every commit thus comes in its boundary cycle and every inner half starts at
most 8 cycles after its boundary. Every half is evaluated before the next
slot's boundary or, for an outer half, at most 7 cycles after it, so
``a_late_in_slot`` can never fail, and its margin is about 130 cycles. Gaps
in the input make slots longer in cycles and the halves no longer, so full
rate is the worst case.

The same chain bounds the commit of a block's last half. That half is an
outer half, and its commit waits only for the gap after its own solver read
and for the other lane's outer half, both over before its boundary ``B``.
Its latest commit is ``B + lambda_max`` with ``lambda_max`` = 0, and its
last decode comes by ``B + 130``, which section 9.3 takes as its start.

The two lanes never meet at a unit under this bound. An inner half ends its
reads by cycle 116 of its slot, so the inner read port and the solver port
are free when the other lane's inner half starts in the next slot. An inner
half writes the outer banks' group ports and an outer half the inner banks'
ports. The increments of an outer half end by cycle 141 after its commit, 5
cycles into the next slot, while the next outer half's first increment comes
``OUTER_FIRST_DEC + XUPD_INC_LATENCY`` = 26 cycles after its commit. Those of
an inner half end by cycle 99 of its slot, while the next inner half's first
increment comes no earlier than cycle 21 of the next slot.

The full-rate worst case is driven in simulation with stand-ins for zf_outer
and zf_xupd that hold every half at the latencies of the table. The measured
figures are given in the zf_sched unit documentation.

8.4 Relock cut
--------------

A relock with an aligned word in slot ``k`` of the grid stops every block in a
lane at the end of the half that is due in slot ``k``, and counts it as cut.
A relock that comes while a lane's half of slot ``k - 1`` is still open
belongs to the half of slot ``k``. A block that waits for its lane in slot
``k`` is not started, passes undecoded and is counted as cut, with zero
uncorrectable counts and in no other counter. The grid restarts at the next
admitted block.

8.5 Handoff at the block boundary
---------------------------------

The next block's syndromes start to accumulate in the cycle after a block's
last word, so all syndromes of an admitted block move in its admission cycle
into the banks of the lane that will decode it. That lane is free for the
move. Its previous block holds no bank any more, or runs its last outer
half, or, for a block that waits, runs the inner half of its last iteration
and has made its last solver read. The outer half of iteration ``ITERATIONS``
writes neither bank of its block, so the move can happen while it is still
open. The block then enters
the lane when the last half has been evaluated.

The solver read of the other lane's inner half of slot ``k`` is always over
when a waiting block moves in. That half starts at most 8 cycles after its
boundary and makes its last solver read at most 108 cycles after its start
(section 8.3), so the read ends by cycle 116 of the slot, and the admission
comes at cycle 135. The RTL still checks the read at the move and refuses
an admission that would meet it open, counting the block as cut. No stream
that keeps the bound of section 8.3 reaches that case, and
``a_admit_has_lane`` fails if one does.

The last half of a block is the outer half of iteration ``ITERATIONS``. Its
accepted decodes flip their bits, but add nothing to the block's inner
syndromes and clear none of its outer syndromes, since neither is read again.
The stop counts of section 7.5 are taken as follows:

- A block that stops clean counts no inner and no outer codeword.
- Otherwise, its inner count is the number of inner codewords not clean at
  the end of its last inner half, and its outer count is the number of outer
  codewords not clean at the end of its last half, decodes of that half
  included. For a block cut at an inner half, the outer count is taken with
  the crossings of that half applied.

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

Each port has ``GROUP_RATE`` = 2 sub-ports and writes up to two codewords of
its group a cycle. Any sub-port can carry any codeword of the group, and a
port sends its crossings oldest first. The sub-ports of one cycle name
distinct codewords of a lane. Two crossings of one codeword and lane that
would leave in the same cycle are sent as one write on the first sub-port,
with the sum of their increments, and the second sub-port stays idle. A bank
therefore never takes two writes to one codeword in a cycle, and two
crossings take one cycle whatever codewords they name. All of a group's
crossings can come from the last results of a half (four inner decodes of
four positions, or the last Chien decodes), so the drain after the last
result is ``XUPD_INC_LATENCY`` plus ceil(budget / ``GROUP_RATE``) less one
cycles, which is 6 + 7 = 13 cycles for an inner half and 6 + 5 = 11 for an
outer half. A last Chien round that delivers its results up to
``OUTER_DONE_LATENCY`` = 130 cycles after the commit with a full budget of 12
corrections on inner group 0 is such a case.

The ports serve both lanes and keep the order in which corrections arrive.
An outer half starts only after the outer decoder has delivered the other
lane's outer half, and its first decode comes ``OUTER_FIRST_DEC`` = 20
cycles after its commit, later than the 11 cycles that the other lane's
drain can take. The drains of two outer halves therefore never meet at a
port. An inner half starts at its own boundary or later, 136 cycles after the
other lane's boundary, so its first increments reach a port after the other
lane's inner half has drained, unless that half started more than about 60
cycles late. A port then takes the earlier lane's crossings first, in arrival
order, and the later half lands after them.

The budgets cost residual errors, because the largest group loads at the
operating point are about 60 in an inner half and 55 in an outer half. The
model figures are given in the next table (``build/model/zf_ber --p 3.83e-3
--blocks 4000 --budgeted-only`` with ``--group-in`` and ``--group-out``,
9.8 x 10^8 payload bits).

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

The second sub-port doubles the power units of the ports, 16 for GF(2^12)
and 16 for GF(2^10). With the second head copy, the joins and the second
port registers it added about 40,000 cells to zf_xupd in the build that
introduced it (``make build/synth/zf_xupd/synth.log``). The cells of the
present build are given by module in the zf_xupd unit documentation.

9. Corrections and flips
========================

9.1 Flip path
-------------

Every accepted position flips one bit of the receive store. zf_xupd turns it,
at acceptance, into a flip that names a macro, a macro row, a macro bit, a
payload mark (section 11) and the tag of its block (section 9.4). The crossings of a result leave at acceptance for
the group ports (section 8.6). Its flips enter the flip store of the front
end that decided it, 320 positions for inner results and 272 for outer
results, which offers them on ``FLIP_PORTS`` ports. zf_bufctl takes a port's
flip into the queue of the read-modify-write engine of its macro, and each of
the 52 macros has an engine of its own. Nothing ahead of the flip stores
waits for a flip, so no stream stalls zf_inner, zf_outer or a crossing. The
decode hold of zf_outer is tied low. The sizes of the flip path are given in
the next table.

.. table:: Flip path sizes

   ====================  =====  ==============================================
   Name                  Value  Meaning
   ====================  =====  ==============================================
   ``FLIP_PORTS``        8      Flips that zf_xupd offers in a cycle
   ``RX_MACROS``         52     Read-modify-write engines, one per macro
   ``FLIP_QUEUE_DEPTH``  4      Queue entries of one engine
   ====================  =====  ==============================================

An engine starts the oldest flip of its queue in cycle ``x`` when the macro
has no stream access in cycles ``x`` and ``x + 1`` and no flip of its own in
progress. It reads the 64-bit piece in cycle ``x`` and writes it back with
the flip mask in cycle ``x + 1``, so it starts at most one flip in two cycles
and takes at most one flip a cycle into its queue. In the read cycle, the
next flip of the queue lands with the same write, under a mask of two bits,
if it names the same piece and another bit. Two flips of one bit are never
merged, so both land. The write of the input word and the read of the output
word take 10 of the 52 macros each cycle and always have priority. No flip is
ever pending for a word when the word is read for output.

Both fronts of zf_xupd offer flips on the same ``FLIP_PORTS`` ports, the
outer front first. The flip store of a front is kept in eight banks of
decode order, one per port, and each bank offers its oldest flip. The ports
of one cycle name distinct macros, a candidate waits while a port names its
macro, and a flip stays on its port until it is taken. zf_bufctl takes a
port's flip when the queue of its macro has a free entry, counting a flip
taken in the previous cycle that has not yet entered it. A port therefore
waits only for the queue of its own macro, and no port ranks above another.
Two ports that name one macro, which zf_xupd never offers, are taken lowest
port first.

9.2 Flip storage
----------------

A macro receives at most ``FLIP_BUDGET_IN + FLIP_BUDGET_OUT`` = 33 flips from
the two halves of a slot, and its engine lands at least ``S(136)`` = 51 in a
slot (section 9.3). Because no macro shares its engine, this holds for every
macro at once, whatever the other macros receive, and the ports bring each
macro a flip every second cycle, faster than it can land them. The engines
therefore keep up with every stream within the count rules.

The flip stores hold what the queues cannot. A bank offers its flips in
decode order, so a bank head whose queue is full waits, and the flips behind
it in its bank wait too. The stores are therefore sized by halves rather than
by a rate. The outer store holds 272 positions, the most that one outer half
can flip (48 closed-form decodes of three positions and ``CHIEN_BUDGET``
Chien decodes of eight), and the inner store 320, two inner halves at the
correction cap. A store can then overflow only while it still holds a flip of
an earlier half of its kind: an outer flip at least one slot old when the
next outer half has written its last flips, or an inner flip at least two
slots old. Every flip leaves its store well before that, as the longest wait
of the next table shows, and the flips of a block's last half must land by
its first read anyway (section 9.3).

The figures come from a cycle model of the flip path as built
(``scripts/flip_store.py``, ``make flip-model``). It follows the stores, the
port choice of zf_xupd, the take rule and the 52 engines cycle by cycle,
leaves out merges, and times the outer decodes as zf_outer delivers them. It
repeats one slot pattern in four slots, at every one of the 52 stream phases.
The patterns keep every count rule of section 7.3. They cover the loads of the
flip engine scenarios, runs of one macro in decode order, one macro on every
eighth position of a store, random loads of 4 to 52 macros, and an outer
pattern found by a local search for the largest outer fill.

.. table:: Flip store fill and wait, cycle model

   ==========================================  ===========  =========
   Quantity                                    Model        Limit
   ==========================================  ===========  =========
   Largest inner store fill                    155          320
   Largest outer store fill                    137          272
   Longest wait from store write to landing    107 cycles
   Last landing of an outer half's flips       B+162        B+206
   ==========================================  ===========  =========

The searched outer pattern fills the outer store to 137 positions. Its first
Chien decodes, held back behind the closed-form decodes, put 11 flips on one
macro within eight cycles, and the banks that hold them wait while the next
Chien round arrives. A store of 128 positions, as first built, would overflow
under it. An overflow of a store fails the assertion ``a_no_overwrite`` of
zf_xupd and raises the internal error event STORE_FULL (section 9.4).

The outer front goes first on every port, but an outer head that waits for
its queue lets the inner head of its bank go. An outer half has at most 272
flips, 34 per bank, so the outer front wins a port over the inner front at
most 34 times in a slot. A flip on a port waits only for the queue of its own
macro, whichever front it came from. A fair choice between the two heads is
therefore not built.

9.3 Deadline
------------

Every flip of a block must land before the block's first word is read. Full
rate is the worst case, because gaps in the input only remove stream
accesses.

Commit. The last half of a block is an outer half, and its flips follow its
commit. Its boundary is ``B``, and its commit comes at ``B + lambda`` with
``lambda <= lambda_max``, where ``lambda_max`` covers every wait of the
commit (the lane's own inner half and the other lane's outer half at the
Chien engines). Once both worst-case halves of a lane fit 272 cycles (section
8.3), every commit is at its boundary and ``lambda_max`` = 0. The figures
below take ``lambda_max`` = 0, and a larger ``lambda_max`` adds to each of
them.

Service. At full rate a macro has a stream read and a stream write in two
consecutive cycles every 10 or 11 cycles. A macro that holds flips through
``L`` consecutive cycles lands at least

``S(L) = floor(20 L / 52) - 1``

of them, from any state of its engine. This was enumerated over all 52 phases
of the stream for ``L`` up to 300. Let ``L(n)`` be the least ``L`` with
``S(L) >= n``. An engine serves its queue in order and serves no other
macro, so no flip is passed by another. A flip taken at a port in cycle ``y``
enters its queue in cycle ``y + 1``, can be picked in ``y + 2`` and lands at
the earliest in ``y + 4``.

Backlog. With the queues as the only storage, at most ``FLIP_QUEUE_DEPTH``
flips are queued on a macro ahead of the flips of the last result of a half,
whichever lane and half they belong to. From ``B`` on, a macro receives at
most the half budgets of the two halves of the slot, so its flips are landed
by ``B + L(37) + 4`` = B+103 if no result comes later. The last results of
the half add at most the round budgets of the two halves on that macro,
``FLIP_ROUND_OUT + FLIP_ROUND_IN`` = 16 flips, behind at most
``FLIP_QUEUE_DEPTH`` queued ones.

Deadline. The last result of the last half comes no later than
``B + lambda_max + OUTER_DONE_LATENCY`` = B+130, and its flips are offered
``XUPD_FLIP_LATENCY`` = 6 cycles later. Every flip of the block therefore
lands by

``B + lambda_max + max(L(37), 136 + L(20)) + 4``

which is B+195 with the budgets of section 7.3 (``L(37)`` = 99, ``L(20)`` =
55). The slot of the last half ends at B+135, and the block's first word is
read 71 cycles later, at B+206 (word 1,837 after the block's last word is
presented 69 cycles after the slot ends, and the old word at its address is
read two cycles later). The margin is 11 cycles. The flips of the block's
earlier halves and of the other lane in the same slots are counted in the 37
flips and in the queue backlog. With the half budgets alone, without round
budgets, the tail would be ``L(37)`` = 99 cycles after B+136, past the read,
and with queues of eight entries the bound reaches B+205.

A cycle-exact model of one macro (``scripts/flip_service.py``, ``make
flip-model``) checks ``S(L)`` over all 52 stream phases and queues the tail
of the deadline on one macro at once: the 20 flips land within 52 cycles at
every phase, against ``L(20)`` = 55.

The bound counts the queues as the only storage. A flip of the last half can
also wait in its flip store behind flips of other macros in its bank (section
9.2), which the bound does not cover. Over its patterns, the cycle model of
section 9.2 lands every flip of an outer half by B+162, 44 cycles before the
read.
In the RTL the deadline rests on the assertion ``a_no_pending_at_read`` of
zf_bufctl in the top-level scenarios, and no proof covers it.
In silicon, a miss raises the internal error event FLIP_LATE (section 9.4).

9.4 Internal error detection
----------------------------

The count rules of section 7.3 and the sizes of sections 8.6 and 9 are meant
to keep every group FIFO, flip store and flip engine queue from overflowing,
and to land every flip before its block is read. Because the store bound and
the deadline rest on the cycle models and on simulation rather than on a
proof, the design also checks these bounds in operation. Four events are
detected, each a single-cycle pulse of the unit that sees it. They are listed
in the next table, with the simulation assertion that checks the same
condition.

.. table:: Internal error events

   ===  ==========  =========  ==============================================  ==========================
   Bit  Event       Unit       Condition                                       Assertion
   ===  ==========  =========  ==============================================  ==========================
   0    STORE_FULL  zf_xupd    A flip is written into a flip store bank that   ``a_no_overwrite``
                               is full (section 9.2)
   1    GROUP_FULL  zf_xupd    A crossing is pushed into a group FIFO that is  ``a_fifo_bound``
                               full (section 8.6)
   2    QUEUE_FULL  zf_bufctl  A flip is pushed into a flip engine queue that  ``a_used_range`` of
                               is full (section 9.1)                           zf_flip_engine
   3    FLIP_LATE   zf_bufctl  A flip of a block is still pending when the     ``a_no_pending_at_read``
                               block's first word is read for output
                               (section 9.3)
   ===  ==========  =========  ==============================================  ==========================

FLIP_LATE needs the block of every flip. A block takes a tag of two bits
when its first half starts, counted over both lanes in the order of the
first halves. First halves are at least one block apart and a block is read
2,652 words after its first word arrives, so the four blocks that can still
wait for output never share a tag. Every flip carries
the tag of its block. In every cycle zf_xupd gives zf_bufctl the number of
flips accepted for each tag, and at the start of a block's first half its
tag and the store address of its first word. zf_bufctl keeps one pending count per
tag, which rises by the flips accepted and falls by the flips landed, a
merged write counting two. When the word at the block's first address is read
for output, a count that is not zero raises FLIP_LATE. A flip is counted
from its acceptance, so the check covers a flip that waits in a flip store
as well as one in an engine queue.

After an event the data of the block concerned may be wrong. A lost flip
leaves its bit uncorrected, a lost crossing leaves a syndrome wrong for the
rest of the block's decode, and a flip that lands after its word was read
can change a word of a later block at the same store address. Nothing else
follows from an event. Decoding goes on, no unit holds, stalls or drops a
word because of it, and the row delay is kept.

Each event sets its bit of the register INT_ERROR, as numbered in the table.
The bits are sticky until software clears them by writing one, and they are
zero after reset. Any
event also sets the interrupt cause INTERNAL_ERROR. The register and the
cause are given in the interface specification (section 3).

No hold guard exists in the built design. The decode hold input of zf_outer
is tied low at the top level, so no hold can be raised and none is given a
cause. Only the simulation assertion that the hold is never raised is kept.

10. Transmit path
=================

The client transmit bus carries aligned rows, with a start-of-frame flag on
word 0 of frame row 0. The transmitter locks its frame counter to the first
start-of-frame after reset and then runs free. A later start-of-frame that
disagrees with the counter is reported and ignored. Words before the first
start-of-frame are dropped. Only the block's reset re-frames the transmitter,
and it also takes the receive direction out of frame, refills the receive
store and returns every register to its reset value.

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
once in each counter, so both counters exceed the distance by the same
amount and their difference is exact. An exact count must know at every
flip whether its bit was flipped before in its block. Without a search of a
RAM that takes a parity plane beside the receive store, 52 more macros or
851,968 bits, which the storage limit of 1.1 Mbit does not allow.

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
where the in-frame state changes. LOF is declared at the first frame start at
which the timer is at least ``LOF_TIME`` while out of frame, and cleared at
the first frame start at which it is at least ``LOF_TIME`` while in frame. A
``LOF_TIME`` of 0 acts as 1.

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
of the locked counter sets the TX_SOF_ERR cause and is ignored.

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
     - 10,000
   * - 
     - Outer row registers behind 56 gates, one cell a bit
     - 5,376 bits
     - 5,400
   * - 
     - Outer Horner accumulators behind 8 gates, word terms and steps
     - 768 bits
     - 9,000
   * - zf_sched
     - Inner and outer lane banks, rotating behind a gate per codeword
     - 32,768 bits
     - 100,224
   * - 
     - Select of two group sub-ports for each bank bit
     - 32,768 bits
     - 32,768
   * - 
     - Clean and zero tests, port decode, read heads of four inner and four
       outer codewords, control
     - 
     - 13,900
   * - zf_inner
     - Four engines: Berlekamp-Massey, affine form, elimination, roots
     - 
     - 48,200
   * - zf_outer
     - Four Chien engines of 128 positions
     - 6,144 value bits
     - 76,800
   * - 
     - Key-equation solver, four paths
     - 282 and 604 products
     - 113,600
   * - 
     - Closed-form solver, locator stores behind gates on shared write ports,
       result store, control
     - 10,176 stored bits
     - 43,000
   * - zf_xupd
     - Power units, two a group port, sixteen GF(2^12) and sixteen GF(2^10)
     - 32 units
     - 54,800
   * - 
     - Position maps of 16 inner and 8 outer positions
     - 24 maps
     - 6,000
   * - 
     - Class rooms for half and round, two lanes, two fronts, three
       cells a bit, and the class-load chain of four decodes
     - 2,080 bits
     - 9,800
   * - 
     - Group FIFOs of four entries, group and cap counters
     - 1,280 bits
     - 3,200
   * - 
     - Acceptance registers, flip push and hold
     - 
     - 1,500
   * - zf_bufctl
     - Engine queues and operation registers, 52 engines of 4 entries,
       two cells a bit, push select from 8 ports
     - 4,316 bits
     - 17,400
   * - 
     - Flip masks, landed-bit selects, exclusive-or and write select at 52
       macros, counters
     - 3,328 bits
     - 18,800
   * - 
     - Stream registers, write slots, output word select, pointer
     - 1,600 bits
     - 14,000
   * - zf_rx_out, zf_regs
     - Counters, snapshots, registers
     - 
     - 7,100
   * - zf_tx
     - Inner encoder states in two rings of 128 codewords behind 32 gates,
       three cells a bit
     - 10,240 bits
     - 31,000
   * - 
     - Held parity of the unsent half block, moved towards the read word
       behind 16 gates, two cells a bit
     - 5,120 bits
     - 10,600
   * - 
     - Outer encoders, scrambler, store ports, lane selects and control
     - 
     - 19,400
   * - zf_top
     - Event glue between the units, with the wrappers counted in the units
       that instantiate them
     - 
     - 20
   * - Sum
     - 
     - 
     - 704,112

14.2 Floor against the limit
----------------------------

The sum of the estimates misses the limit by about 254,000 cells. The
structures that set the floor are the syndrome state (the lane banks of
zf_sched and the accumulators of zf_rx_map, about 141,000 together at three
to four cells a bit), the Chien engines and the four-path key-equation solver
of zf_outer (about 190,000), which the lane bound requires at this rate, and
the power units of zf_xupd (about 55,000). Flip storage is about 9,000 cells
in the 52 engine queues of zf_bufctl, whose estimate of 50,200 then misses its
share of 20,000 through the engines, the stream path and the write path of
each macro, which every single-port macro without a write mask needs. The zf_xupd rows
estimate the flip path of section 9 without flip stores and group FIFOs of
four entries. The RTL keeps flip stores of 320 inner and 272 outer positions
(section 9.2), group FIFOs as deep as their budgets (section 8.6), and takes
the count rules on four decodes a cycle as two pairs, and it synthesizes to
222,543 cells (``make synth``). Its breakdown by structure is given in the
zf_xupd unit documentation. The synthesized figures of each unit and of the
full-size design are given in the README with the make target that measured
them.

The full-size design is synthesized with every unit kept in place, so that
its count splits into the units and the top level. The share of the top
level and its wrappers is 4,000 cells, taken as the full-size count less the
sum of the units synthesized alone. The next table gives each unit's count
alone and in place (``make synth``, macros excluded).

.. table:: Units alone and in the full-size design

   ===============  ==========  ==========  ==========
   Unit             Alone       In place    Difference
   ===============  ==========  ==========  ==========
   zf_rx_align      16,572      16,997      +425
   zf_rx_map        66,009      66,770      +761
   zf_sched         154,675     156,030     +1,355
   zf_inner         47,714      48,294      +580
   zf_outer         232,821     257,878     +25,057
   zf_xupd          222,543     222,947     +404
   zf_bufctl        52,171      52,972      +801
   zf_rx_out        6,436       6,344       -92
   zf_regs          545         617         +72
   zf_tx            58,237      61,094      +2,857
   zf_top itself                14          +14
   Total            857,723     889,957     +32,234
   ===============  ==========  ==========  ==========

The table comes from the run of ``make synth`` on the RTL of commit
db25c58, so the top level and its wrappers take 32,234 cells. Nearly all
of the difference is zf_outer, and none of it is structure that the unit
runs leave out. zf_top itself holds 14
cells (two inverters of the reset, the uncorrectable event, the gate of the Chien deferral count and the
join of the internal error events) and no register, and no
pipeline register sits between the units. The wrappers are instantiated inside the units and are counted there alone
and in place, so the clock gates of ``zf_clock_gate`` and the 67 macros
behind ``zf_ram_sp`` are the same in both. Buffers for fan-out are left to the
layout in both. The difference is the same logic mapped to other cells,
and most of it lies in zf_outer (25,057 of 32,234). In an earlier run, its
XOR trees took 22,073 fewer full-adder cells and 40,187 more two-input XOR
and XNOR cells in place than alone. Runs of zf_outer made by hand
outside make showed that its mapping does not follow the port delays of the
unit constraints (input delays of up to 70% of the period and output delays
of half of it left the full-adder count unchanged). Further hand runs put
zf_outer alone in a wrapper under the unit constraints. Kept as a module of
its own, in place or apart, it mapped to the larger count, and flattened into
the wrapper to the count of the unit alone. The growth therefore comes from
keeping the unit as a module, not from zf_top or the other units (zf_outer
microarchitecture, section 11.4).

Synthesized flat (``make synth`` before the units were kept in place), the
sources before the present rework gave 782,266 cells, 12,159 more than with the units in place and
39,581 above the sum of the units. The extra cells were mainly inverters
(16,772 above the units, against 3,178 in place). The flat run was therefore
replaced by the run in place, which is also the hierarchy that the layout
settings keep. The difference of 32,234 cells in the present run against
the share of 4,000 is a miss.
