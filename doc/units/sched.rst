..
   ==========================================================================
   sched.rst
   Microarchitecture of zf_sched
   ==========================================================================

###################################
zf_sched microarchitecture
###################################

1. Design
=========

zf_sched holds the syndromes of the blocks in decode and runs the two decode
lanes. It takes a whole block's syndromes from zf_rx_map in one cycle, feeds
the inner engines four codewords a cycle and the outer key-equation solver
``KES_RATE`` = 4 codewords a cycle, applies the clears and increments that zf_xupd sends
back, and decides at every half boundary whether a block goes on, stops early
or is cut. It also counts blocks and their uncorrectable codewords.

Each lane owns one inner bank (256 codewords of 40 bits) and one outer bank
(64 codewords of 96 bits). A lane's role in a slot is chosen at the ports:
the read heads, the increment enables and the clears select the lane, and no
bank is ever copied into another. A bank is read in sequence by rotating it,
and every codeword sits behind its own clock gate, so a bank bit is a
flip-flop, one AO-type select and one XOR. The block's syndromes are loaded
into its lane's banks in the admission cycle, and a block that waits for its
lane waits in that lane's banks, so there is no holding bank.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ==================  ==========================================================
   Module              Content
   ==================  ==========================================================
   zf_sched            Group-port decoding, clear positions, banks and lanes,
                       read ports, half control outputs
   zf_sched_ctrl       Slot grid, admission, waiting block, block counters
   zf_sched_lane       Half sequencer, block state, counts and solved flags of
                       one lane, half length
   zf_syn_bank         Syndrome bank of one lane and kind, rotating and clock
                       gated, zero flag
   zf_clock_gate       Integrated clock gate wrapper
   ==================  ==========================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table. The group ports have ``GROUP_RATE`` = 2 sub-ports each, given as the
second dimension of their width. Every output depends on
registers only, so no input reaches an output in the same cycle. The read
ports pass the bank heads through a lane multiplexer without a register.

.. table:: Ports of zf_sched

   ===================  =====  =========  ==================================================
   Port                 Dir    Width      Description
   ===================  =====  =========  ==================================================
   i_word_valid         in     1          Aligned word from zf_rx_map, counts the slots
   i_word_relock        in     1          The word is the first of a new alignment
   i_blk_valid          in     1          Last word of a block, syndromes valid
   i_blk_admit          in     1          The block may be decoded
   i_blk_cfg            in     4          Decode enable and iteration count
   i_blk_base           in     12         Store address of row 0 word 0
   i_syn_in             in     256x40     Inner syndromes of the block
   i_syn_out            in     64x96      Outer syndromes of the block
   o_in_valid           out    1          Group of four inner codewords
   o_in_cw_valid        out    4          Codeword not clean
   o_in_tag             out    11         Lane, iteration, group, last group
   o_in_syn             out    4x40       Syndromes of codewords ``4 group + e``
   o_kes_valid          out    1          Solver read of four outer codewords
   o_kes_cw_valid       out    4          Codeword not clean
   o_kes_lane           out    1          Lane of the read
   o_kes_index          out    4          Read ``q``, codewords ``4 q + c``
   o_kes_syn            out    4x96       Syndromes of codewords ``4 q + c``
   o_kes_first          out    1          Read 0
   o_kes_last           out    1          Read 15
   o_commit_start       out    1          Outer half of ``o_commit_lane`` begins
   o_commit_lane        out    1          Lane of the commit
   o_discard_valid      out    1          Drop the solver results of ``o_discard_lane``
   o_discard_lane       out    1          Lane of the discard
   i_outer_done         in     1          Last decode of the committed half delivered
   i_outer_done_lane    in     1          Lane of the done pulse
   i_in_clear_valid     in     4          Clear of inner codeword ``i_in_clear_cw[e]``
   i_in_clear_lane      in     1          Lane of the inner clears
   i_in_clear_cw        in     4x8        Inner codewords to clear
   i_out_clear_valid    in     1          Clear of outer codeword ``i_out_clear_cw``
   i_out_clear_lane     in     1          Lane of the outer clear
   i_out_clear_cw       in     6          Outer codeword to clear
   i_out_inc_valid      in     8x2        Outer group port ``g`` valid
   i_out_inc_lane       in     8x2        Lane of the outer increment
   i_out_inc_index      in     8x2x3      Codeword ``8 index + g``
   i_out_inc            in     8x2x96     Outer increment
   i_in_inc_valid       in     8x2        Inner group port ``g`` valid
   i_in_inc_lane        in     8x2        Lane of the inner increment
   i_in_inc_index       in     8x2x5      Codeword ``32 g + index``
   i_in_inc             in     8x2x40     Inner increment
   i_xupd_busy          in     2          Updates of the lane still in zf_xupd
   o_lane_base          out    2x12       Store base address of each lane's block
   o_lane_iter          out    2x3        Iteration of each lane's current half
   o_half_start         out    2          A half of the lane begins
   o_half_inner         out    2          The half that begins is an inner half
   o_blk_decoded        out    1          A block stopped after running
   o_blk_undecoded      out    1          A block ended without admission
   o_blk_cut            out    1          A block was cut by a relock
   o_blk_clean          out    1          An admitted block was clean
   o_uncorr_inner       out    9          Inner codewords not clean at the stop
   o_uncorr_outer       out    7          Outer codewords not clean at the stop
   ===================  =====  =========  ==================================================

