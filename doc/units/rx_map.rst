..
   ==========================================================================
   rx_map.rst
   Microarchitecture of zf_rx_map
   ==========================================================================

###################################
zf_rx_map microarchitecture
###################################

1. Design
=========

zf_rx_map computes the syndromes of every block while its 816 aligned words
arrive, one word per cycle with any pattern of gaps. It accumulates the 8 odd
syndromes over GF(2^12) of the block's 64 outer codewords and the 4 odd
syndromes over GF(2^10) of its 256 inner codewords, and hands the whole set to
zf_sched for one cycle with the block's last word (row 7, word 101). The unit
is a three-stage pipeline: an input register, a stage register that holds the
word with its position, and the accumulators. The accumulators restart on the
next word, so no word is lost between blocks.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ==================  =======================================================
   Module              Content
   ==================  =======================================================
   zf_rx_map           Block sequence, admission, column weights, pipeline
   zf_inner_slots      Word bits and parity pieces onto the inner ring slots
   zf_inner_syn        Inner syndrome ring and parity evaluation
   zf_outer_syn        Outer Horner accumulators and row registers
   ==================  =======================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_rx_map

   ================  =====  ==========  ===============================================
   Port              Dir    Width       Description
   ================  =====  ==========  ===============================================
   i_valid           in     1           Aligned word valid (zf_rx_align ``o_valid``)
   i_data            in     320         Aligned, descrambled word
   i_tag             in     12          Block row, word, in-frame and relock flags
   i_cfg             in     4           Decode settings sampled with the word
   i_wr_addr         in     12          Store address of the word (zf_bufctl)
   o_word_valid      out    1           ``i_valid`` delayed by ``MAP_LATENCY``
   o_word_relock     out    1           Relock flag of that word
   o_blk_valid       out    1           Last word of a block, one cycle
   o_blk_admit       out    1           Block may be decoded
   o_blk_cfg         out    4           Settings of the block's last word
   o_blk_base        out    12          Store address of row 0 word 0
   o_syn_in          out    256 x 40    Inner syndromes, index ``c``
   o_syn_out         out    64 x 96     Outer syndromes, index ``8r + j``
   ================  =====  ==========  ===============================================

``o_word_valid`` and ``o_word_relock`` follow the input by ``MAP_LATENCY`` = 3
cycles. ``o_blk_valid`` is set in the cycle of the ``o_word_valid`` of row 7
word 101, and the syndromes, ``o_blk_admit``, ``o_blk_cfg`` and
``o_blk_base`` are valid in that cycle only.

3. Block sequence and admission
===============================

The unit keeps the tag that should follow the last valid word: the next word
of the row, or word 0 of the next block row after word 101. A word starts a new
accumulation when it is row 0 word 0 or when its tag differs from the expected
one. Such a restart clears the inner and outer accumulators before the word is
added. A block is admitted when its accumulation started at row 0 word 0 and
every one of its 816 words, in sequence, was in frame with a clear relock flag,
and when the decode enable of the last word is set. ``o_blk_valid`` is raised
for every row 7 word 101, admitted or not. The syndromes of a block that is not
admitted carry no meaning, and in simulation they can be unknown until the
first restart after reset.

4. Outer syndromes
==================

Words 0 to 97 of a row carry 40 bits of each of the row's eight outer
codewords, at offsets ``8m + j`` for codeword ``j``. These 40 bits have
consecutive degrees, so one Horner step per word suffices. For each codeword
and odd ``e`` from 1 to 15 the accumulator becomes

``S = S a^(40e) + sum_i b_i a^(e i)``

where ``b_i`` is the bit of degree ``i`` within the word's 40 bits. Word 0 of a
row starts from zero. At word 97 the row's 768 syndrome bits are copied into
that row's holding registers, which drive ``o_syn_out``. The accumulators and
the holding registers are clocked through clock gates (zf_clock_gate), one for
each codeword of the accumulators and one for each row and codeword of the
holding registers, so their flip-flops need no hold path. The accumulator
gates are enabled by words 0 to 97 of a row, and the gates of row ``r`` by its
word 97. Row 7 needs no
holding registers, because its accumulators are not touched between its word
97 and the next block's first word. The next block overwrites row 0 at its
word 97, long after the output cycle.

