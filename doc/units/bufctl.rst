..
   ==========================================================================
   bufctl.rst
   Microarchitecture of zf_bufctl
   ==========================================================================

###################################
zf_bufctl microarchitecture
###################################

1. Design
=========

zf_bufctl holds the receive delay line of 2,652 words in 52 single-port
macros of 256 by 64 bits and applies the decoder's corrections to the held
words in place. Each accepted word is written at a free-running pointer, and
the word that was held at that address is read out ``BUFCTL_LATENCY`` = 4
cycles later, with every flip that was requested for it. The output valid
pattern repeats the input valid pattern. ``o_rd_valid`` stays low until 2,652
words have been written since reset.

Every macro class has its own flip storage of ``FLIP_DEPTH`` narrow entries
(macro row, bit and payload mark) and its own read-modify-write engine.
``FLIP_DEPTH`` is computed at elaboration from ``FLIP_BUDGET_IN`` and
``FLIP_BUDGET_OUT`` by the bound of the specification (section 9.2), 18 with
the budgets 20 and 13, and an elaboration check fails if the budgets break the
flip deadline. Stream accesses always win the macro, and a flip is carried out
only in two consecutive cycles in which the macro has no stream access. Every
flip lands, and only flips marked as payload are counted.

The unit is split into three modules, listed in the next table.

.. table:: Modules

   ==============  ==========================================================
   Module          Content
   ==============  ==========================================================
   zf_bufctl       Pointer, stream pipeline, macro port multiplexers, flip
                   ports, output word, correction counters, storage depth
   zf_flip_queue   Flip storage and read-modify-write engine of one class
   zf_clock_gate   Clock gate wrapper, one per storage entry
   zf_ram_sp       Single-port RAM wrapper, behavioral in simulation and
                   ``fakeram_256x64`` in synthesis
   ==============  ==========================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_bufctl

   ==============  =====  =====  ================================================
   Port            Dir    Width  Description
   ==============  =====  =====  ================================================
   i_wr_valid      in     1      Aligned word valid
   i_wr_data       in     320    Aligned word
   o_wr_addr       out    12     Store address of the word presented in this
                                 cycle, from the pointer register
   o_rd_valid      out    1      Output word valid
   o_rd_data       out    320    Output word with all flips applied
   i_flip_valid    in     8      Flip request valid, one per port
   i_flip          in     8x21   Macro, macro row, macro bit and payload mark
                                 of each flip
   o_flip_ready    out    8      Flip taken when valid and ready
   o_corr_ones     out    6      Payload flips landed on bits that were one
   o_corr_zeros    out    6      Payload flips landed on bits that were zero
   ==============  =====  =====  ================================================

3. Store organisation
=====================

Word ``a`` of the store is split into five 64-bit pieces. Piece ``j`` holds
bus bits ``319 - 64j`` down to ``256 - 64j`` and is stored in macro
``(5a + j) mod 52`` at macro row ``(5a + j) div 52``. Macro bit ``b`` of piece
``j`` carries bus bit ``256 - 64j + b``, so a flip of row bit ``p`` names macro
bit ``63 - (p mod 64)``. Rows 0 to 254 of every macro are used.

The macros are taken in 13 quads of four. The macro of piece 0 is kept as a
quad and a position in the quad (``5a mod 52 = 4 quad + position``), advanced
by one quad and one position per word with a carry into the macro row, and
restarted with the pointer after address 2,651. The five pieces of a word then
lie in slots ``position`` to ``position + 4`` of the pair formed by its quad and
the next one. The upper quad of quad 12 is quad 0, one macro row further on.
No division or modulo operator is used on signals.

The pair structure sets the stream multiplexers. A macro takes its write data
from slot ``k`` of the lower quad or slot ``4 + k`` of the upper quad, and the
output word selects the pair's eight slots from the 13 quads and then its five
pieces by position.

4. Stream timing
================

The old word at an address must be read before the new word overwrites it,
and both fall on the same five macros. The word is therefore registered once,
the old word is read in the next cycle and the new word is written in the
cycle after that. In any cycle the write and the read name two disjoint
windows of five macros. The stages are listed in the next table, counted from
the cycle ``t`` in which the word is presented.