3. Banks
========

3.1 Operations
--------------

What each bank of a lane takes is listed in the next table. A codeword takes
at most one of rotation, increment and load in a cycle, and a clear opens its
clock with none of them selected.

.. table:: Bank operations

   ============  ==================================  ===============================================
   Bank          When                                Operation
   ============  ==================================  ===============================================
   Inner         Admission cycle                     Load of all 256 codewords from zf_rx_map
   Inner         Inner half, read                    Rotation by 4 codewords a read step
   Inner         Inner half, after each read         Up to 4 clears a cycle
   Inner         Outer half, except the last half    Up to two increments per inner group a cycle
   Outer         Admission cycle                     Load of all 64 codewords from zf_rx_map
   Outer         Inner half, before the solver read  Up to two increments per outer group a cycle
   Outer         Inner half, solver read             Rotation by 4 codewords a read
   Outer         Outer half, except the last half    One clear a cycle
   ============  ==================================  ===============================================

The banks hold data only and have no reset. Assertions check that increments
never meet a rotation, a load or a clear in one bank.

3.2 Bank bit
------------

Each codeword's registers are clocked through a zf_clock_gate whose enable is
the OR of rotation, load, its own clear and its own increment, so a register
holds without a multiplexer. The next value of a bit is

``(rotate and not cleared(p + STEP) and bank(p + STEP)) or (hit(p) and bank(p))
or (load and new(p))``, XOR ``data(p)``,

where ``data(p)`` is the increment of the group port that serves codeword
``p``, forced to zero unless that port carries an increment for this lane.
The data can be nonzero for codewords of the same port that are not hit, but
their clocks are closed then. The registers hold the complement of the
syndromes, because the library's flip-flops have only an inverted output.

3.3 Rotation
------------

The inner bank rotates by four codewords for each group that it issues.
After ``r`` steps, position ``p`` holds codeword ``p + 4r`` modulo 256, so a
full read of 64 steps returns every codeword to its own position. An inner
clear for codeword ``c`` is applied at position ``c - 4r``, with ``r`` the
lane's step count in that cycle, and a clear during a step zeroes the
codeword as it moves. The outer bank rotates by four codewords for each read
that it sends to the solver and is back in place after 16 steps. Increments
and outer clears always find the bank at rest and use codeword positions.

3.4 Group ports
---------------

