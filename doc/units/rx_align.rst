..
   ==========================================================================
   rx_align.rst
   Microarchitecture of zf_rx_align
   ==========================================================================

###################################
zf_rx_align microarchitecture
###################################

1. Design
=========

zf_rx_align turns the scrambled line stream into aligned, descrambled words
with a frame position tag. It emits one aligned word for every input word,
``ALIGN_LATENCY`` = 7 cycles after the input word was accepted, with gaps in
the input valid repeated at the output. Aligned word ``k`` is the 320 bits of
the window (input word ``k - 1``, input word ``k``) that start at the current
offset. The word before the first input word after reset is all zeros.

The unit is split into four modules, listed in the next table.

.. table:: Modules

   ======================  ===================================================
   Module                  Content
   ======================  ===================================================
   zf_rx_align             Input window, frame control, flywheel, shifter,
                           outputs
   zf_rx_fas_search        Byte compares, offset matches, lowest offset,
                           confirm and in-frame FAS check
   zf_rx_descrambler       Scrambler pattern of every frame position
   zf_rx_mfas              Multiframe flywheel and block phase
   ======================  ===================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_rx_align

   ==================  =====  =====  ==============================================
   Port                Dir    Width  Description
   ==================  =====  =====  ==============================================
   i_valid             in     1      Line word valid
   i_data              in     320    Line word, bit 319 first on the line
   i_cfg               in     4      Decode settings, carried with the word
   i_descramble_en     in     1      Descrambler enable, carried with the word
   i_lof_time          in     16     Frame periods for LOF declare and clear
   o_valid             out    1      Aligned word valid
   o_data              out    320    Aligned and descrambled word
   o_tag               out    12     Block row, word, in-frame and relock flags
   o_cfg               out    4      ``i_cfg`` of input word ``k``
   o_in_frame          out    1      IF state after this word
   o_oof               out    1      Complement of ``o_in_frame``
   o_lof               out    1      LOF state after this word
   o_mfas_lock         out    1      Multiframe locked after this word
   o_relock_evt        out    1      Pulse with the first word of a new alignment
   o_oof_evt           out    1      Pulse with the word that enters OOF
   o_lof_evt           out    1      Pulse with the word that enters LOF
   ==================  =====  =====  ==============================================

The state outputs change only with ``o_valid`` and hold between words. The
event pulses are high only together with ``o_valid``.

3. Pipeline
===========

The datapath has seven register stages. Data registers carry no reset. The
valid bit of every stage and all control state are reset. The stages are
listed in the next table.

.. table:: Pipeline stages

   =====  ==============================================================
   Stage  Work
   =====  ==============================================================
   0      Input window of the previous and current word
   1      720 byte compares (0xF6 and 0x28 at 360 start positions), FAS
          errors at the current offset
   2      320 offset matches as six-input ANDs, lowest match in each
          group of 16, confirm at the candidate offset, FAS error count
   3      Lowest group, frame control, flywheel, event decisions
   4      Coarse shift by multiples of 16 bits (335-bit result),
          descrambler state for the word
   5      Fine shift by 0 to 15 bits, descrambler pattern
   6      Descramble, multiframe decision, output registers
   =====  ==============================================================

The search never builds a 48-bit comparator per offset. A byte compare at
window bit ``s`` serves every offset that places one of the six FAS bytes at
``s``. The FAS error count for the in-frame check is taken at the current
offset only, so it needs one 48-bit extraction.

The search stages read the current and candidate offsets from the frame
control one or two words before that word reaches it. This is safe because an
offset is used only 408 words after it was last written.

4. Frame control
================

4.1 States
----------

The frame control has three states, listed in the next table. OOF is any
state but LOCKED.

.. table:: Frame control states

   ============  ===================================================================
   State         Behaviour for each word
   ============  ===================================================================
   ST_SEARCH     The lowest matching offset becomes the candidate, ST_CONFIRM follows
   ST_CONFIRM    On the 408th word after the candidate, an exact match at the
                 candidate offset declares IF, anything else returns to ST_SEARCH
                 from the next word
   ST_LOCKED     At each flywheel frame start the FAS at the current offset is good
                 with at most 3 of 48 bits wrong, and the fifth bad FAS in a row
                 returns to ST_SEARCH
   ============  ===================================================================

When IF is declared at the current offset on a flywheel frame start, only the
state changes. Otherwise the offset is reloaded, the word is given frame row 0
word 0 and the relock flag, and the flywheel runs on from there.

4.2 Flywheel and loss of frame
------------------------------