.. table:: Stream stages

   =====  ==========================================================
   Cycle  Action
   =====  ==========================================================
   t      Word presented, ``o_wr_addr`` gives its address
   t+1    Word, quad, position and row registered
   t+2    Old word read from its five macros
   t+3    New word written, old word taken from the macro outputs
   t+4    ``o_rd_valid`` and ``o_rd_data`` of the old word
   =====  ==========================================================

Because the stream accesses of cycles ``x`` and ``x + 1`` are both known from
registers in cycle ``x``, no macro port depends on an input port in the same
cycle. The data registers of the stream carry no enable, because their
content only counts with its valid.

5. Flips
========

5.1 Requests
------------

A class takes one flip every two cycles, the rate of its engine.
``o_flip_ready`` of a port is low while a lower-numbered port offers a flip to
the same macro, while that macro's class took a flip in the cycle before, and
while reset is asserted. It does not depend on the fill of the storage, because
the depth covers every sequence that the budgets and the offer timing allow.
The requester holds an untaken flip unchanged. Taken flips are registered, then
each class takes the one that names it, and the registered takes give the
classes that are not ready in the next cycle.

A flip may name a word from cycle ``t + 2`` on, where ``t`` is the cycle in
which the word was presented. A flip of a word must land no later than cycle
``t' + 1``, where ``t'`` is the cycle in which the word that overwrites it is
presented. The requester must meet both rules, and the assertions of section 7
check them. Section 9.2 of the specification shows that the second rule holds
if the requester keeps its lateness, age order and one-offer-per-macro rules.
The store cannot impose the age order, because it sees at most one offer per
macro and a flip carries no slot. Two assertions measure what the store can
see: an offer that no lower port contends is taken within one cycle
(``a_flip_take_wait``), and a flip is taken at least 37 words before the word
that overwrites its target is presented (``a_flip_take_margin``), which every
flip taken within ``FLIP_LATE`` = 32 cycles after its slot meets.

5.2 Storage
-----------

The storage of a class is a ring of ``FLIP_DEPTH`` entries of 15 bits (macro
row, macro bit, payload mark) with one-hot write and head pointers. Each entry is loaded through its own clock
gate (``zf_clock_gate``) and holds the entry inverted, so that the inverted
outputs of its flip-flops give the entry with no hold multiplexer and no
inverter. The head is read through a one-hot multiplexer. A flip is stored in
the cycle after it is taken and can start its read in the cycle after that.

5.3 Read-modify-write
---------------------

A class starts a flip in cycle ``x`` when it holds an entry and the macro has
no stream access in cycles ``x`` and ``x + 1``. The head leaves the storage
into the write stage (macro row and bit), the macro row is read in cycle
``x`` and written back in cycle ``x + 1`` with the flip mask, taken straight
from the macro output. A flip offered in cycle ``y`` lands at the earliest in
cycle ``y + 3``. The busy inputs of the engines come from a register of the
stream accesses of the next cycle, so no engine decision waits for the stream
window decode.

When the new head names the same macro row as the flip being written and
another bit, its bit is added to the mask and it leaves with the write. Two
flips of one piece then take two cycles instead of four. Two flips of the same
bit are not merged, so both land and restore the bit. The mask is formed from
the predecoded halves of the two bit indices, two terms per bit. Each of the
two flips keeps its own payload mark, so a merged pair can mix a payload and a
parity flip.

5.4 Counters
------------

``o_corr_ones`` and ``o_corr_zeros`` count the payload flips that landed two
cycles earlier, by the value of the bit before the flip. A flip without the
payload mark (a parity correction) lands but is not counted. A merged second
flip is counted in the cycle after its write, from registers that hold its bit
and its mark, so every class reports at most one flip a cycle and the sum
stays below 64.

6. Service and deadline
=======================

At full rate the stream occupies each macro for two consecutive cycles (the
read of a word, then the write of its successor at that address) every 10 or
11 cycles. Over 52 cycles every macro has five such pairs and free runs of 8,
8, 9, 8 and 9 cycles, and a busy class starts a flip at the head of every free
run. A free run of ``n`` cycles then carries ``n div 2`` flips, 20 in every 52
cycles. A merge shifts the engine within a run, so the guaranteed service is
that of an engine that starts from idle at any phase, ``floor(20 L / 52) - 1``
flips in ``L`` cycles. Gaps in the input only add free cycles.