Group port ``g`` of the outer kind carries outer codewords ``8 index + g``
and port ``g`` of the inner kind inner codewords ``32 g + index``. Any
sub-port can carry any codeword of its group, and the sub-ports of one cycle
name distinct codewords of a lane. Each port's data is gated by lane once,
and each codeword takes the data of the sub-port whose index names it. With
``GROUP_RATE`` = 2 that is one select a bank bit, about 32,768 cells for the
lane banks.

3.5 Handoff and the last half
-----------------------------

In the admission cycle zf_sched_ctrl names the lane that will decode the
block, and both banks of that lane load the block's syndromes from
zf_rx_map. That lane is the due lane, whose block has stopped or runs its
last outer half, or, for a block that waits, the other lane, whose block has
made its last solver read and runs its last half in the waiting slot. A last
half that is still open at the boundary goes on beside the loaded banks, and
the new block enters at its evaluation. A lane in its last half takes no increments into its inner bank and
writes no clears into its outer bank. It keeps a solved flag per outer
codeword instead, so its outer count stays exact.

3.6 Zero flag and counts
------------------------

The inner bank has a registered flag that all its codewords are clean, one
cycle behind the bank, which decides the early stop. The inner count of a
lane is kept from its reads: it restarts at the inner half's read, adds the
codewords read dirty and subtracts the clears of the lane. After the inner
half has landed it is the number of inner codewords not clean, and it is
kept through the outer half.

4. Half timing
==============

4.1 Grid
--------

The slot counter counts ``i_word_valid``. The cycle of the 136th word of a
slot is its end cycle, and the next cycle is the boundary cycle. An admission
while no block is in a lane or waiting restarts the grid: the admission cycle
is taken as a slot end and the next slot is even. Lane 0 has the inner unit
in even slots. No bank moves at a boundary.

4.2 Lane step
-------------

A lane takes the step of a boundary (retire its block, take a new one,
advance to the next half) in the boundary cycle if its half is settled then,
and otherwise in the first cycle in which it is. The lane then owes the step
and sets ``owed_r``. A half is settled when it has been evaluated and, for an
inner half that goes on to an outer half, when the solver's last read is
``OUTER_COMMIT_GAP`` cycles old and the outer decoder has no half open. The
half control outputs pulse in the step cycle. A block entry that arrives
while the step is owed is kept in the lane until the step. A lane never owes
a step at the next boundary, which ``a_late_in_slot`` checks.

4.3 Inner half
--------------

The steps of an inner half are listed in the next table, counted in cycles
from the step cycle ``S`` at full rate.

.. table:: Inner half of a lane

   ===============  ===============================================================
   Cycle            Step
   ===============  ===============================================================
   S                Step
   S+1              Updates of the lane checked landed
   S+2 to S+65      Groups 0 to 63 on the inner read port, clean codewords with
                    ``o_in_cw_valid`` low
   S+66 to S+78     Wait of ``INNER_LATENCY`` + 1 cycles for the last result
   from S+79        Landing check: ``i_xupd_busy`` of the lane low and no update
                    of the lane at the ports
   next 16 cycles   Reads 0 to 15 on the solver port
   next cycle       Evaluation: stop or go on
   ===============  ===============================================================

The solver port stays low for a block that was cut before its read began, and
the bank still rotates, so the outer flags are known for the count.

4.4 Outer half
--------------

The lane's outer half starts with ``o_commit_start`` in its step cycle.
zf_sched keeps the outer decoder's state from its own commits and
``i_outer_done``. After ``i_outer_done`` for the lane, the lane waits
``SCHED_DONE_WAIT`` = 1 cycle, then for ``i_xupd_busy`` low with no update of
the lane at the ports, and evaluates in the next cycle.

4.5 Evaluation
--------------

A lane evaluates one cycle after its half has landed, when the registered
zero flag of its inner bank is final. The block stops if any of these holds:

- A relock was seen while the half was due (cut).
- The half is the outer half of iteration ``ITERATIONS`` of the block.
- The half is not the last, its inner bank is clean and no outer codeword is
  pending.

A block that stops clean reports zero counts. Otherwise the inner count is
the one kept since its last inner half (section 3.6), and the outer count is
the number of pending outer codewords.

The outer codewords pending are those that the solver read found dirty and
that no clear has solved since. After an inner half this is the dirty count
of the read, and after an outer half it is the count that is left. An inner
half must evaluate by cycle ``S`` + ``SCHED_INNER_BOUND`` = S+109 and an
outer half by ``S`` + ``SCHED_OUTER_BOUND`` = S+143. Both bounds are derived
in zf_pkg from the rates and budgets of specification 8.3, so they follow
``GROUP_RATE`` and ``KES_RATE``.

5. Admission, cut and counters
==============================

5.1 Admission
-------------

In the end cycle in which ``i_blk_valid`` and ``i_blk_admit`` are high, the
block is clean if all its syndromes are zero. A clean block is counted and
enters no lane. Otherwise it enters the lane that has the inner unit in the
next slot if that lane is free (specification 8.2). Else it waits one slot
and enters the other lane. Both lanes have taken the step of the slot's
boundary by the admission cycle, so the rule reads lane state alone:

- The due lane is free if it is empty, or runs the outer half of its last
  iteration, or its block is cut in this slot.
- The other lane is free if it is empty, or runs the inner half of its last
  iteration, or its block is cut in this slot, and in every case its solver
  read is over.

A clean block is loaded too, into the lane that the rule chooses, but never
enters it. Loading it keeps the wide clean test off the path to the bank
clock gates. An early stop evaluated in the admission slot does not free the
lane for this admission. In either case the block's syndromes are loaded into the
chosen lane's banks in this cycle (section 3.5). A block that finds no lane,
or another block waiting, or the grid running while its last word is not a
slot end, is refused and counted as cut. Each of these cases fails an
assertion, and none is reached within the lane bound of specification 8.3.
The solver read test guards the banks only, since the other lane's read
ends by cycle 116 of the slot under that bound.

5.2 Relock cut
--------------

A relock word cuts every block at the end of the half that is due in the
slot of the word. A relock word in the boundary cycle, or while the lane owes
the step, belongs to the next half and is kept in ``cut_next_r``. A relock
drops a block that waits for its lane. If the solver has read the lane's
outer syndromes for a half that will not run, ``o_discard_valid`` is pulsed
in the step cycle, and the same is done for a block that stops early after
its inner half.

5.3 Counters
------------

The block counters and the count ports are pulsed as listed in the next
table. Each lane's stop report waits in a register of its own until the
count ports are free, lane 0 first, then lane 1, then a dropped or refused
block, so at most one stop is reported in a cycle.

.. table:: Block counter events

   ===================  =====================  =================================================
   Output               Cycle                  Event
   ===================  =====================  =================================================
   o_blk_undecoded      Block end + 1          Block ended without admission
   o_blk_clean          Block end + 1          Admitted block with all syndromes zero
   o_blk_decoded        Step + 1 to step + 3   Block stopped early or after its iterations,
                                               with its counts on ``o_uncorr_inner`` and
                                               ``o_uncorr_outer``
   o_blk_cut            Step + 1 to step + 3   Block in a lane cut, with its counts, or a
                                               waiting or refused block dropped, with zero
                                               counts
   ===================  =====================  =================================================

6. Timing at the ports
======================

The figures that the neighbouring units rely on are listed in the next
table.

.. table:: Port timing

   ==============================  ==================================================
   Figure                          Value
   ==============================  ==================================================
   Read ports                      Same cycle as the bank head, no register
   Commit, discard, half start     Step cycle of the lane, the boundary cycle or
                                   later
   Inner clear translation         Step count of the cycle in which the clear is at
                                   the ports
   Landing of an inner half        ``i_xupd_busy`` low from ``INNER_LATENCY`` + 1
                                   cycles after the last group, with no update at
                                   the ports
   Landing of an outer half        ``i_xupd_busy`` low from one cycle after
                                   ``i_outer_done``, with no update at the ports
   Last solver read to commit      ``OUTER_COMMIT_GAP`` cycles at least
   Commit to the other lane        After ``i_outer_done`` of the open half
   ==============================  ==================================================

