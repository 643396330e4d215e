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

Flips are applied by ``FLIP_ENGINES`` = 8 read-modify-write engines. Engine
``e`` owns the macros ``m`` with ``m mod 8 = e`` and keeps a queue of
``FLIP_QUEUE_DEPTH`` = 4 narrow entries (macro within the engine, macro row,
bit and payload mark). The queues are the only flip storage of the unit, and
a flip port is ready only when its engine has room. Stream accesses always
win the macro, and a flip is carried out only in two consecutive cycles in
which its macro has no stream access. Every flip lands, and only flips marked
as payload are counted.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ==============  ==========================================================
   Module          Content
   ==============  ==========================================================
   zf_bufctl       Pointer, stream pipeline, macro port multiplexers, flip
                   ports, output word, correction counters
   zf_flip_engine  Queue, issue choice and read-modify-write of one engine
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
   o_flip_ready    out    8      Flip taken when valid and ready, may depend
                                 on ``i_flip`` of the same cycle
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

A port's flip goes to engine ``e = macro mod 8``. ``o_flip_ready`` of a port is
high when fewer than ``FLIP_PUSH`` = 2 lower-numbered ports offer flips to the
same engine and the engine has more room than those lower offers, and low
during reset. Taken flips are registered and written into their queues in the
next cycle, so the room of an engine is its free entries less the registered
flips still on their way. The free entries are counted from registers, and
the head of a queue moves past entries that have left one cycle late, so a
flip that leaves makes room two cycles later at the earliest. The requester
holds an untaken flip unchanged. A flip taken in cycle ``y`` can be picked in
cycle ``y + 2``.

A flip may name a word from cycle ``t + 2`` on, where ``t`` is the cycle in
which the word was presented. A flip of a word must land no later than cycle
``t' + 1``, where ``t'`` is the cycle in which the word that overwrites it is
presented. The requester must meet both rules. ``a_flip_live`` checks the
first and ``a_no_pending_at_read`` the second, in simulation.

5.2 Queue
---------

The queue of an engine is a ring of four entries of 18 bits (macro within
the engine, macro row, macro bit, payload mark) with a valid bit each, a tail
and a head pointer. Up to two taken flips are written behind the tail in port
order. Entries leave in any order, so a started entry clears its valid bit
and the head moves past entries that are no longer valid. The count of
entries between head and tail, holes included, gives the free entries.

5.3 Read-modify-write
---------------------

A flip is picked in cycle ``c``, reads its macro row in cycle ``c + 1`` and
writes it back in cycle ``c + 2`` with the flip mask, taken straight from the
macro output. An entry can be picked when it is valid and its macro has no
stream access in cycles ``c + 1`` and ``c + 2`` and is not being read by a
flip in cycle ``c``. The engine has two pick slots. Slot ``k`` serves the
macros of the engine whose index ``m div 8`` has ``k`` as its low bit, at
most four, and picks the oldest entry on them, counted from the head, so the
two picks never meet on a macro. In the read cycle of a pick, the oldest
entry that names the same macro row and another bit is chosen to join its
write and leaves the queue. Two flips of one bit are never merged, so both
land. A flip taken at a port in cycle ``y`` lands at the earliest in cycle
``y + 4``.

The picks take the stream accesses of the next two cycles from registers
loaded two and three cycles ahead with the window of the word at the pointer,
whether or not that word arrives. A gap therefore frees no macro for a pick,
which the full-rate service bound allows, and no pick waits for the input
valid or the window decode. The mask is formed from the predecoded halves of
the bit indices, two terms a bit.

5.4 Counters
------------

``o_corr_ones`` and ``o_corr_zeros`` count the payload flips that landed two
cycles earlier, by the value of the bit before the flip. A flip without the
payload mark (a parity correction) lands but is not counted. An engine lands
at most four flips a cycle (two writes, each with a merged flip), so the sum
of the 8 engines stays below 64.

6. Service and deadline
=======================

At full rate the stream occupies each macro for two consecutive cycles (the
read of a word, then the write of its successor at that address) every 10 or
11 cycles, and a macro that holds flips lands at least
``floor(20 L / 52) - 1`` of them in ``L`` cycles. A pick slot starts one flip a
cycle, so a flip is delayed by the other macros of its slot only when an
older entry starts ahead of it, at most three cycles for a queue of four. The queue bound and
the deadline follow from these rates (specification, section 9.3).

7. Assertions
=============

The assertions are listed in the next table. The first ones of each module
are checked once at the start of simulation, the others in every cycle.