5. Inner syndromes
==================

5.1 Ring
--------

The 256 inner accumulators form a ring of slots. Slot ``s`` holds codeword
``(s + q) mod 256``, where ``q`` is the first column of the last payload word,
so a column position ``p`` always lands on the same slot. A payload word
starts at stream index ``n0 = 30592 r + 320 w``, which is a multiple of 64, so
it begins ``64 * phase`` bits into column ``q0 = n0 div 256`` and spans
columns ``q0`` and ``q0 + 1`` only. The bit at position ``p`` of ``q0`` is
placed on slot ``p`` and the bit at position ``p`` of ``q0 + 1`` on slot
``(p + 1) mod 256``, which takes a four-way select by phase and no rotation.
Word 95 contributes its first 192 bits, and words 96 to 101 contribute no
payload bits.

Before a word is added, each slot takes the value of the slot 0, 1 or 2 places
ahead, as ``q0`` of the word exceeds ``q`` by 0, 1 or 2. Other words and gaps
leave the ring in place, and a restart selects none of the three, which
clears it. After the last payload word of a block ``q`` is 955, so
``o_syn_in`` reads codeword ``c`` from slot ``(c - 187) mod 256``.

5.2 Column weights
------------------

The accumulator of each codeword holds the exact syndrome contribution of the
bits seen so far, so it is never scaled. The bit of column ``q`` adds
``a^(e(995 - q))``. The weights of columns ``q0`` and ``q0 + 1`` are shared by
all 256 slots and come from a running register, which steps back by
``a^(-e)`` per column and is loaded with ``a^(995e)`` at row 0 word 0. Each
slot selects one of three shared values (first column, second column or their
sum) by its two lane bits, and adds it to its accumulator.

5.3 Parity words
----------------

Words 98 to 101 of row ``r`` hold the parity of codewords ``32r`` to
``32r + 31``, eight codewords per word, 40 bits each at degrees 39 to 0. A
fixed network evaluates each 40-bit piece at ``a^e``. The eight codewords of
a word lie in eight consecutive slots, which are decoded from the word's
index within the block and ``q``. The eight results are rotated by
``q mod 8``, so that slot ``s`` always reads result ``s mod 8``, and they take
the first-column weight of those slots, since a parity word carries no
payload.

5.4 Cost
--------

Each accumulator bit is a flip-flop, a three-way select of the ring step, a
three-way select of the increment and an XOR, 4 cells. The step select also
clears the ring, since a restart selects no source. The library has no
AND-XOR cell and no select of four products, so neither the XOR nor the
increment select can take over the work of the step select. Horner steps per
column would need no increment select, but the parity of codeword ``c``
arrives in row ``c div 32`` while all codewords step on to row 7, so it would
have to be scaled and added through a full XOR on every bit.

6. Verification
===============

The unit testbench (dv/unit/zf_rx_map) writes every driven word into a block
buffer of a C++ reference, which computes all syndromes from the reference
model's block map and BCH codes. Every syndrome of every block that started at
row 0 word 0 and stayed in sequence is compared. The results are listed in the
next table.

.. table:: Unit test results

   ===============================================  ======================================
   Check                                            Result (seed 1, both simulators)
   ===============================================  ======================================
   Inner and outer syndromes against the reference  12 blocks, every codeword equal
   Blocks of random data                            10, at full rate and with 5% and
                                                    30% input gaps
   Blocks of sparse single-bit errors               2
   Admission                                        Equal to the rule on 16 block outputs
   ``o_word_valid`` and ``o_word_relock``           Equal to the input 3 cycles earlier,
                                                    every cycle
   ===============================================  ======================================