zf_xupd must raise ``i_xupd_busy`` of a lane no later than one cycle after a
decode result of that lane reaches its inputs, and hold it until the last
update of the lane has been at its outputs.

7. Assertions
=============

The concurrent assertions are listed in the next table.

.. table:: Assertions

   ============================  ==================  ================================================
   Assertion                     Module              Check
   ============================  ==================  ================================================
   a_late_in_slot                zf_sched_lane       No lane owes a step at a slot end, so every
                                                     half is evaluated before the next slot ends
   a_half_bound                  zf_sched_lane       Every half is evaluated within the bound of
                                                     its kind
   a_commit_gap                  zf_sched_lane       A commit comes ``OUTER_COMMIT_GAP`` cycles
                                                     after the last solver read at least, with the
                                                     outer decoder idle
   a_no_boundary_owed            zf_sched_lane       A lane never owes two steps
   a_live_inner_range            zf_sched_lane       The inner count never runs below zero
   a_enter_free                  zf_sched_lane       A block enters an empty or retiring lane at
                                                     its step, for an inner half
   a_inner_read_landed           zf_sched_lane       An inner half never starts with updates of
                                                     its lane in flight
   a_no_update_when_empty        zf_sched_lane       No update or clear for a lane without a block
   a_iterations_range            zf_sched_lane       Iteration count 1 to 6 at entry
   a_read_offset_home            zf_sched_lane       The inner read starts at step 0
   a_admit_on_grid               zf_sched_ctrl       A block that finds the grid running ends at a
                                                     slot end
   a_hold_single                 zf_sched_ctrl       Never two blocks waiting
   a_admit_has_lane              zf_sched_ctrl       An admitted block has a lane now or next slot
   a_one_entry                   zf_sched_ctrl       One lane entry per boundary
   a_report_kept                 zf_sched_ctrl       A stop report never meets a waiting report of
                                                     the same lane
   a_drop_kept                   zf_sched_ctrl       A drop report never meets a waiting one
   a_admit_lane_settled          zf_sched_ctrl       At admission while the grid runs, both lanes
                                                     have taken the step of the slot's boundary
   a_free_lane_stops             zf_sched_ctrl       A lane that admission frees by its last half
                                                     stops at that half
   a_admit_enabled               zf_sched_ctrl       Admitted blocks have decoding enabled
   a_iterations_set              zf_sched_ctrl       Iteration setting 1 to 6 at admission
   a_one_inner_reader            zf_sched            One lane reads its inner bank at a time
   a_one_kes_reader              zf_sched            One lane feeds the solver at a time
   a_load_clean                  zf_sched            A clean block loads as all-zero banks
   a_in_inc_half                 zf_sched            Inner increments only in a lane's outer half
   a_out_inc_half                zf_sched            Outer increments only in a lane's inner half
   a_in_clear_half               zf_sched            Inner clears only in a lane's inner half
   a_out_clear_half              zf_sched            Outer clears only in a lane's outer half
   a_in_port_distinct            zf_sched            The sub-ports of a group name distinct
                                                     codewords of a lane in a cycle
   a_out_port_distinct           zf_sched            The sub-ports of a group name distinct
                                                     codewords of a lane in a cycle
   a_no_update_without_block     zf_sched            No update for a lane without a block
   a_inner_read_not_busy         zf_sched            ``i_xupd_busy`` low for the lane at read start
   a_one_commit                  zf_sched            One lane commits at a time
   a_commit_idle                 zf_sched            A commit finds no outer half open
   a_done_after_commit           zf_sched            ``i_outer_done`` only for an open outer half
   a_commit_or_discard           zf_sched            Commit and discard never together
   a_inc_at_rest                 zf_syn_bank         Increment data only while the bank is at rest,
                                                     not loading and not clearing
   a_load_quiet                  zf_syn_bank         A load never meets a rotation or a clear
   a_clear_not_inc               zf_syn_bank         Never a clear and an increment on one codeword
   ============================  ==================  ================================================

