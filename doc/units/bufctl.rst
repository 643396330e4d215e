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

Flips are applied by 52 read-modify-write engines, one per macro. Each keeps
a queue of ``FLIP_QUEUE_DEPTH`` = 4 narrow entries (macro row, bit and
payload mark) and serves it in order. The queues are the only flip storage
of the unit, and a flip port is ready only when the queue of its macro has
room. Stream accesses always win the macro, and a flip is carried out only in
two consecutive cycles in which its macro has no stream access. Every flip
lands, and only flips marked as payload are counted.

Every flip carries the tag of its block, and the unit keeps one count of
pending flips per tag. A block whose first word is read while its count is
not zero raises the late flip event, and a push into a full engine queue
raises the full queue event. Both are internal error events of one cycle.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ===============  =========================================================
   Module           Content
   ===============  =========================================================
   zf_bufctl        Pointer, stream pipeline, macro port multiplexers, output
                    word, correction counters
   zf_flip_ports    Ready rule, take registers, pushes into the queues and
                    the full queue event
   zf_flip_engine   Queue and read-modify-write of one macro
   zf_flip_pending  Pending counts per block tag, armed bases and the late
                    flip event
   zf_ram_sp        Single-port RAM wrapper, behavioral in simulation and
                    ``fakeram_256x64`` in synthesis
   ===============  =========================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_bufctl

   ================  =====  =====  ================================================
   Port              Dir    Width  Description
   ================  =====  =====  ================================================
   i_wr_valid        in     1      Aligned word valid
   i_wr_data         in     320    Aligned word
   o_wr_addr         out    12     Store address of the word presented in this
                                   cycle, from the pointer register
   o_rd_valid        out    1      Output word valid
   o_rd_data         out    320    Output word with all flips applied
   i_flip_valid      in     8      Flip request valid, one per port
   i_flip            in     8x23   Block tag, macro, macro row, macro bit and
                                   payload mark of each flip
   o_flip_ready      out    8      Flip taken when valid and ready, may depend
                                   on ``i_flip`` of the same cycle
   o_corr_ones       out    7      Payload flips landed on bits that were one
   o_corr_zeros      out    7      Payload flips landed on bits that were zero
   i_flip_accept     in     4x5    Flips accepted ahead of the unit in this
                                   cycle, per block tag
   i_tag_arm         in     1      A block took tag ``i_tag_arm_tag``
   i_tag_arm_tag     in     2      Tag of the arm
   i_tag_arm_base    in     12     Store address of that block's first word
   o_err_queue_full  out    1      Push into a full engine queue, one cycle
   o_err_flip_late   out    1      Block's first word read with a flip of the
                                   block pending, one cycle
   ================  =====  =====  ================================================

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

A port's flip goes to the engine of its macro. ``o_flip_ready`` of a port is
high when no lower-numbered port offers a flip to the same macro and the
queue of that macro has room, and low during reset. Taken flips are
registered and written into their queues in the next cycle, so the room of a
queue is its free entries less a registered flip still on its way. The free
entries are counted from registers. The requester holds an untaken flip
unchanged. No port waits for another port's macro, so with the distinct
macros that zf_xupd offers, a port is taken whenever its own queue has room.
A flip taken in cycle ``y`` can be picked in cycle ``y + 2``.

A flip may name a word from cycle ``t + 2`` on, where ``t`` is the cycle in
which the word was presented. A flip of a word must land no later than cycle
``t' + 1``, where ``t'`` is the cycle in which the word that overwrites it is
presented. The requester must meet both rules. ``a_flip_live`` checks the
first and ``a_no_pending_at_read`` the second, in simulation.

5.2 Queue
---------

The queue of an engine is a ring of four entries of 17 bits (block tag, macro
row, macro bit, payload mark) with a head and a tail pointer. A taken flip is
written behind the tail, and entries leave from the head only, one a cycle.
A push into a full queue is dropped and leaves the queue as it was (section
6.3).

5.3 Read-modify-write
---------------------