The depth and the deadline of the specification (section 9.2) follow from this
service and from the spacing of two cycles between the flips of a class. The
next table gives the depth bound and the last landing bound of a slot's flips
after the slot for some budget pairs, beside the peak and the last landing
that a cycle-exact model of the engine gives over all 52 stream phases, with
the flips of a slot and of the slot before as late as allowed and those of the
next slots as early as allowed. The block's first word is read 71 cycles after
its last slot.

.. table:: Flip storage per budget pair

   ==========  ===========  ==========  ===============  ===============  ================
   Budgets     FLIP_DEPTH   Peak        Last landing     Last landing     Storage bits
   (in, out)   (bound)      (model)     (bound, cycles)  (model, cycles)  (52 classes)
   ==========  ===========  ==========  ===============  ===============  ================
   32, 12      28           26          68               62               21,840
   28, 12      22           20          66               60               17,160
   24, 12      19           18          63               58               14,820
   20, 13      18           17          60               58               14,040
   20, 12      18           16          60               55               14,040
   20, 8       16           14          58               53               12,480
   16, 8       14           12          55               50               10,920
   12, 6       11           10          53               48               8,580
   8, 4        8            7           50               43               6,240
   ==========  ===========  ==========  ===============  ===============  ================

The model is ``scripts/flip_service.py``, which also checks the service bound
for ``L`` up to 300 and exits with an error if a row breaks the bound or the
deadline. Without the spacing of two cycles the budgets 32 and 12 needed 45
entries. Without the age order of the requester the last landing bound of the
budgets 20 and 13 would be 71 cycles, on the read of the block's first word.

The unit test drives the 20, 13 case on the RTL and measures a peak of 15 and a
last landing 55 cycles after the slot (section 9). The RTL takes the head out
of the storage with its read, so its peak is lower than the model's.

7. Assertions
=============

The assertions are listed in the next table. The first ones of each module
are checked once at the start of simulation, the others in every cycle.

.. table:: Assertions

   ======================  =============  ========================================
   Assertion               Module         Check
   ======================  =============  ========================================
   a_depth                 zf_flip_queue  Depth of at least 2
   a_no_overflow           zf_flip_queue  No flip stored into a full class
   a_count_range           zf_flip_queue  Count never above ``FLIP_DEPTH``
   a_write_free            zf_flip_queue  A flip write never meets a stream access
   a_report_apart          zf_flip_queue  A merged flip is never counted in a
                                          write cycle
   a_slots_onehot          zf_flip_queue  Write and head pointers one-hot
   a_push_known            zf_flip_queue  Stored macro row, bit and payload mark
                                          are known
   a_quads                 zf_bufctl      A word fits in two neighbouring quads
   a_budgets_drain         zf_bufctl      ``FLIP_BUDGET_IN + FLIP_BUDGET_OUT``
                                          at most 51, the flips a class lands in
                                          a slot
   a_flip_deadline         zf_bufctl      Last landing bound of a block's last
                                          slot below the first read, 71 cycles
   a_spacing               zf_bufctl      Ready rule and depth bound use the same
                                          spacing of two cycles
   a_stream_disjoint       zf_bufctl      Stream read and write on distinct macros
   a_window_size           zf_bufctl      Five macros per stream word, and the
                                          window register matches the quad and
                                          position
   a_busy_stream           zf_bufctl      Registered busy equals the stream
                                          accesses of the cycle
   a_flip_hold             zf_bufctl      An untaken flip stays offered and
                                          unchanged
   a_flip_take_wait        zf_bufctl      An offer that no lower port contends is
                                          taken within one cycle
   a_flip_take_margin      zf_bufctl      A flip is taken at least 37 words before
                                          the word that overwrites its target
   a_flip_range            zf_bufctl      Macro below 52 and row below 255
   a_push_one              zf_bufctl      At most one flip taken per class and
                                          cycle
   a_flip_live             zf_bufctl      No flip to a word that is not held
                                          (not yet written, or already read out)
   a_no_pending_at_read    zf_bufctl      No flip pending for a word when it is read
   a_addr_range            zf_ram_sp      Address within the depth
   a_ctrl_known            zf_ram_sp      Write enable and address known when enabled
   ======================  =============  ========================================

The last two checks of zf_bufctl keep a shadow state of every macro word in
simulation: held from its stream write until its stream read, and the number
of its stored flips. A merged pair leaves the count with its write.

8. Area and timing
==================