8. Area and timing
==================

The structures were estimated before the RTL at three cells a bank bit. The
figures are given in the next table for ``KES_RATE`` = 4 and
``GROUP_RATE`` = 2, where each bank bit also takes the data of one of two
sub-ports.

.. table:: Estimate by structure

   ============================================  ===========================  ==========
   Structure                                     Size                         Estimate
   ============================================  ===========================  ==========
   Inner lane banks                              2 x 256 x 40 bits            61,440
   Outer lane banks                              2 x 64 x 96 bits             36,864
   Sub-port select of the increment data         32,768 bits                  32,768
   Clock gates, codeword enables and selects     640 codewords                1,920
   Group-port and clear decoding                                              2,500
   Read heads                                    544 bits                     600
   Inner zero flags                              2 x 10,240 inputs            7,000
   Handoff load term and fan-out                                              300
   Control                                                                    3,500
   Total                                                                      146,892
   ============================================  ===========================  ==========

Rotation and gating were weighed by the same estimate. A rotating bank
without clock gates needs a hold term besides rotation, increment and load,
which is four cells a bit, or 131,072 cells for the lane bits. Gated banks
that do not rotate keep three cells a bit but need 256-to-4 and 64-to-4 read
multiplexers of about 25,000 cells. Banks that rotate behind clock gates need
neither, so both are used.

The synthesis results of ``make SYNTH_THREADS=2
build/synth/zf_sched/synth.log`` are listed in the next table. The
``GROUP_RATE`` = 2 column was run on a local copy with that one constant
changed, since the group-port rate is set with the update unit's ports.

.. table:: Synthesis of zf_sched

   ============================  ===============  ===============  ===============
   Figure                        ``KES_RATE`` 2,  ``KES_RATE`` 4,  ``KES_RATE`` 4,
                                 ``GROUP_RATE``   ``GROUP_RATE``   ``GROUP_RATE``
                                 1 (before)       1                2
   ============================  ===============  ===============  ===============
   Cells                         153,635          153,287          154,880
   Registers                     33,274           33,272           33,272
   Clock gates                   640              640              640
   Worst slack, ideal clock      +159 ps          +120 ps          +91 ps
   Worst slack, layout estimate  +66 ps           +95 ps           +115 ps
   Share of the unit             94,000           94,000           94,000
   ============================  ===============  ===============  ===============

The worst path of the layout estimate runs from a lane's phase register to
its inner count at ``GROUP_RATE`` = 1, and to the solver port's valid flags
at ``GROUP_RATE`` = 2.

The second read of the solver cost nothing measurable, since the outer bank
rotates by four instead of two with the same select per bit. At
``GROUP_RATE`` = 2 a bank bit maps to a flip-flop, an AO332 for rotation,
hold and load, an AO32 for the sub-port data and an XNOR2, which is the
four cells of the estimate. At ``GROUP_RATE`` = 1 the present RTL comes out
at about the same count, because the increment data of each codeword is
gated by its own index match since any sub-port may carry any codeword.
Earlier RTL with one source a bit gave three cells a bit and 120,240 cells.
The present RTL, at ``KES_RATE`` = 4 and ``GROUP_RATE`` = 2, synthesizes to
154,675 cells, with a worst slack of +80 ps with an ideal clock and +41 ps by
the layout estimate (``make synth``). The unit is about 61,000 cells over its
share.

9. Verification
===============

