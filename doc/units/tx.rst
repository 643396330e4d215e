..
   ==========================================================================
   tx.rst
   Microarchitecture of zf_tx
   ==========================================================================

###################################
zf_tx microarchitecture
###################################

1. Design
=========

zf_tx turns client rows into framed, encoded and scrambled line words. It
locks a free-running frame counter to the first start-of-frame after reset,
writes the FAS and its own MFAS into every frame and keeps the stored part of
every row (words 0 to 95) in an eight-row transmit store. Each word is read
out of the store 816 words after it was written, in the cycle in which the
client word 816 words later arrives. On the way out the unit computes the
outer parity of the row, fills the FEC area and scrambles the frame.

The inner code is encoded by 256 encoder states in two halves of 128
codewords. The lower half encodes the words as they arrive. The upper half
encodes the same words a second time, read back from the store 458 words
later. The parity of each half is taken into a held register of 16 parity
words when the half starts its next block, so the register holds only the
parity that is still to be sent.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ==================  =======================================================
   Module              Content
   ==================  =======================================================
   zf_tx               Frame counter, FAS and MFAS, lagged position, output
                       word, pipeline
   zf_inner_step       Column step of one encoder half
   zf_inner_enc        Encoder states of one half (128 codewords)
   zf_tx_held          Held inner parity of the unsent half block
   zf_tx_store         Eight-row transmit store and its bank ports
   zf_outer_enc        Eight 40-bit parallel outer encoders
   zf_scrambler        Frame-synchronous scrambler
   ==================  =======================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_tx

   ==============  =====  =====  ====================================================
   Port            Dir    Width  Description
   ==============  =====  =====  ====================================================
   i_valid         in     1      Client word valid
   i_data          in     320    Client word
   i_sof           in     1      Word 0 of frame row 0
   i_scramble_en   in     1      Scrambler enable, taken at each line frame start
   i_fec_en        in     1      FEC enable, taken at each line frame start
   o_valid         out    1      Line word valid
   o_data          out    320    Line word
   o_locked        out    1      Frame counter locked (``STATUS.TX_LOCKED``)
   o_sof_err_evt   out    1      Pulse for a start-of-frame that disagrees
   ==============  =====  =====  ====================================================

Line word ``k`` is valid ``TX_LATENCY`` = 4 cycles after client word
``k + 816`` was accepted, counting client words from the first start-of-frame
as word 0. ``o_valid`` therefore repeats the client valid pattern and stays low
for the first 816 words. ``o_sof_err_evt`` is set one cycle after the
disagreeing word.

3. Framing
==========

Until it is locked the unit drops every client word. The first valid word with
``i_sof`` set becomes frame row 0 word 0 with MFAS 0. From then on every valid
word advances the counter (frame row, word, MFAS), and a later ``i_sof`` on a
word that is not frame row 0 word 0 pulses ``o_sof_err_evt`` and changes
nothing. On frame row 0 word 0, bytes 0 to 5 are replaced by the FAS and byte
6 by the MFAS count, which starts at 0, so every block starts at an even MFAS.
The block row is the frame row plus 4 for an odd MFAS.

4. Inner encoder
================

4.1 States
----------

The states follow the column map of the inner code. Half ``h`` (0 lower, 1
upper) holds codewords ``128 h`` to ``128 h + 127``. Every state is kept at
the first column ``q`` of the newest word, as

``P = sum b_q' x^(40 + q - q') mod g_in(x)``

so that after row 7 word 95 (``q`` = 955) ``P`` is the parity of the
codeword. A word starts at bit ``64 f`` of column ``q`` (``f`` = 0 to 3) and
spans columns ``q`` and ``q + 1``. The next word starts one or two columns
later.

The states of a half form a ring of 128 slots. Slot ``s`` holds codeword
``(s + q) mod 128`` of the half. A step of ``k`` columns multiplies every
state by ``x^k`` and moves it ``k`` slots down the ring, so the step needs no
lane rotation. Column bit ``j`` belongs to codeword ``(j + q) mod 256``, so
slot ``s`` takes column bit ``s`` or ``s + 128``, whichever codeword lies in
the half, and likewise the second column one position lower. A first-column
bit adds ``x^40 mod g_in(x)`` and a second-column bit ``x^39``. The reduction
of a step by ``x`` or ``x^2`` is formed from two feedback terms per codeword,
so each state bit has one two-way select (one step, two steps) and one XOR at
most. Row 0 word 0 selects neither step, which clears the states. After
column 955 codeword ``m`` of the half is in slot ``(m - 955) mod 128``.