Synthesis at the slow corner with ``syn/zf.sdc`` gave the figures in the next
table (``make build/synth/zf_bufctl/synth.log``, macros excluded from the cell
count).

.. table:: Synthesis of zf_bufctl

   ===========================  ==========
   Figure                       Value
   ===========================  ==========
   Cells                        65,924
   Registers                    18,996
   Clock gates                  936
   Macros                       52
   Worst slack                  +484 ps
   Share of the unit            20,000
   ===========================  ==========

The flip storage sets the cell count. An entry costs 15 flip-flops and a clock
gate, plus its share of the head multiplexer and the ring pointers. Synthesis
of the unit with other budgets in the package gave the cells in the next
table. The rows without the payload mark were synthesized before the mark was
added (entries of 14 bits), about 1,550 cells per entry of depth across the 52
classes, on top of about 36,000 cells for the stream path, the flip ports and
the 52 engines. The payload mark adds 2,045 cells at a depth of 18 (20, 13
against 20, 12 without the mark), about 2 cells per stored mark bit, against an
estimate of 1,750 made before the change (one gated flip-flop per entry, one
more bit of the head multiplexer, two mark registers per engine).

.. table:: Cells per budget pair

   ==========  ==========  ============  ==========
   Budgets     FLIP_DEPTH  Payload mark  Cells
   (in, out)
   ==========  ==========  ============  ==========
   20, 13      18          yes           65,924
   32, 12      28          no            79,356
   24, 12      19          no            67,224
   20, 12      18          no            63,879
   16, 8       14          no            57,146
   ==========  ==========  ============  ==========

The share of 20,000 cannot be met with storage per class at any of these
budgets. One read-modify-write engine with its merge (flip mask,
exclusive-or of the 64-bit word, the landed-bit selects) takes a few hundred
cells, so the 52 engines and the stream path alone stay above the share.

9. Verification
===============

The unit testbench ``dv/unit/zf_bufctl`` keeps its own copy of every input
word and applies each flip to it when the flip is taken, and computes the
placement of pieces from the formulas of section 3. Each port offers flips from
its own queue and holds an offer until it is taken, and the testbench checks
``o_flip_ready`` against the rule of section 5.1 in every cycle. Random flips
carry the payload mark three times in four, and the reference counts only
marked flips. Random flips name no word that is overwritten within 300 words.
It runs in both simulators (``make build/test/results/unit.zf_bufctl.sim.res``
and ``unit.zf_bufctl.verilator.res``). The cases are listed in the next table,
with the figures of the event-driven simulator run.

.. table:: Unit test cases

   ======================================  ==================================================
   Case                                    Check
   ======================================  ==================================================
   Fill at full rate                       No output before 2,652 words, addresses in order
   Random gaps (30 %) with random flips    Every output word and its cycle, flips landed
   Ports that name one macro (40 % of      Ready rule, held offers taken later, every word
   offers) at full rate                    and cycle
   240 cycles of offers into one class,    At least ``floor(20 L / 52) - 1`` flips in every
   kept three entries below full           window of 70 and of 48 busy cycles
   Repeated flips of two bits of a word    Both bits land as often as requested
   All 52 classes given 33 flips, eight    No class beyond ``FLIP_DEPTH``, every flip landed
   at a time, offered every cycle
   Ten flips on other rows, then twelve    At least four merged writes (measured 5), every
   on distinct bits and two on one bit of  flip landed, both flips of the one bit land
   one piece
   Marked and unmarked flips in turn, ten  At least two merged writes that pair a marked and
   on other rows and sixteen on distinct   an unmarked flip (measured 6), counters equal to
   bits of one piece                       the reference
   600 cycles of random flips, all         Flips land (2,140), counters do not move
   unmarked, at full rate
   Worst slots of one class: the flips of  Last landing before the first word of the block
   the slot before and of the slot as      is read, 71 cycles after the slot (measured 55),
   late as allowed, one every two cycles,  peak occupancy within ``FLIP_DEPTH`` (measured 15
   the last one on the word read first,    of 18), while the stream reads and writes the
   then two slots as early as allowed      macro at full rate
   Reset under traffic, a word in the      Output restarts after 2,652 new words
   first cycle out of reset
   End of test                             ``o_corr_ones`` and ``o_corr_zeros`` summed
                                           against the reference counts of marked flips
   ======================================  ==================================================