The unit testbench ``dv/unit/zf_sched`` contains stand-ins for zf_inner,
zf_outer and zf_xupd that follow their port contracts. The inner and outer
decodes come from the reference model (``zfm_inner_decode``,
``zfm_outer_decode``), the crossings and increments from its map
(``zfm_map_inner``, ``zfm_map_outer``, ``zfm_inner_increment``,
``zfm_outer_increment``). The stand-in outer decoder delivers one decode a
cycle in specification order, the first ``OUTER_FIRST_DEC`` cycles after the
commit and the last Chien decode at the ``OUTER_DONE_LATENCY`` bound. The
stand-in update unit uses ``XUPD_CLEAR_LATENCY`` and ``XUPD_INC_LATENCY``
and one group port per group. An increment takes the sub-port that already
carries its codeword in that cycle, or else the first free one, and
increments to one codeword merge. In worst timing the outer stand-in
delivers its last decode and ``i_outer_done`` exactly ``OUTER_DONE_LATENCY``
cycles after every commit, and the update stand-in holds ``i_xupd_busy`` for
``XUPD_INC_LATENCY`` and the drain of a full group budget
(``SCHED_IN_DRAIN``, ``SCHED_OUT_DRAIN``) after a lane's last result,
whatever the half carries.

The testbench keeps its own copy of every block's syndromes and updates it
with every clear and increment it sends, except the inner increments of a
block's last half. It also keeps its own slot grid, lanes and waiting block
from the specification, and the stop counts of specification section 8.5. Every word on the read ports
is compared with that copy, and the boundary pulses, lane state and counter
totals with the expected schedule. The cases are listed in the next table.

.. table:: Unit test cases

   ====================================  ==================================================
   Case                                  Check
   ====================================  ==================================================
   Mixed traffic, full rate and 18 %     Reads, lane alternation, early stop after inner
   idle                                  and outer halves, clean and undecoded blocks,
                                         grid restarts, iteration setting 2
   Blocks that never converge            Every other block waits, outer decodes only in
                                         the last outer half with the next block's
                                         syndromes already in that lane's banks
   Relock cuts                           Cut in an inner half, in a solver read, in an
                                         outer half and while a block waits, with and
                                         without discard
   Reset with both lanes busy            Restart from an empty schedule, new blocks
                                         decoded after it
   Design review R11, full rate          Ten back-to-back blocks, heavy ones that run
                                         all iterations between clean and light ones,
                                         loads into lanes ending or running their last
                                         half
   Relock while a step is owed           Two R8 blocks at full rate with a relock three
                                         words after a boundary whose step is still
                                         owed: the relock cuts the next half
   Design review R8, 18 % idle           256 dirty inner codewords and 16 Chien decodes
                                         for outer codewords 48 to 63
   Design review R8, full rate           Same, against the slot of 136 cycles, with
                                         halves that run past their slot end
   Block off the six-slot cadence        A block that ends three slots after the last
                                         one while the grid runs enters lane 1 without
                                         a grid restart, and the next block waits for
                                         lane 0
   Admission by slots (R25, T5), twice   A block that converges in the outer half of its
                                         third iteration with nine Chien decodes, and the
                                         next block ending in that slot: the next block
                                         waits and a relock in the next slot drops it.
                                         With stand-in timing the half is evaluated
                                         before the admission cycle, with worst timing
                                         after it.
   Worst halves back to back             Six blocks that never converge, at full rate, in
   (``tb_zf_sched_bound``)               worst timing: every commit in its boundary
                                         cycle, every lane step at most
                                         ``SCHED_OUTER_BOUND`` + 1 - 136 cycles after its
                                         boundary, and every waiting block moved after the
                                         other lane's last solver read
   ====================================  ==================================================