The head is picked in cycle ``c`` when its macro has no stream access in
cycles ``c + 1`` and ``c + 2`` and no flip read in cycle ``c``. It moves into
an operation register, reads its macro row in cycle ``c + 1`` and writes it
back in cycle ``c + 2`` with the flip mask, taken straight from the macro
output. The next pick can come in cycle ``c + 2``, so an engine starts at
most one flip in two cycles. In the read cycle, the new head joins the write
and leaves the queue when it names the same macro row, another bit and the
same block tag. Two flips of one bit are never merged, so both land. A flip taken at a port in
cycle ``y`` lands at the earliest in cycle ``y + 4``.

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
at most two flips a cycle (a write with a merged flip), and at most 42 macros
are free of the stream in a cycle, so the counts stay below 128.

6. Pending flips and internal errors
====================================

6.1 Pending counts
------------------

A block takes a tag when its first half starts, and every flip carries the
tag of its block through its port, its queue entry and its engine operation.
``zf_flip_pending`` keeps a count of 10 bits per tag. ``i_flip_accept`` adds
the flips that zf_xupd accepted into its flip stores in a cycle, registered
once. Every engine write takes its landed flips off the count of the tag of
its operation, one for a single flip and two for a merged write. The landings
of a cycle are summed per tag over the 52 engines in a balanced tree into a
register. A count would need 912 to overflow, which is the whole capacity of
the flip stores, take registers, queues and engine operations together. A
landing that would take a count below zero leaves it at zero.

``i_tag_arm`` is registered with its tag and base. The arm stores the base,
marks the tag armed, and sets its count to the flips accepted for it in the
arm cycle, which drops the count of the tag's previous block. A flip lost
ahead of the engines (sections 6.3 and 6.4) then marks only its own block
late, and not every later block of the same tag.

6.2 Late check
--------------

The check of an armed tag is tied to the stream read of its base, in the
cycle ``r`` in which the old word at the base address is read from its
macros. The steps are listed in the next table.

.. table:: Late check

   =====  ================================================================
   Cycle  Action
   =====  ================================================================
   r-2    Word that replaces the base presented, the pointer is compared
          with every armed base, and a match disarms its tag
   r-1    Match registered
   r      Base read from its macros
   r+1    Count of the matched tag compared with zero
   r+2    ``o_err_flip_late`` high for one cycle if the count was not zero
   =====  ================================================================

A landing counts as before the read exactly when its engine writes the macro
in cycle ``r - 1`` or earlier. A landing in cycle ``r`` or later counts as
late. An acceptance on ``i_flip_accept`` is counted when it comes in cycle
``r - 1`` or earlier. The event is therefore raised exactly when a flip of
the block accepted by cycle ``r - 1`` lands in cycle ``r`` or later. A flip
accepted from cycle ``r`` on is not seen by the check.

The deadline of the specification (section 9.3) asks that every flip of a
block lands before its first word is read, that is by cycle ``r - 1``. A flip
of the base word itself lands by ``t' + 1`` = ``r - 1`` at the latest
(section 5.1). A flip that meets the deadline therefore never raises the
event. Two armed tags never share a base, and a tag is armed again only after
the read of its previous block's base, because blocks are read 2,652 words
after their first word and admitted at least 816 words apart.

6.3 Full queue
--------------

A registered take is pushed into its queue in the cycle after the take. When
that queue has no free entry, the push is dropped, and ``o_err_queue_full``
is high for one cycle in the next cycle. The room rule of section 5.1 counts
every take on its way, so the event cannot occur while the rule holds.

6.4 After an error
------------------

A dropped flip never lands, so its block's data keeps a wrong bit, and the
count of its tag stays above zero until the tag is armed again. The block's
own check then raises the late flip event as well. A late flip still lands
and may change a word of the next block at its address. Decoding goes on,
and no engine, queue or port waits because of either event.

7. Service and deadline
=======================