The states of a half are clocked through 16 clock gates (zf_clock_gate), one
for each group of eight slots, which are open on the payload words and the
clear only. Gaps and words 96 to 101 therefore leave the states in place
without a hold path. The flip-flops keep the complement of each state, which
the inverted output of the library's flip-flops turns back at no cost.

4.2 Two passes
--------------

The lower half takes each word in its store cycle. The upper half takes the
word ``TX_LAG`` = 458 words later, read from the store in the store cycle and
encoded in the next. The read uses the bank that neither the output read nor
the write uses, because 458 is 2 modulo 3 (section 5). The upper half
therefore starts a block at row 4 word 50 of the following client block.

4.3 Held parity
---------------

The held register (zf_tx_held) contains 16 parity words. After a load, word
``w`` holds codewords ``8 w`` to ``8 w + 7`` of one half, codeword ``8 w + t``
at bits ``319 - 40 t`` down to ``280 - 40 t`` with degree 39 at the top. It
is loaded as shown in the next table, in the cycle in which the half clears
its states and before they change.

.. table:: Held register loads and reads

   =====================  ===================================  ================================
   Load                   Time (client block ``B + 1``)        Read for line rows
   =====================  ===================================  ================================
   Lower half of ``B``    Row 0 word 0, store cycle            0 to 3 of ``B``
   Upper half of ``B``    Row 4 word 50, cycle after store     4 to 7 of ``B``
   =====================  ===================================  ================================

Line row ``r`` sends the next four held words in its words 98 to 101. The
words are always read from word 0, and every read moves words 1 to 15 one
place towards it, so there is no read select. Exactly 16 reads fall between
two loads, and a load in the cycle of a read takes priority. The upper load
comes after row 3's last read and before row 4's first, which holds for any
lag from 407 to 503 words that is 2 modulo 3.

Each held word has its own clock gate, enabled by a load or, for words 0 to
14, by a read. A bit is a flip-flop and a three-way select (lower half,
upper half, next word). The move takes the inverted output of the next word's
flip-flop as it is, so a word that has moved ``k`` places is inverted when
``k`` is odd. The read restores it from the parity of the line word index,
since word 98 of every row reads an even held word.

5. Transmit store
=================

The store (zf_tx_store) holds words 0 to 95 of eight block rows, 768 words of five 64-bit
pieces, in 15 single-port macros of 256 words (zf_ram_sp). The macros form
three banks of five. Word ``w`` of block row ``r`` is kept in bank ``w mod 3``
at macro row ``32 r + (w div 3)``, and piece ``j`` (bus bits ``319 - 64j`` down
to ``256 - 64j``) in macro ``j`` of the bank. A stored word is read in its own
cycle, which returns the same row and word of the previous block, and written
in the next cycle. Consecutive stored words lie in different banks, so the
write of a word never meets the next read. The lagged read of the upper
encoder half takes the third bank of the cycle. Each macro sees at most one
access per cycle, and an assertion checks it.

6. Output word
==============

The word read from the store passes through eight 40-bit parallel encoders of
the outer code, one per codeword of the row. Each keeps a 96-bit remainder and
adds 40 message bits per word, or 24 bits in word 95. Each remainder is clocked
through its own clock gate, which is enabled by the stored words of the row.
Outer parity bit ``k`` of codeword ``j`` is row bit ``8(3824 + k) + j`` at
degree ``95 - k``. Bits 0 to 15 fill the last 128 bits of word 95 from the
remainder of that same cycle, and the rest fill words 96 and 97. Words 98 to
101 take the held inner parity, codeword ``c`` at row bit
``31360 + 40 (c mod 32) + k``, degree ``39 - k``. Client bits in the FEC area
are never used. When the FEC enable of the line
frame is clear, the FEC area is sent as zeros.

The scrambler adds the sequence of 1 + x + x^3 + x^12 + x^16 to every bit of
the frame but the 48 FAS bits. Its 16-bit state advances by 320 bits a word,
from a constant on frame word 0, where it starts after the FAS. The scrambler
enable and the FEC enable of a line frame that starts with line word ``k0``
are sampled in the cycle in which client word ``k0 + 816`` is accepted, and
travel with the words of that frame, so a line frame is never split between
two settings.

7. Verification
===============

The unit testbench (dv/unit/zf_tx) compares every line word with the
transmitter of the reference model. Independently of it, the testbench
descrambles every line word with a bit-serial C++ scrambler written from the
specification, rebuilds the blocks and computes all syndromes with the
reference model's block map and BCH codes. The results are listed in the next
table.