The testbench takes each lane's step in the cycle in which the lane takes it,
and checks then that the half was complete, that a commit keeps the gap of
``OUTER_COMMIT_GAP`` cycles after the last solver read, and that no step is
still owed at the next slot end. At every admission it frees a lane by the
slots of specification 8.2 alone and fails if a waiting block would meet an
open solver read. The worst halves run as a test of their own
(``dv/unit/zf_sched_bound``, the same testbench with ``BOUND_ONLY`` set),
because the chain keeps the lane bound only at ``GROUP_RATE`` = 2.

The measured results are listed in the next table for both simulators
(``make build/test/results/unit.zf_sched.sim.res`` and ``.verilator.res``,
and the same for ``unit.zf_sched_bound``), which draw different random gaps
and errors from seed 1. The columns at ``GROUP_RATE`` = 2 were run on a local
copy with that one constant changed. Slot cycles count from the start of the
slot in which the half is due.

.. table:: Measured results

   ============================================  ==========  ==========  ==========  ==========
   Result                                        Rate 1,     Rate 1,     Rate 2,     Rate 2,
                                                 event-      Verilator   event-      Verilator
                                                 driven                  driven
   ============================================  ==========  ==========  ==========  ==========
   R8, inner half, last solver read, full rate   102         103         101         101
   R8, outer half landed, full rate              139         140         135         136
   R8, outer half landed, 18 % idle              141         141         136         136
   R8, latest lane step after its boundary       6           7           2           3
   R8, smallest gap from last read to commit     34          33          35          35
   Worst halves, latest step after boundary      Fails       Fails       6           6
   Worst halves, commits after their boundary                            0           0
   Worst halves, gap from last read to commit                            22          22
   Worst halves, admission after last read                               21          21
   ============================================  ==========  ==========  ==========  ==========

Every case of ``tb_zf_sched`` passes in both simulators at both rates, and
``tb_zf_sched_bound`` passes at ``GROUP_RATE`` = 2. The measured columns of
the table were taken with ``XUPD_INC_LATENCY`` = 7, ``OUTER_DONE_LATENCY`` =
127 and ``OUTER_COMMIT_GAP`` = 16, where the bound of specification 8.3 was
6 cycles. With the present constants (6, 130 and 14) ``tb_zf_sched_bound``
gives a latest lane step of 8 cycles after its boundary, the bound of
specification 8.3, a smallest gap of 21 cycles from the last solver read to
its commit, and every waiting block moved 20 cycles after the other lane's
last solver read, in both simulators (``make test``). At ``GROUP_RATE`` = 1
the worst halves take 281 cycles an iteration, the lane falls behind the
grid, and a waiting block meets an open solver read at cycle 2,488.

Every case passes in both simulators. At full rate the R8 outer half lands
up to six cycles past its slot end at cycle 135, and the lane's next inner
half starts up to eight cycles after its boundary. Its commit keeps the gap.

The top-level testbench reads each lane's latest step after its boundary at
the end of every run and prints the larger of the two. The figures of the
stress runs are given in the next table (``make stress``, 24 errored blocks
at full rate), with those of the directed worst-case scenarios of ``make
test`` (12 errored blocks), all with the solver at four codewords a cycle
and two writes a group port cycle.

.. table:: Latest lane step after its boundary, top level

   ==================  =========  =============  ============  =========
   Run                 Blocks     Make target    Event-driven  Verilator
   ==================  =========  =============  ============  =========
   stress_random       24         stress         0 cycles      0
   stress_awgn_5e3     24         stress         0 cycles      0
   stress_awgn_1e2     24         stress         0 cycles      0
   stress_worst        24         stress         0 cycles      0
   flip_round_macro    12         test           0 cycles      0
   group_burst_runs    12         test           0 cycles      0
   worst_halves_lane   12         test           0 cycles      0
   ==================  =========  =============  ============  =========

Every run passes bit exact. The worst halves that the count rules let a
channel pattern build end a few cycles short of the table of specification
8.3, because a codeword is corrected once only, so at the top level every
half is evaluated by its boundary. The worst timing of the table is driven
by the unit testbench with stand-ins (``zf_sched_bound``).