At full rate the stream occupies each macro for two consecutive cycles (the
read of a word, then the write of its successor at that address) every 10 or
11 cycles, and a macro that holds flips lands at least
``floor(20 L / 52) - 1`` of them in ``L`` cycles. No macro shares its engine,
so a flip waits only for the older flips of its own macro. The deadline and
the fill of the flip stores ahead of the unit follow from these rates
(specification, sections 9.2 and 9.3).

8. Assertions
=============

The assertions are listed in the next table. The first ones of each module
are checked once at the start of simulation, the others in every cycle.

.. table:: Assertions

   ======================  ===============  ========================================
   Assertion               Module           Check
   ======================  ===============  ========================================
   a_depth                 zf_flip_engine   Depth a power of two of at least 2
   a_no_overflow           zf_flip_engine   No push into a full queue
   a_used_range            zf_flip_engine   Queue never holds more than its depth
   a_merge_with_write      zf_flip_engine   A merged flip only with the write it
                                            joins
   a_one_access            zf_flip_engine   No read and write of flips in one cycle
   a_push_known            zf_flip_engine   Pushed entries are known
   a_takes_distinct        zf_flip_ports    Flips taken in one cycle name distinct
                                            macros
   a_flip_range            zf_flip_ports    Macro below 52 and row below 255
   a_flip_hold             zf_flip_ports    An untaken flip stays offered and
                                            unchanged
   a_down_width            zf_flip_pending  Landing sums wide enough for two
                                            landings per macro
   a_arm_known             zf_flip_pending  Arm tag and base known, base within
                                            the store
   a_tag_apart             zf_flip_pending  No tag armed again before its base
                                            was read
   a_bases_distinct        zf_flip_pending  No two armed tags match one read
   a_no_landing_ahead      zf_flip_pending  No tag lands more flips than were
                                            accepted
   a_pending_bound         zf_flip_pending  Counts stay within 10 bits
   a_quads                 zf_bufctl        A word fits in two neighbouring quads
   a_corr_width            zf_bufctl        Correction counts wide enough for two
                                            landings per macro
   a_stream_disjoint       zf_bufctl        Stream read and write on distinct macros
   a_window_size           zf_bufctl        Five macros per stream word, and the
                                            window register matches the quad and
                                            position
   a_busy_stream           zf_bufctl        Registered busy equals the stream
                                            accesses of the cycle
   a_flip_write_free       zf_bufctl        A flip access never meets a stream access
   a_flip_live             zf_bufctl        No flip to a word that is not held
                                            (not yet written, or already read out)
   a_no_pending_at_read    zf_bufctl        No flip pending for a word when it is read
   a_addr_range            zf_ram_sp        Address within the depth
   a_ctrl_known            zf_ram_sp        Write enable and address known when enabled
   ======================  ===============  ========================================

The last two checks of zf_bufctl keep a shadow state of every macro word in
simulation: held from its stream write until its stream read, and the number
of its queued flips. A merged flip leaves the count with its write.

9. Area and timing
==================

The structures and their estimates are listed in the next table beside the
synthesized totals (``make build/synth/zf_bufctl/synth.log``, macros
excluded). The first three rows were estimated before the engines per macro
were written, and the last two before the block tags and pending counts. The
synthesis figure of the last two rows is the growth of the total that they
brought.

.. table:: Area of zf_bufctl

   ==================================================  ===========  ===========
   Structure                                           Estimate     Synthesis
   ==================================================  ===========  ===========
   Engine queues and operation registers, 52 x 4       17,400
   entries of 15 bits, push select from 8 ports
   Flip masks, landed-bit selects, exclusive-or and    18,800
   write select at the 52 macros, correction counters
   Stream registers, write slots, output word select,  14,000
   pointer
   Subtotal before the block tags                      50,200       47,966
   Block tags of 2 bits in the 208 queue entries, the  2,350
   52 operations and the 8 take registers, head
   select, merge compare, push select
   Landing sums of 4 tags over 52 engines, 4 counts    2,250
   of 10 bits with their adders, 4 base registers and
   compares, check pipeline, full queue detection
   Growth from the block tags and pending counts       4,600        4,257
   Total                                               54,800       52,223
   Share of the unit                                   20,000
   ==================================================  ===========  ===========