The admission cases are a word out of frame, a relock at block row 4, decode
disabled on the last word only and on every word but the last, a start in
mid-block, a skipped word, a repeated word, a restart at row 0 word 0 in
mid-block, and a reset in mid-block followed by the rest of that block. The
test also passes with seeds 2 to 5, and from a random start state of the unit
(seed 7) in the event-driven simulator.

The assertion a_column_step expects the last payload column to be known when
a stream in sequence reaches a payload word. zf_rx_align resumes its stream
at word 0 of a row after a reset or a relock, so this holds in the block. A
unit stream that resumes on words 96 to 101 of a row would reach its next
payload word with the column at its reset value and fail the assertion. The
unit testbench drives no such stream.

7. Synthesis
============

7.1 Structure estimate
----------------------

The share of the unit is 45,000 cells. The unit was estimated part by part
before its rework, as shown in the next table, from the bits that each part
holds and the cells that a bit costs in the ASAP7 slow corner library.

.. table:: Structure estimate of zf_rx_map

   ==================  ================================================  ======  ======
   Part                Structure                                         Bits    Cells
   ==================  ================================================  ======  ======
   Inner ring          Flip-flop, step select, increment select, XOR     10,240  41,000
   Outer rows          Flip-flop behind one of 56 gates                  5,376   5,400
   Outer accumulators  Flip-flop behind one of 8 gates, word terms and   768     9,000
                       Horner steps
   Rest                Parity evaluation and rotation, slot placement,           10,000
                       column weights, pipeline, control
   Sum                                                                           65,400
   ==================  ================================================  ======  ======

The outer row registers already meet the rule of two cells a bit. Each is a
flip-flop behind its own gate, written from the shared accumulator output.
The accumulators and their networks are set by the line rate. The ring does
not allow the rule. Every slot receives one or two bits of every payload
word, so every bit changes on every payload word and keeps an increment
select and an XOR. Two other forms of the ring were estimated and give no
gain:

- Accumulators that stay in place behind a 256-lane rotator of the word bits
  drop the step select but need a clear gate on every bit at row 0 word 0,
  when every codeword takes a bit. That is again four cells a bit, plus about
  4,100 cells of rotator.
- Clock gates on the ring remove the hold only in gaps and in words 96 and 97.
  A parity word adds to eight slots that do not move, so the step select keeps
  its own-value term, and a three-way select costs one cell as a two-way one
  does.

The ring keeps its form, and its flip-flops now hold the complement of each
bit, which the inverted output of the library's flip-flops turns back without
an inverter on most bits. The ring is the structure that keeps the unit about
20,000 cells above its share.

7.2 Result
----------

The unit was synthesized alone at the slow corner with the project
constraints (``make SYNTH_THREADS=2 build/synth/zf_rx_map/synth.log``). The
result is given in the next table.

.. table:: Synthesis of zf_rx_map

   ==============================  ===========
   Result                          Value
   ==============================  ===========
   Cells                           66,009
   Flip-flops                      17,248
   Clock gates                     64
   Share                           45,000
   Worst slack, ideal clock        +296 ps
   Spare time, layout estimate     241 ps
   ==============================  ===========

The unit is above its share. It took 66,646 cells before the ring kept the
complement. The next table gives the cells by part, each
synthesized alone with the same script. Synthesis of the whole unit shares
logic across the parts, so the parts do not add up to the unit.

.. table:: Cells of zf_rx_map by part

   ====================================  ========  ========================================
   Part                                  Cells     Main users
   ====================================  ========  ========================================
   Inner syndrome ring (zf_inner_syn)    47,156    10,240 flip-flops, each with a ring step
                                                   select, an increment select and an XOR,
                                                   and the parity networks
   Outer accumulators (zf_outer_syn)     14,414    6,144 gated flip-flops, 8 Horner steps
                                                   of 96 bits, 64 clock gates
   Slot placement (zf_inner_slots)       1,173     Phase selects and parity slot decode
   ====================================  ========  ========================================
