..
   ==========================================================================
   rx_out.rst
   Microarchitecture of zf_rx_out
   ==========================================================================

###################################
zf_rx_out microarchitecture
###################################

1. Design
=========

zf_rx_out drives the client receive bus and keeps the sixteen event counters.
The receive store holds data only, so the unit rebuilds the tag of every
output word from the aligned stream. On the input side it watches the aligned
words of zf_rx_align and records each word whose tag is not the successor of
the previous tag. On the output side it counts the words read from zf_bufctl
and runs its own tag counter, which it loads from the record when the output
word index reaches it. Output word ``k`` is aligned word ``k``, so both sides
count words from reset, modulo 4,096.

The inputs that load wide logic are registered at the unit border: the
aligned word's valid and tag, the counter events and the snapshot request.
The client word path is not, because its two registers set
``RX_OUT_LATENCY``.

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_rx_out

   ================  =====  ========  ================================================
   Port              Dir    Width     Description
   ================  =====  ========  ================================================
   i_in_valid        in     1         Aligned word valid (zf_rx_align ``o_valid``)
   i_in_tag          in     12        Tag of the aligned word (``o_tag``)
   i_rd_valid        in     1         Output word valid (zf_bufctl ``o_rd_valid``)
   i_rd_data         in     320       Output word with corrections
   o_rx_valid        out    1         Client word valid
   o_rx_data         out    320       Client word, FEC columns zero
   o_rx_sof          out    1         Word 0 of frame row 0
   o_rx_in_frame     out    1         Tag in-frame flag of the word
   i_evt             in     79        Counter increments of this cycle (cnt_evt_t)
   i_snapshot        in     1         Snapshot request, one cycle
   o_counters        out    16 x 32   Snapshot registers, packed, index ``CNT_*``
   o_saturated       out    1         Pulse when a live counter reaches its maximum
   ================  =====  ========  ================================================

The parameter ``COUNT_W`` (default ``CNT_W`` = 32) sets the counter width. The
unit testbench uses a 10-bit instance to reach saturation.

3. Tag regeneration
===================

3.1 Successor
-------------

The successor of a tag has the next word of the row, or word 0 of the next
block row after word 101, the same in-frame flag and a clear relock flag. A
word whose tag differs from the successor of the previous word's tag, and the
first word after reset, pushes its word index and tag into the change queue.
The output side takes the queue head when its word index equals the head index,
and the successor of its last tag otherwise. The compare runs one cycle after
the aligned word, on its registered copy, so an entry is pushed one cycle
later. It is read 2,652 words later.

3.2 Queue bound
---------------

The queue has 8 entries of 24 bits in registers. A tag changes only on a word
that the aligner places at frame row 0 word 0: a relock, an IF or OOF
declaration, a multiframe lock or reload, or a new block half taken from the
received MFAS while the multiframe is unlocked. Two such words are at least one
frame (408 words) apart. A relock comes at least 409 words after the aligner
left the in-frame state (or after reset), and no tag changes while it is out of
frame. Every other change falls on a flywheel frame start. An entry
waits from its aligned word until the same word is read, 2,652 words and the
read latency later, so at most seven entries are pending. An assertion fires
on a push into a full queue, and the unit testbench reaches seven entries.

4. Client words
===============

The client word is registered twice after ``i_rd_valid``, so ``o_rx_valid``
follows ``i_rd_valid`` by ``RX_OUT_LATENCY`` = 2 cycles. The FEC columns are
cleared from the regenerated word index: the last 128 bits of word 95 and all
of words 96 to 101. ``o_rx_sof`` is set on word 0 of block rows 0 and 4, in
frame or not. ``o_rx_in_frame`` is the in-frame flag of the regenerated tag.

5. Counters
===========

``i_evt`` is registered twice and ``i_snapshot`` once, then each of the
sixteen live counters adds its increment with saturation in one cycle. On a
snapshot the live values are copied to the snapshot registers and the live
counters are loaded with the increment of the snapshot cycle, which therefore
counts in the new interval. In the cycle of the registered snapshot request
``o_counters`` shows the live values that the snapshot registers take at its
end, so the counters are visible one cycle after ``i_snapshot``, as a read in
the next APB transfer needs. The timing is given in the next table.

.. table:: Counter timing

   =====================================================================  ===========================
   Event in cycle ``t``                                                   Visible at the outputs
   =====================================================================  ===========================
   ``i_evt`` increment counted in a live counter                          Next snapshot
   ``i_snapshot``                                                         ``o_counters`` in ``t + 1``
   ``i_evt`` increment that brings a live counter to ``2^COUNT_W - 1``    ``o_saturated`` in ``t + 3``
   =====================================================================  ===========================

The saturation pulse leaves one cycle later than it did while ``i_evt`` was
registered once. The interrupt cause SATURATED is therefore set one cycle
later, which the interface allows, since it gives no latency for that cause.
The pulse comes from a register, and its compare uses no sum: a counter below
its maximum reaches it when its upper bits above the increment width are all
one and the inverse of its lower bits is nonzero and at most the increment.
An assertion checks this compare against the saturated sum.

``o_saturated`` pulses once each time a live counter reaches its maximum,
including again after a snapshot has cleared it. The counter indices and
increment fields follow ``CNT_*`` in zf_pkg.

6. Verification
===============

The unit testbench (dv/unit/zf_rx_out) drives an aligned tag stream with
relocks, in-frame changes and block-phase reloads at least one frame apart, a
stand-in for the store that reads aligned word ``k`` a few cycles after
aligned word ``k + 2652``, and random counter events and snapshots. Results
are listed in the next table.

.. table:: Unit test results

   ==========================================  ===================================
   Check                                       Result (seed 1, both simulators)
   ==========================================  ===================================
   Client data, start of frame, in-frame flag  About 20,000 words, each equal to
                                               the tag stream delayed
   Output latency                              2 cycles on every word
   Queue peak                                  7 entries
   Counters against a behavioural model        Every cycle, 32-bit and 10-bit
   Saturation pulses                           Every cycle, over 1,500 pulses
   ==========================================  ===================================

The test covers full rate, 15% and 20% input gaps, a reset under traffic and
the wrap of the word index at 4,096.

7. Synthesis
============

The unit was synthesized alone at the slow corner with the project
constraints (``make build/synth/zf_rx_out/synth.log``). It shares its
allowance with zf_regs. The result is given in the next table.

.. table:: Synthesis of zf_rx_out

   ==================================  ===========
   Result                              Value
   ==================================  ===========
   Cells                               6,436
   Registers                           2,083
   Slack by ideal clock and fan-out    +818 ps
   Slack by the layout estimate        +622 ps
   ==================================  ===========

The border registers add 93 bits, and the saturation compare without a sum
saves more cells than they cost.