.. table:: Assertions

   ======================  ==============  ========================================
   Assertion               Module          Check
   ======================  ==============  ========================================
   a_depth                 zf_flip_engine  Depth a power of two of at least 4
   a_no_overflow           zf_flip_engine  No push beyond the free entries
   a_push_order            zf_flip_engine  Push slots filled in order
   a_merge_with_write      zf_flip_engine  A merged flip only with the write it
                                           joins
   a_pick_slot             zf_flip_engine  Each pick slot reads only its own macros
   a_head_settles          zf_flip_engine  The head leaves an entry that has left
                                           in the next cycle
   a_used_range            zf_flip_engine  Queue never holds more than its depth
   a_push_known            zf_flip_engine  Pushed entries are known
   a_quads                 zf_bufctl       A word fits in two neighbouring quads
   a_engines               zf_bufctl       A power of two of engines, at most 8
                                           macros each
   a_stream_disjoint       zf_bufctl       Stream read and write on distinct macros
   a_window_size           zf_bufctl       Five macros per stream word, and the
                                           window register matches the quad and
                                           position
   a_busy_stream           zf_bufctl       Registered busy equals the stream
                                           accesses of the cycle
   a_flip_write_free       zf_bufctl       A flip access never meets a stream access
   a_flip_hold             zf_bufctl       An untaken flip stays offered and
                                           unchanged
   a_flip_range            zf_bufctl       Macro below 52 and row below 255
   a_flip_live             zf_bufctl       No flip to a word that is not held
                                           (not yet written, or already read out)
   a_no_pending_at_read    zf_bufctl       No flip pending for a word when it is read
   a_addr_range            zf_ram_sp       Address within the depth
   a_ctrl_known            zf_ram_sp       Write enable and address known when enabled
   ======================  ==============  ========================================

The last two checks of zf_bufctl keep a shadow state of every macro word in
simulation: held from its stream write until its stream read, and the number
of its queued flips. A merged flip leaves the count with its write.

8. Area and timing
==================

The structures and their estimates, made before the engines were written,
are listed in the next table beside the synthesized total (``make
build/synth/zf_bufctl/synth.log``, macros excluded). The queue row was
estimated again when the queues went from eight entries to four.

.. table:: Area of zf_bufctl

   ==================================================  ===========  ===========
   Structure                                           Estimate     Synthesis
   ==================================================  ===========  ===========
   Engine queues, 8 x 4 entries of 19 bits, push and   3,500
   pick choice
   Flip masks, exclusive-or and write select at the    13,000
   52 macros, correction counters
   Stream registers, write slots, output word select,  14,000
   pointer
   Total                                               30,500       28,869
   Share of the unit                                   20,000
   ==================================================  ===========  ===========

Synthesis gave 3,208 registers and a worst slack of +213 ps with an ideal
clock, +167 ps by the tool's estimate of the layout, on the path from the
registered flip takes through the room of an engine to ``o_flip_ready``. One
engine of seven macros synthesized alone took 3,185 cells with queues of
eight entries, before its picks were split into two slots. The share is
missed by the write path of each macro and by the stream path, which every
single-port macro without a write mask needs. The flip storage of the
previous structure, rings of 18 entries for each of the 52 classes, took about
1,550 cells per entry of depth, some 28,000 of its 65,872 cells.

9. Verification
===============

The unit testbench ``dv/unit/zf_bufctl`` keeps its own copy of every input
word and applies each flip to it when the flip is taken, and computes the
placement of pieces from the formulas of section 3. Each port offers flips from
its own queue and holds an offer until it is taken. In every cycle the
testbench checks that no port is ready behind ``FLIP_PUSH`` lower offers to
its engine or behind a lower offer of its engine that waits, and that a port
with fewer lower offers to an empty engine is ready. Random flips carry the
payload mark three times in four, and the reference counts only marked
flips. Random flips name no word that is overwritten within 300 words. It
runs in both simulators (``make build/test/results/unit.zf_bufctl.sim.res``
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
   240 cycles of offers into one macro,    At least ``floor(20 L / 52) - 1`` flips in every
   kept three entries below full           window of 70 and of 48 busy cycles (measured 26
                                           and 18)
   Repeated flips of two bits of a word    Both bits land as often as requested
   All 52 macros given 33 flips, offered   Every flip landed within four slots, 544 cycles
   on all ports at once                    (measured 440)
   Ten flips on other rows, then twelve    At least four merged writes (measured 6), every
   on distinct bits and two on one bit of  flip landed, both flips of the one bit land
   one piece
   Marked and unmarked flips in turn, ten  At least two merged writes that pair a marked and
   on other rows and sixteen on distinct   an unmarked flip (measured 8), counters equal to
   bits of one piece                       the reference
   600 cycles of random flips, all         Flips land (1,944), counters do not move
   unmarked, at full rate
   Tail of a block's last half: 20 flips   The last flip lands within 62 cycles (measured
   on one macro, the queue's depth and     30), before its word is read 73 cycles after it
   both round budgets, offered at once,    is offered
   the last on the word read first
   Reset under traffic, a word in the      Output restarts after 2,652 new words
   first cycle out of reset
   End of test                             ``o_corr_ones`` and ``o_corr_zeros`` summed
                                           against the reference counts of marked flips
   ======================================  ==================================================