.. table:: Unit test results

   =============================================  ======================================
   Check                                          Result (seed 1, both simulators)
   =============================================  ======================================
   Line words against the reference model         Every word equal
   Inner and outer syndromes of every codeword    Zero in 13 blocks
   FEC area with FEC disabled                     Zero in 3 blocks
   Payload, FAS and MFAS                          Every line word, MFAS 0 up
   Delay                                          Line valid exactly 4 cycles after
                                                  client word ``k + 816``, every cycle
   Disagreeing start-of-frame                     One event, traffic unchanged
   =============================================  ======================================

The test covers client words before the first start-of-frame, full rate, 30%
input gaps, frames without scrambling, enables changed in mid-frame and on the
first word of a frame, and a reset in mid-frame followed by a new lock. It
also passes with seeds 2 to 5, and from a random start state of the unit
(seed 7) in the event-driven simulator. Assertions check that the lagged read
never meets another access in a bank, that each encoder half steps by one or
two columns, that the two halves never load the held register in the same
cycle, and that no more than 16 reads follow a load of the held register.

8. Synthesis
============

8.1 Structure estimate
----------------------

The share of the unit is 40,000 cells. Before the rework the unit was
estimated part by part, as shown in the next table, from the bits that each
part holds and the cells that a bit costs in the ASAP7 slow corner library.

.. table:: Structure estimate of zf_tx

   ================  ================================================  ======  ======
   Part              Structure                                         Bits    Cells
   ================  ================================================  ======  ======
   Encoder states    Flip-flop, two-way step select, XOR on 32 of 40   10,240  31,000
                     bits, 32 clock gates
   Held parity       Flip-flop, three-way select, 16 clock gates,      5,120   10,600
                     read correction on one word
   Outer encoders    Eight networks of 40 by 96 bits                   768     10,500
   Rest              Store ports, lane selects, scrambler, four                8,900
                     320-bit pipeline registers, control
   Sum                                                                         61,000
   ================  ================================================  ======  ======

Every state bit changes on every payload word, by one or two column steps
that the word decides, so each bit keeps its step select and its feedback
XOR. The rule of two cells a bit, written from a shared port, is met by the
held parity only. The estimate is therefore about 21,000 cells above the
share, and the encoder states and the outer encoders, which the line rate
sets, are the structures that keep the unit there.

8.2 Result
----------

The unit was synthesized alone at the slow corner with the project
constraints (``make SYNTH_THREADS=2 build/synth/zf_tx/synth.log``). The result
is given in the next table.

.. table:: Synthesis of zf_tx

   ==================================  ============
   Result                              Value
   ==================================  ============
   Cells                               58,252
   Flip-flops                          17,593
   Clock gates                         56
   Share                               40,000
   Worst slack, ideal clock            +617 ps
   Spare time, layout estimate         335 ps
   ==================================  ============

The run of ``make synth`` on the same RTL gives 58,237 cells and the same
slacks. The unit stays above its share. The next table gives the cells by
part. The
modules were synthesized alone with the same script, so the encoder half
includes about 1,280 inverters at its output ports that the whole unit does
not need. The last row is the unit less the parts above it.

.. table:: Cells of zf_tx by part

   ======================================  =======  ==============================================
   Part                                    Cells    Main users
   ======================================  =======  ==============================================
   Encoder half (zf_inner_enc), twice      16,965   5,120 gated flip-flops, step select, feedback
                                                    XOR, an inverter on the 8 bits of each slot
                                                    that have no XOR
   Held parity (zf_tx_held)                10,654   5,120 gated flip-flops with a three-way select
   Outer encoders (zf_outer_enc)           8,602    Eight 40-bit remainder updates, 8 clock gates
   Transmit store ports (zf_tx_store)      1,373    Write register, bank addresses, read selects
   Scrambler (zf_scrambler)                1,330    320-bit output mask
   Rest of the unit                        2,363    Frame counter, three 320-bit word registers,
                                                    output word assembly, column step control
   ======================================  =======  ==============================================

Before this rework the unit took 67,095 cells. The clock gates of the
encoder states removed their hold term, and the held register lost its
16-way read select and the inverters that its load path took when it kept
the true value. The outer encoders bypass only the 16 parity bits of each
codeword that word 95 sends, because the other 80 are read from the
registered remainder, and the full bypass had cost about 3,700 cells.