Synthesis gave 7,431 registers and a worst slack of +407 ps with an ideal
clock, +371 ps by the tool's estimate of the layout, on the stream address of
a macro. The landing sums were first written as a chain of 52 additions per
tag, which missed the clock by 120 ps, and are now a balanced tree. The
structure of eight engines shared by six or seven macros each took 28,784
cells, and the engines per macro add about 19,000. The share is missed by the
engines, by the write path of each macro and by the stream path, which every
single-port macro without a write mask needs.

10. Verification
================

The unit testbench ``dv/unit/zf_bufctl`` keeps its own copy of every input
word and applies each flip to it when the flip is taken, and computes the
placement of pieces from the formulas of section 3. Each port offers flips from
its own queue and holds an offer until it is taken. In every cycle the
testbench checks that no port is ready behind a lower offer to its macro or
while the queue of its macro is full, and that a port with no lower offer to
its macro is ready when that queue is empty. Random flips carry the
payload mark three times in four, and the reference counts only marked
flips. Random flips name no word that is overwritten within 300 words.

Every flip is accepted on ``i_flip_accept`` in the cycle it is first
offered. Random flips carry tag 3, which is never armed, and the late cases
arm tags 0 to 2. The testbench predicts the read cycle of each armed base
from the full-rate stream and checks the prediction against the read. The
room rule makes a full queue push unreachable from the ports, so the full
queue case forces the room signal of zf_flip_ports high and turns the room
and overflow checks off meanwhile. Its flipped words are not read out before
the reset that follows, since the simulation shadow of section 8 does not
follow a dropped push. The testbench runs in both simulators (``make build/test/results/unit.zf_bufctl.sim.res``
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
   on all ports at once                    (measured 221)
   Ten flips on other rows, then twelve    At least four merged writes (measured 6), every
   on distinct bits and two on one bit of  flip landed, both flips of the one bit land
   one piece
   Marked and unmarked flips in turn, ten  At least two merged writes that pair a marked and
   on other rows and sixteen on distinct   an unmarked flip (measured 8), counters equal to
   bits of one piece                       the reference
   600 cycles of random flips, all         Flips land (2,485), counters do not move
   unmarked, at full rate
   Tail of a block's last half: 20 flips   The last flip lands within 59 cycles (measured
   on one macro, the queue's depth and     30), before its word is read 73 cycles after it
   both round budgets, offered at once,    is offered
   the last on the word read first
   Tail of a block's last half with its    No late event, the base checked once
   tag armed on the word read first
   One tagged flip per trial, offered 8    A flip landing in ``r - 1`` raises nothing,
   to 3 cycles before the read ``r`` of    one landing in ``r`` or later raises one
   its armed base, until both sides are    late event in ``r + 2`` (5 trials)
   seen
   Five flips accepted ahead and offered   One late event in ``r + 2``, then the tag
   after their base is read, then the tag  armed again stays quiet
   armed again
   30 tagged flips on one macro offered    One late event (22 or 23 flips landed
   60 cycles before their base is read     before the read), every flip lands, every
                                           word and count
   Room of every queue forced open while   One full queue event per dropped push
   24 flips go to one macro                (12), counters equal to the reference
                                           with the dropped flips taken back
   Reset under traffic, a word in the      Output restarts after 2,652 new words
   first cycle out of reset
   End of test                             ``o_corr_ones`` and ``o_corr_zeros`` summed
                                           against the reference counts of marked
                                           flips, no event beyond those expected
   ======================================  ==================================================

The port testbench ``dv/unit/zf_bufctl_ports`` keeps the queues of ten macros
full from all eight ports for 2,000 cycles at full rate. It arms one tag in
the first cycle of the burst with a base that is read 600 words later, while
the queues still hold flips of that tag, and expects exactly one late event
and no full queue event.