The flywheel gives the first word after reset frame row 0 word 0. The LOF
counter counts flywheel frame starts after the word that last changed the IF
state, and treats the first word after reset as such a change. LOF is declared
at the frame start where the count reaches ``i_lof_time`` while OOF, and
cleared in the same way while IF. A value of 0 acts as 1. Reset starts the
unit out of frame without an OOF event.

4.3 Multiframe
--------------

The received MFAS is byte 6 of the descrambled frame row 0 word 0. It is
compared only on flywheel frame starts, with the rules in the next table, in
order of priority.

.. table:: Multiframe decisions at a frame start

   ===============================  ===============================================
   Condition                        Action
   ===============================  ===============================================
   Frame relock with this word      Count advanced, unlocked
   OOF after this word              Count advanced, previous value and mismatch
                                    run dropped
   Unlocked                         Locked, with the count loaded from the
                                    received value, if the previous frame was in
                                    frame and carried the received value minus
                                    one. Otherwise the count is advanced.
   Received value equals count + 1  Count advanced, mismatch run cleared
   Otherwise                        Mismatch run extended if the value follows the
                                    previous mismatch, else restarted at one. At a
                                    run of three the count is loaded from the
                                    received value, and a change of its low bit is
                                    signalled as a relock
   ===============================  ===============================================

The count is reset to 255, so the first frame after reset has count 0. The
block row of a word is its frame row plus four times the low bit of the
count. ``o_tag.in_frame`` is IF and multiframe locked.

4.4 Descrambler
---------------

The scrambler sequence restarts every frame, so its pattern depends only on the
frame position. Word 0 of frame row 0 takes a constant pattern with zeros on
the FAS. Every other word takes a 320-bit linear image of a 16-bit state, and
the state advances by 320 steps per word. Both matrices are computed at
elaboration from the generator polynomial. The enable is sampled with the
frame row 0 word 0 of each frame, from the ``i_descramble_en`` that came with
the input word that completed its window.

5. Verification
===============

The unit testbench (dv/unit/zf_rx_align) has its own OTU4 line source with
FAS, MFAS and the bit-serial scrambler, and a behavioural reference model of
the aligner. Every output word is compared with the model, and every word
that is in frame after a good lock is also compared with the source: data
after descrambling, frame position and block half. The scenarios are listed
in the next table.

.. table:: Unit test scenarios

   ==========================  ==========================================================
   Scenario                    Checked
   ==========================  ==========================================================
   Offsets                     26 offsets (0, 1, 2, 7 to 9, 15 to 17, 47, 48, 100, 159,
                               160, 255, 256, 271, 300, 318, 319 and 6 random): relock
                               exactly on the word that carries frame 1, multiframe lock
                               one frame later
   Bit slips                   A lost bit and an extra bit: OOF on the fifth flywheel
                               frame start after the slip, relock on the second FAS
                               after the search restarts
   Loss of signal              LOF three frames after reset with no signal, IF and LOF
                               clear at the expected words, IF again without relock at
                               an unchanged phase, relock at a new phase
   FAS errors                  A single error at the confirm restarts the search, 3
                               errors are tolerated, 4 bad FAS in a row are not enough,
                               the fifth declares OOF
   Multiframe                  An MFAS error in the relock frame or the next frame
                               delays the lock without moving the block boundary, a
                               single error while locked changes nothing, a wrong load
                               is replaced with a relock three frames later
   Descrambler enable          Enable changed at random times under 30% input gaps
   Random                      70 frames with random FAS and MFAS errors, slips, loss of
                               signal and phase jumps, ``i_lof_time`` from 0 to 3, block
                               half compared with the model only
   ==========================  ==========================================================

Every scenario starts with a reset under traffic. The latency of every word,
``o_cfg`` and the event pulses are checked throughout. The test passes in
the project simulator and in Verilator with seed 1, with more than 80,000
words checked against the source in each.

6. Synthesis
============

The unit was synthesized alone at the slow corner with the project
constraints. The result is given in the next table.

.. table:: Synthesis of zf_rx_align

   ==============  ===========
   Result          Value
   ==============  ===========
   Cells           16,554
   Registers       4,254
   Share           17,000
   Worst slack     +795 ps
   ==============  ===========

The run of ``make synth`` on the present RTL gives 16,572 cells, with a
worst slack of +889 ps with an ideal clock and +569 ps by the layout
estimate.

The synthesized netlist passes the unit testbench in the project simulator,
started from unknown values with the platform cell models.
