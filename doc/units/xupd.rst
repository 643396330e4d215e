..
   ==========================================================================
   xupd.rst
   Microarchitecture of zf_xupd
   ==========================================================================

###################################
zf_xupd microarchitecture
###################################

1. Design
=========

zf_xupd turns every decode accepted by zf_inner and zf_outer into its
effects: the clear of the decoded codeword's own syndromes, one syndrome
increment to the crossing codeword of each payload position, and one flip
request per position to the receive store. It applies the count rules of a
half in decode order (flip budget per macro class for the half and for each
round of decodes, update budget per group, correction cap of inner halves)
and counts the corrections of each iteration and the deferred decodes.

Inner and outer results have separate front ends. A front end maps the
positions of a result, checks the count rules against the rooms of the lane
and passes the accepted positions on. Nothing ahead of the group FIFOs or the
flip stores ever stalls, so every decode is decided a fixed number of cycles
after it arrives, by counts alone. The crossings of inner results go to the
eight outer-bank group ports and those of outer results to the eight
inner-bank group ports. Each group port has a FIFO as deep as its group
budget and two power units, and writes up to two codewords a cycle. Every accepted
position also enters the flip store of its front end, which feeds
``FLIP_PORTS`` = 8 flip ports with a ready each. Flips never hold the
increments, and ``o_busy`` covers clears and increments only.

Every flip carries the tag of its block from its acceptance through the
store to its port, and the flips accepted into the stores are counted per
tag for zf_bufctl, which holds a block's first read until its flips have
landed (section 3.7). A write into a full bank of a flip store and a push
into a full group FIFO are detected in logic and reported as internal error
events (section 3.8).

The flip stores remain. Buffers behind them that held every flip from its
acceptance to its write would need far more entries than the stores hold in
all, so they are not built. Section 3.6 gives the figures.

The unit is split into the modules of the next table.

.. table:: Modules

   ======================  ==========================================================
   Module                  Content
   ======================  ==========================================================
   zf_xupd                 Lane placement, block tags, group ports, flip choice,
                           flip port and spare registers, counters, acceptance
                           counts, error events, busy
   zf_xupd_front           Map pipeline, clears, crossing powers, head flags and
                           the result stages around the count rules and the store
   zf_xupd_rules           Class, round, group and cap rooms and the in-order check
   zf_xupd_store           Flip store, head macro registers and full bank handling
   zf_xupd_group           FIFO, head copies, power units, joins and port registers
                           of one group
   zf_xupd_map             Position to row bit, class, piece row and crossing
   zf_xupd_alpha           ``a^d`` of one crossing degree in GF(2^12) or GF(2^10)
   zf_xupd_power12         ``b^j`` for j = 1, 3, ..., 15 from ``b = a^d`` in GF(2^12)
   zf_xupd_power10         ``c^j`` for j = 1, 3, 5, 7 from ``c = a^D`` in GF(2^10)
   zf_xupd_pkg             Sizes, store depths, map constants and item types
   ======================  ==========================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table. The result inputs are used in the cycle in which they arrive, without
an input register, because both decoders drive them from registers.

.. table:: Ports of zf_xupd

   =================  =====  =======  ================================================
   Port               Dir    Width    Description
   =================  =====  =======  ================================================
   i_in_valid         in     1        Inner result group valid
   i_in_cw_valid      in     4        Codeword ``4 group + e`` was decoded
   i_in_tag           in     11       Lane, iteration, group and last flag
   i_in_dec           in     4x44     Acceptance, count and degrees of each decode
   i_out_dec_valid    in     1        Accepted outer decode valid
   i_out_dec          in     107      Lane, codeword, count and degrees
   i_out_done         in     1        Last outer decode of the half delivered
   i_out_done_lane    in     1        Lane of ``i_out_done``
   i_lane_base        in     2x12     Store address of the lane block's first word
   i_lane_iter        in     2x3      Iteration of each lane
   i_half_start       in     2        A half of the lane begins, budgets restart
   i_half_inner       in     2        Kind of the half that begins
   o_in_clear_valid   out    4        Clear of inner codeword ``o_in_clear_cw[e]``
   o_in_clear_lane    out    1        Lane of the inner clears
   o_in_clear_cw      out    4x8      Inner codewords to clear
   o_out_clear_valid  out    1        Clear of outer codeword ``o_out_clear_cw``
   o_out_clear_lane   out    1        Lane of the outer clear
   o_out_clear_cw     out    6        Outer codeword to clear
   o_out_inc_valid    out    8x2      Outer-bank increment of group g valid
   o_out_inc_lane     out    8x2      Lane of the increment
   o_out_inc_index    out    8x2x3    Codeword ``8 index + g``
   o_out_inc          out    8x2x96   Eight odd syndrome terms
   o_in_inc_valid     out    8x2      Inner-bank increment of group g valid
   o_in_inc_lane      out    8x2      Lane of the increment
   o_in_inc_index     out    8x2x5    Codeword ``32 g + index``
   o_in_inc           out    8x2x40   Four odd syndrome terms
   o_busy             out    2        A clear or increment of the lane is still owed
   o_flip_valid       out    8        Flip valid, distinct macros
   o_flip             out    8x23     Block tag, macro, macro row, macro bit and
                                      payload flag
   i_flip_ready       in     8        The store takes the flip of the port
   o_corr_iter        out    6x6      Accepted positions per iteration
   o_flip_defer       out    6        Decodes deferred by a budget or the cap
   o_flip_accept      out    4x5      Flips written into the flip stores in the
                                      previous cycle, per block tag
   o_tag_arm          out    1        A block took tag ``o_tag_arm_tag``
   o_tag_arm_tag      out    2        Tag taken, blocks in order modulo 4
   o_tag_arm_base     out    12       Store address of that block's first word
   o_err_store_full   out    1        A write into a full bank of either flip store
   o_err_group_full   out    1        A push into a full group FIFO
   =================  =====  =======  ================================================

A flip is taken in a cycle in which ``o_flip_valid`` and ``i_flip_ready`` of
its port are high. ``o_flip_valid`` and ``o_flip`` come from registers, and a
flip stays on its port unchanged until it is taken. ``i_flip_ready`` may depend
on ``o_flip`` of the same cycle, and it drives only the port and spare
registers of its port (section 3.5). ``o_out_inc`` and ``o_in_inc`` come from
the port registers through one XOR, which adds the second power of a joined
pair to the first (section 3.4), and the other increment outputs come from
registers. Port ``g`` carries only codewords of group ``g``, on ``GROUP_RATE`` = 2
sub-ports. Sub-port 1 is valid only with sub-port 0, and the two never name
one codeword of one lane in the same cycle. ``o_flip_accept``, ``o_tag_arm``
with its tag and base, and both error events come from registers, and each
event is high for one cycle.

3. Operation
============

3.1 Pipeline
------------

The stages of a front end and of a group port are listed in the next table.
Cycle 0 is the cycle in which a result is at the input ports.

.. table:: Pipeline

   =====  ======================================================================
   Cycle  Work
   =====  ======================================================================
   0      Map, first half: row and row bit
   1      Map, second half: class, piece row and crossing
   2      Placement in the store, position counts by decode
   3      Class, group and cap loads of each decode, in-order check against
          the lane's rooms, rooms written back. Power ``a^d`` of every
          crossing. Head flags and store offsets for every pattern of
          earlier acceptances
   4      Clears out. Accepted positions written to the flip store and the
          crossings to the FIFOs of their groups, head copies, and the
          cube and squares of each head power
   5      Odd powers, one product each
   6      Increment out, joined pairs added behind the port registers
   =====  ======================================================================

With empty FIFOs and flip store the latencies from cycle 0 are given in the
next table. They are also ``XUPD_CLEAR_LATENCY``, ``XUPD_FLIP_LATENCY`` and
``XUPD_INC_LATENCY`` in zf_pkg.

.. table:: Latency with empty queues

   ======================  ======
   Output                  Cycles
   ======================  ======
   Clears                  4
   Flips                   6
   Increments              6
   ``o_corr_iter``         5
   ``o_flip_defer``        5
   ======================  ======

``o_busy`` of a lane is high while a result of the lane is in a map stage, in
the budget stage or pending, while a crossing of the lane waits in a group
FIFO or a head copy, and while an increment of the lane is on a port.
Flips are not covered. ``i_half_start`` applies to results from the next
cycle on, so a result that arrives together with the start of the lane's next
half still belongs to the old half.

3.2 Map
-------

An inner payload position (codeword ``c``, degree ``D >= 40``) gives
``q = 995 - D`` and the stream index ``n`` as the concatenation of ``q`` and
``(c - q) mod 256``. The block row is the number of multiples of 30,592 from
30,592 to 214,144 that ``n`` reaches, and ``p = n - 30592 r``. Every row
boundary has a low byte of 0 or 128, so the row and the bits of ``p`` above
bit 7 are formed from ``q`` alone, and bit 7 of ``(c - q) mod 256``, which
waits for the codeword, only selects between them at the end. An inner parity
position takes ``r = c div 32`` as a bit slice and
``p = 31360 + 40 (c mod 32) + 39 - D``. An outer position (codeword ``J``,
degree ``d``) takes ``r = J div 8`` and ``p`` as the concatenation of
``3919 - d`` and ``J mod 8``.

The piece index within the block is ``510 r + (p >> 6)``. Since
``510 = 9 x 52 + 42``, only ``42 r + (p >> 6)`` (at most 803) goes through a
four-step compare and subtract ladder. Its remainder is the macro class and
``9 r`` plus its quotient is the piece row within the block. The macro bit is
``63 - (p mod 64)``.

The lane's base address ``a`` is registered and gives ``5a = 52 R + M``
through an eight-step ladder over two more register stages. The flip goes to
macro ``(class + M) mod 52`` and macro row ``(R + piece row + carry) mod 255``.
The flip is marked as payload when its position crosses a codeword of the
other code, which is exactly when its row bit is below 30,592, so the
correction counters can leave parity corrections out.

The crossing of an inner payload position is outer codeword ``8r + (p mod 8)``
at degree ``3919 - (p >> 3)``, in outer group ``p mod 8``. The crossing of an
outer position with ``p < 30,592`` is inner codeword ``(n + q) mod 256`` at
degree ``995 - q``, with ``n = 30592 r + p`` and ``q = n >> 8``, in inner group
``c >> 5``. Other positions flip a parity bit and send no increment.

3.3 Count rules
---------------

Each front end keeps, for each lane, the room left in every macro class for
the half (``FLIP_BUDGET_IN`` = 20 or ``FLIP_BUDGET_OUT`` = 13) and for the
round (``FLIP_ROUND_IN`` or ``FLIP_ROUND_OUT``, both 8), the room left in
every update group (``GROUP_BUDGET_IN`` = 16 or ``GROUP_BUDGET_OUT`` = 12)
and, in the inner front end, the room left under ``INNER_CAP`` = 160. In the
check stage every decode of the result gets its load per class and per group
from the registered classes and groups of its own positions. The decodes are
then taken in order: a decode is accepted when its cap load, every class load
and every group load fit the rooms left, and the rooms left after it are
those seen by the next decode. The rooms after the last decode are written
back in the same cycle. The rooms that the next result starts from are chosen
a cycle ahead, while it is in the placement stage: the rooms left by the
result in the check when both belong to one lane, the lane's registers
otherwise, refilled on a new epoch or a new round. The lane select, the
restart and the new round therefore stay off the in-order chain. No position
is compared with a position of another decode. A deferred decode has
no effect and is counted in ``o_flip_defer``, whichever rule deferred it.

The four inner decodes are checked as two pairs, which gives the same
decisions as one decode after the other. The placement stage also registers
the load of each pair, the sum of its two decodes. The second decode of a
pair is accepted when its own load fits the rooms left before the pair and
the first decode was deferred, or when the pair's load fits them and the
first decode was accepted. The first pair is checked against the starting
rooms, and the second pair against each of the four rooms that the first pair
can leave, so the outcome of the first pair selects a result that is already
formed. The rooms left after each outcome are subtracted beside the
compares. The in-order chain is therefore two compares and two selects deep.

An inner round is the codeword index over 32, taken from the result's group.
An outer round starts with every fourth decode of four or more positions,
counted from the start of the half, and decodes of three or fewer positions
neither start a round nor use its room. A new round refills the round rooms.

``i_half_start`` toggles an epoch bit of the lane in the front end of the
half's kind, and every result carries the epoch of its arrival. The rooms of
a lane are refilled by the first result of a new epoch that reaches the check
stage. A half start also marks the lane's rooms as those of the half that
ends. Without it, a half that brought no result would leave its rooms in
place, and the epoch bit of the half after next would take them for its own.

3.4 Group ports
---------------

A group port keeps the crossings of its own group from the accepted positions
of each result. Its FIFO is a ring of ``GROUP_BUDGET_IN`` = 16 (outer bank) or
``GROUP_BUDGET_OUT`` = 12 (inner bank) entries of lane, codeword index and
degree, and it takes every crossing of a cycle at once. The rank of a
crossing among those of its group in the cycle comes from a prefix count in
log steps, and the crossing is written that many entries behind the tail,
each entry by at most one crossing. The head pointer is one-hot, so every
read is an AND-OR over the entries and none reaches past the end of the ring
of 12. The group budget bounds the crossings of one half, and a half drains
before the next half of its kind begins (specification, section 8.3), so the
ring never fills.

The port has ``GROUP_RATE`` = 2 sub-ports with a power unit each, and it
takes up to two entries from the head in every cycle, oldest first. The
lane and codeword index of the two oldest entries are copied into registers
of their own. Their powers go straight into the power units, whose
registers take the place of the power copies. After the pops of a
cycle, copy ``k`` takes the entry ``k`` places behind the new head, which is
the stored entry while the ring holds one and otherwise the crossing of the
cycle with the matching rank. The choice between the two sources depends
only on the level of the ring.

The rank of a crossing among the accepted crossings of its group, counted up
to ``GROUP_RATE``, comes from the front end as a head flag per rank
(``o_cross_head``). The rank depends on which earlier decodes of the result
are accepted, which is known only at the end of the check stage. The front
end therefore counts it in the check stage for every pattern of earlier
acceptances (one for the first decode, two, four and eight for the others)
from the registered groups and item flags, and registers all of them. In the
head stage the registered acceptances pick one pattern for each crossing.
A group port ANDs the flag with its own group compare and picks the power
with an AND-OR over the crossings, so the cube and the squares of the head
stage follow registers through a few gate levels, and the end of the
in-order chain carries no extra load. ``a_cross_head`` checks every flag
against a count over the accepted crossings.

Any sub-port can carry any codeword of the group, but the sub-ports of one
cycle must name distinct codewords of a lane, because a bank takes one
increment per codeword and cycle. When the two oldest entries name one
codeword and lane, the second joins the first. The first sub-port then
carries the sum of both powers and the second stays idle. A joined pair
costs one write, so the drain does not depend on how the crossings fall on
codewords.
Sending the second crossing a cycle later would save the XOR of the sum, but
would double the drain of a group whose crossings all name one codeword.

A crossing reaches the group ports with ``b = a^d`` in place of its degree.
The front end forms it in the check stage from the registered degree, as
the product of two 64-entry tables indexed by the high and low six bits of
``d``, taken as constants from the shared power package (zf_gf_pow_pkg).
The ring entries and the head copies therefore hold ``b``. In the head stage
a power unit registers ``b``, the cube ``b^3 = b b^2`` and the squares
``b^4``, ``b^8`` and ``b^12``. In the next cycle each of the other six odd
powers is one product of two of these registers, and the port registers
take the powers of both sub-ports. A joined pair is added behind the port
registers, so the stage holds one product and no XOR of the join. For
GF(2^10) the tables have 32 entries, and the power unit registers ``c``,
``c^3`` and ``c^4`` for two products.

3.5 Flip store and flip choice
------------------------------

Position ``i`` of a front end's flip store lives in bank ``i mod 8`` at row
``i div 8``, so the accepted positions of a result, packed behind the write
pointer in decode order, sit in distinct banks. The inner store has
``2 INNER_CAP / 8`` = 40 rows (320 positions, two inner halves at the
correction cap) and the outer store 34 rows (272 positions, the most that
one outer half can flip). The pointers count positions
modulo twice the store size, so a row count that is not a power of two wraps
with one compare and subtract. Each bank also keeps its head row within the
store, so the head is read by that row alone and never past the end. The
offset of each decode behind the write pointer is summed in the check stage
for every pattern of earlier acceptances, and the registered acceptances
pick one, so the slot of a position is one select and one short add behind
registers.

The candidates are the oldest flips of the eight outer banks and of the eight
inner banks, and bank ``b`` of either front end drives flip port ``b`` while
the port holds at most one flip. Each port has a port register, which drives
``o_flip``, and a spare register behind it. A candidate waits while any port
register or spare register names its macro. An outer candidate goes unless
an earlier free outer candidate names the same macro. An inner candidate goes
if the outer candidate of its bank is not free, and no free outer candidate
and no earlier free inner candidate names the same macro. An outer
candidate held back by an earlier one of its macro thus keeps its port and
its macro from the inner candidates for one cycle.

A chosen flip enters the port register when the port is empty or its flip
is taken in the cycle, and the spare register otherwise. The spare moves up
when the port register is taken. With ``i_flip_ready`` high, a flip leaves
one cycle after its choice, as it did without the spare. The choice reads
registers only, so ``i_flip_ready`` reaches neither the macro compares nor
the head pointers of the stores. Each bank of a store also keeps the macro
of its head in a register of its own, which follows the row that the head
has after the take and the writes of the cycle. The macro compares of the
choice start from these registers rather than from the read of the store.
``a_head_macro`` checks the register against the store.

3.6 Flip buffers per engine
---------------------------

A flip path without the stores would keep each flip, from its acceptance to
its write, in a buffer of the engine that owns its macro. The estimate was
made for eight engines shared by six or seven macros each, before zf_bufctl
took one engine per macro. An entry holds the macro row, the bit, the payload
mark and the macro within the engine, 18 bits. A cycle model of that
structure sized such a buffer at 205 entries for an engine of seven macros,
since a stream within the count rules can bring the half budgets of both
halves of a slot onto all seven macros within about 20 cycles, while the
engine writes at most two flips a cycle. The estimate by structure is given
in the next table for the eight engines.

.. table:: Estimate of buffers per engine

   ==========================================  ================  ===========
   Structure                                   Size              Cells
   ==========================================  ================  ===========
   Entries, two cells a bit                    29,520 bits       59,000
   Write, up to 24 flips a cycle packed and    8 x 24 x 18 bits  75,000
   rotated onto 24 banks behind the tail
   Two oldest-first picks over 205 entries,    8 x 2 x 205       150,000
   macro-free lookup and one-hot read
   Total                                                         284,000
   ==========================================  ================  ===========

The flip stores of section 3.5 hold 592 positions of 23 bits for all engines
together and take about 30,000 cells (section 6), so the buffers are not
built.

3.7 Block tags and acceptance counts
------------------------------------

A block takes the next tag when its first half starts, the inner half of
iteration 1. Tags are counted over both lanes in the order of the first
halves, from 0 after reset, and a lane keeps its block's tag in a register.
The scheduler steps a lane's iteration and base with its half start,
so zf_xupd registers ``i_half_start & i_half_inner`` and reads
``i_lane_iter`` and ``i_lane_base`` in the next cycle. ``o_tag_arm`` is raised
in the cycle after that, with the tag and the lane base. Results take the
tag of their lane as they enter a front end, together with the half epoch.
The first result of a block arrives more than ``INNER_LATENCY`` cycles after
its half start, long after its tag is in place.

Four tags are enough. A block is read for output 2,652 words after its first
word is written, its first half starts at least 816 words after that, and
first halves are at least 816 words apart, so a block is read before the
fourth block after it takes a tag. A lane can take several blocks in a row
while the other lane runs a long decode, so a tag of one bit per lane would
not be enough. ``a_tag_free`` checks that a tag is taken only when no flip
of its previous block is held in a store or on a port.

The front end sets the tag of a result's flips at the store write, from one
register per result. ``o_flip_accept[t]`` gives the flips of tag ``t``
written into both stores in a cycle, at most 16 inner and 8 outer, one cycle
after the write. A flip leaves its store one cycle after its write at the
earliest and reaches its port a cycle later, so its count is always ahead of
it. Flips lost to a full bank (section 3.8) are counted and never land.

3.8 Internal errors
-------------------

The count rules keep every bank of the flip stores and every group FIFO
within its size, and the simulation checks ``a_no_overwrite`` and
``a_fifo_bound`` flag any breach. The hardware detects both as well, and
each event is raised for one cycle, two cycles after the write or push.

A bank of a flip store is full when it holds its rows (40 inner, 34 outer)
after the take of the cycle. A write into a full bank overwrites its oldest
flip, and the bank's head steps past every flip so lost, so that the bank
keeps its newest flips and its pointers stay consistent. A step of two rows
holds the bank's head back for one cycle while its macro register reloads.
``o_err_store_full`` is raised for a cycle with such a write in either store.

A group FIFO is full when the crossings of a cycle exceed its room after the
pops of the cycle. The crossings that fit are written in rank order and the
others are dropped, so the syndrome increments of their codewords are lost.
``o_err_group_full`` is raised for a cycle with such a push in any of the 16
group ports.

After either event the data of the blocks concerned may be wrong. Decoding
goes on, and no port stalls.

4. Drain
========

A group port writes up to two crossings a cycle, and a joined pair takes one
write. A group's FIFO holds at most its budget when the last result of a half
arrives, so its last increment leaves at most ``XUPD_INC_LATENCY`` +
ceil(budget / 2) - 1 cycles after that result, which is 6 + 7 = 13 cycles
for an inner half and 6 + 5 = 11 for an outer half. The specification (section 8.3)
counts these rows against the half bounds.

The flip stores have no proved bound. The specification no longer sets a
lateness rule for the flip ports, and zf_bufctl takes a port's flip whenever
the queue of its macro has room. The largest fills of a cycle model of the
flip path are given in the specification (section 9.2). An overflow of either
store fails ``a_no_overwrite`` and raises ``o_err_store_full``.

The results of the two unit testbenches are listed in the next table, from
``make build/test/results/unit.zf_xupd.sim.res`` and
``make build/test/results/unit.zf_xupd_model.sim.res`` with ``INNER_CAP`` =
160.

.. table:: Measured drain

   ====================================================  ========================
   Result                                                Value
   ====================================================  ========================
   Full inner half (every decode four positions), last   30 and 33 cycles
   increment and last flip after the first result
   16 crossings of one inner result on one outer group,  13 cycles (8 writes)
   all on one codeword, last increment after the result
   The same, spread over the group's codewords           13 cycles (15 writes)
   12 crossings of two outer decodes on one inner        11 cycles (6 writes)
   group, all on one codeword, last increment after
   the first decode
   The same, spread over the group's codewords           11 cycles (12 writes)
   Cycles with both sub-ports of a group written, unit   638 outer bank,
   testbench                                             326 inner bank
   Inner flip store peak, unit testbench, ahead of the   142
   full store cases
   Outer flip store peak, the same                       45
   Longest half start to both lanes idle, flips          161 cycles
   included, model-driven testbench
   ====================================================  ========================

5. Assertions
=============

The concurrent assertions are listed in the next table.

.. table:: Assertions

   =======================  ==============  ============================================
   Assertion                Module          Check
   =======================  ==============  ============================================
   a_budget_held            zf_xupd_rules   No class, round or group room above its
                                            budget
   a_cap_held               zf_xupd_rules   No inner room above ``INNER_CAP``
   a_accept_in_order        zf_xupd_rules   Only presented decodes are accepted
   a_item_range             zf_xupd_front   Class below 52, piece row below 79,
                                            crossing degree within the payload range
   a_no_overwrite           zf_xupd_store   No flip store write reaches a flip still
                                            owed
   a_count_by_decode        zf_xupd_front   Accepted positions counted by decode
                                            equal the accepted item bits
   a_taken_head             zf_xupd_store   Flips are taken from valid heads only
   a_head_macro             zf_xupd_store   The macro register of a valid head
                                            equals the macro of the head entry
   a_cross_head             zf_xupd_front   Each head flag marks an accepted
                                            crossing with exactly that many
                                            accepted crossings of its group
                                            ahead of it
   a_fifo_bound             zf_xupd_group   A group FIFO never holds more than its
                                            budget
   a_valid_count            zf_xupd_group   Entry valid bits agree with the level
   a_read_onehot            zf_xupd_group   The FIFO head pointer is one-hot
   a_head_copy              zf_xupd_group   Each head copy holds the lane and
                                            codeword of its entry
   a_sub_port_order         zf_xupd_group   Sub-port 1 is valid only with sub-port 0
   a_sub_port_distinct      zf_xupd_group   The sub-ports of a cycle name distinct
                                            codewords of a lane
   a_cross_power            zf_xupd_front   Every crossing carries ``a^d`` of its
                                            degree
   a_odd_powers             zf_xupd_group   A power unit gives the power of its
                                            head copy first, and each further
                                            term is the previous one times the
                                            square of the first
   a_inner_after_last       zf_xupd         No inner result after the last group
                                            until the next half
   a_inner_count            zf_xupd         At most four inner positions
   a_outer_count            zf_xupd         At most eight outer positions
   a_done_after_decodes     zf_xupd         No outer decode of another lane with
                                            ``i_out_done``
   a_flip_store_fill        zf_xupd         Flip store fill within its size
   a_flip_distinct          zf_xupd         Flip ports name distinct macros
   a_spare_behind           zf_xupd         A spare flip waits only behind a flip
                                            on its port
   a_flip_held              zf_xupd         A flip stays on its port until taken
   a_head_row               zf_xupd_store   The head row of a bank agrees with its
                                            pointer
   a_full_event             zf_xupd_store   A full bank is detected exactly when
                                            ``a_no_overwrite`` fails
   a_full_pulse             zf_xupd_store   The store event follows its write by a
                                            cycle
   a_bank_held              zf_xupd_store   No bank holds more than its rows
   a_full_kept              zf_xupd_group   A full FIFO keeps exactly the crossings
                                            that fit
   a_full_pulse             zf_xupd_group   The group event follows its push by a
                                            cycle
   a_level_held             zf_xupd_group   The FIFO level stays within its depth
   a_one_arm                zf_xupd         The two lanes never take a tag in one
                                            cycle
   a_tag_free               zf_xupd         A tag is taken only with no flip of it
                                            held in a store or on a port
   a_tag_lane               zf_xupd         The tag taken is the lane's new tag
   a_accept_total           zf_xupd         The acceptance counts add up to the
                                            flips written in both stores
   a_error_pulse            zf_xupd         Each error event follows its source by
                                            a cycle
   =======================  ==============  ============================================

6. Area and timing
==================

6.1 Structures against the estimate
-----------------------------------

The structures of the unit are listed in the next table against the
specification's estimate (section 14.1). The figures come from the synthesis
script run on zf_xupd with ``SYNTH_KEEP`` naming zf_xupd_front,
zf_xupd_group, zf_xupd_map, zf_xupd_power12 and zf_xupd_power10, which builds
those modules in place and counts each apart (163,458 cells in all). The flip
stores are the difference from a build with stores of three rows, the
least that a result needs. These builds were taken with ``GROUP_RATE`` = 1
and ``XUPD_INC_LATENCY`` = 7, so with one power unit a port. The estimates
are those of the present ports, which have two power units each.

.. table:: Area of zf_xupd by structure

   ==================================================  ===========  ===========
   Structure                                           Estimate     Synthesis
   ==================================================  ===========  ===========
   GF(2^12) power units, 16 (8 synthesized)            41,100       21,739
   GF(2^10) power units, 16 (8 synthesized)            13,700       7,102
   Position maps, 24                                   6,000        6,304
   Group ports, 8 of 16 and 8 of 12 entries            3,200        46,100
   Count rules, map pipeline and placement, both       11,300       48,385
   fronts
   Flip stores, 320 and 128 positions of 21 bits                    29,860
   Lane placement, flip choice, flip ports, counters                3,968
   and busy
   Total                                               75,300       163,458
   ==================================================  ===========  ===========

The table predates the outer store of 34 rows, which replaced one of 16 rows
when zf_bufctl took one flip engine per macro (specification, section 9.2).
With it, zf_xupd synthesizes to 209,601 cells with a worst slack of -89 ps
with an ideal clock and +17 ps by the layout estimate (``make
build/synth/zf_xupd/synth.log``), against 199,202 cells and +60 ps with 16
rows. The worst path runs from the inner front's pending results into a
GF(2^12) power unit of an outer-bank group port, not through the store.

Three structures are far above the estimate:

- The group ports hold FIFOs as deep as their budgets, where the estimate
  counts four entries. Each outer-bank port takes 3,832 cells and each
  inner-bank port 1,931, most of it in the selection of a result's crossings
  into the ring.
- The count rules keep 52 class rooms and 52 round rooms a lane, a copy of
  the starting rooms and the loads of every decode and pair by class from
  registers, about 3,200 register bits in the inner front alone. The inner
  front takes 35,820 cells of the row and the outer front 12,565. The pair
  check of section 3.3 adds about 8,000 cells against one decode after the
  other, most of it in the compares of the second pair against the four
  rooms that the first can leave.
- The flip stores are not in the estimate, which counts a hold at acceptance
  in their place. Buffers per engine that would replace them are estimated
  at 284,000 cells (section 3.6).

None of the three is reworked here. The stores stay because their
replacement costs more, the count rules because the pair check is what meets
the clock, and the group ports are not changed by this revision.

6.2 Timing
----------

The flat build (``make SYNTH_THREADS=2 build/synth/zf_xupd/synth.log``),
at ``GROUP_RATE`` = 1, gave 168,610 cells and 24,138 registers, with a
worst slack of -82 ps with an ideal clock. The worst paths ran from the
crossings of the inner front (``pend_data_r``) into the ring writes of the
outer-bank group ports. Before the pair check, the in-order chain of the
four decodes was the worst path at -357 ps (160,912 cells), and a first
version with the two pairs in series gave -137 ps.

With two sub-ports a port, the same build gave 205,454 cells and a worst
slack of -41 ps with an ideal clock. Two paths were short of the clock:

- The class sum ``42 r + (p >> 6)`` of the outer position maps, at -41 ps.
  The row of an outer position is a slice of the codeword, so synthesis kept
  one row register for all maps of a decode, and its fan-out came ahead of
  the sum and the ladder.
- The increment stage of the GF(2^12) power units, which the layout estimate
  of synthesis named as its latest path (+7 ps, and +24 ps with an ideal
  clock). It held two products in series (``b = a^d`` from the table
  registers, then ``b`` times one of its squares) and the XOR of a joined
  pair.

``XUPD_INC_LATENCY`` and ``XUPD_FLIP_LATENCY`` had to stay at 6, because the
lane table of the specification (section 8.3), the scheduler bounds, the
model and the proofs rest on them. The structures that were weighed are
listed in the next table, with their estimate by structure. The estimate
counts about 300 cells for a GF(2^12) product, 210 for a GF(2^10) product,
100 for a table of 64 entries of 12 bits, 60 for a table of 32 entries of
10 bits and one cell for a register bit.

.. table:: Structures for the increment stage

   ==========================================  ===========  =================
   Structure                                   Estimate     Result
   ==========================================  ===========  =================
   Tables for every odd power of each digit,   +20,800      Not built. Two
   one product a term, 16 GF(2^12) units                    units alone gave
                                                            +2,383
   ``a^d`` formed in the check stage of the    -3,000       -3,404
   inner front, cube and squares registered
   in the head stage, GF(2^12)
   The same for GF(2^10)                       -4,700       -4,839
   Join behind the port registers, one flag    +16          Built
   a sub-port pair
   Class sum of the outer maps in the first    +80          +158
   stage, 10 register bits a map
   ==========================================  ===========  =================

The tables for every power were left out for their cost of about 20,000
cells. A power unit now registers ``b``, ``b^3``, ``b^4``, ``b^8`` and
``b^12`` in the head stage, where the pick of the head copy is followed by
one product (the cube) and its squares, and the increment stage holds one
product of two registers for each term. A version that registered only
``b`` and ``b^3`` took about 3,000 fewer cells, but synthesis merged each
product of a register with its own square into a quadratic form whose nets
drove 20 to 40 loads, and the increment stage then missed by up to 106 ps. The join moved behind the port registers, so
the XOR of a joined pair now sits on the way to the bank, within the input
budget of a quarter period that the constraints give each unit port.

The check stage also selects the rooms that the next result starts from,
and a half start (``i_half_start``) arrives there late from the port. In one
intermediate build the path through the restart into every room register
was at -51 ps. The restart is now formed from two compares of registers, one
with and one without the half start, and the half start only picks one.

The cells of the present build are given by module in the next table,
against the same build before the rework. Both come from the synthesis
script run with ``SYNTH_KEEP`` naming zf_xupd_front, zf_xupd_group,
zf_xupd_map, zf_xupd_power12 and zf_xupd_power10, which counts each module
apart. The crossing powers (zf_xupd_alpha) are counted in the front ends.

.. table:: Cells by module, built apart

   ====================================================  ===========  ===========
   Module                                                Before       Present
   ====================================================  ===========  ===========
   zf_xupd_power12, 16                                   42,373       33,638
   zf_xupd_power10, 16                                   14,977       8,216
   zf_xupd_front, inner, with 16 GF(2^12) powers         59,539       64,870
   zf_xupd_front, outer, with 8 GF(2^10) powers          21,326       23,248
   zf_xupd_group, 8 outer-bank ports                     37,308       37,635
   zf_xupd_group, 8 inner-bank ports                     19,166       19,314
   zf_xupd_map, 16 inner                                 4,640        4,630
   zf_xupd_map, 8 outer                                  1,703        1,861
   zf_xupd, lane placement, flip choice, counters        4,016        3,973
   Total                                                 205,048      197,385
   ====================================================  ===========  ===========

The flat build (``make SYNTH_THREADS=2 build/synth/zf_xupd/synth.log``) then
gave 199,202 cells and 26,074 registers. Its worst slack with an ideal clock
was +60 ps, on the path from the result inputs into the first map stage of
the inner front. With an ideal clock the head stage of the power units had
83 ps to spare and the increment stage more than 470 ps. By the layout
estimate of synthesis the clock was met with 3 ps to spare, and the latest
path ran from a crossing of the inner front through the head-copy pick, the
cube and the squares into the ``b^12`` register of a power unit. Synthesis trades any spare time for area, so the layout
estimate stays within a few picoseconds of zero in every build.

6.3 Timing in place
-------------------

In the full-size run (``make SYNTH_THREADS=2 build/synth/zf_top/synth.log``,
every unit kept in place) the build of section 6.2 gave -221 ps with an
ideal clock, on about twenty ``beta12_r`` endpoints of the outer-bank power
units. The path ran from the accepted-position register of the inner front
(``pend_item_r``, 90 loads) through the group match, the count of crossings
ahead, the head-copy pick, the cube and two squares. A unit in place loses
up to about 300 ps against the same unit alone, so every stage needs about
that much spare time alone. The latencies stay as they are
(``XUPD_INC_LATENCY`` and ``XUPD_FLIP_LATENCY`` = 6), so the work moved to
stages that had time. The structures that were weighed are listed in the
next table with their estimate by structure, counted as in section 6.2,
with about five cells for each bit of a ring entry that a crossing can write.

.. table:: Structures for the head stage and the flip path

   ============================================  ===========  ==================
   Structure                                     Estimate     Result
   ============================================  ===========  ==================
   ``b^3`` carried beside ``b`` from the front   +17,000      Not built
   ends (24 cubes in the check stage, ring
   entries and head picks 12 or 10 bits wider)
   Head copy registered a cycle ahead of the     None         Not built, needs
   power registers                                            a latency of 7
   Head flags by acceptance pattern (section     +500         +1,564
   3.4), in place of the count of crossings
   ahead in every port
   ``b^12`` as the product of ``b^4`` and        +4,800       +5,364, head stage
   ``b^8``, beside the cube                                   -28 ps, not kept
   Head macro registers (section 3.5)            +1,200       about +1,700
   Spare register per flip port, flip choice     +900         about +1,600
   from registers only
   Inner row of the map from the column alone    +300         +578
   (section 3.2)
   Store offsets by acceptance pattern           +250         +253
   ============================================  ===========  ==================

The results are the differences between successive flat builds, so each
carries the spread of synthesis (tens of cells). The head flags cost more
than estimated because the group ports kept most of the count logic, which
the ring writes still need. The flat build
(``make SYNTH_THREADS=2 build/synth/zf_xupd/synth.log``) now gives 205,167
cells and 26,492 registers, 5,965 more than before, against a budget of
about 4,000. The cells by module of section 6.2 were not rebuilt. Its slack with an ideal clock is given in the next table, with
the full-size run beside it (848,384 cells, zf_xupd 204,695 cells in place).

.. table:: Slack with an ideal clock

   ===========================================  =========  =========  =========
   Path                                         Before,    Alone      In place
                                                in place
   ===========================================  =========  =========  =========
   Inner map, result inputs to first stage      n/a        +135       >= +22
   Head stage, front end to ``beta12_r``        -221       +146       -44
   Ring writes of the outer-bank ports          n/a        +191       >= +22
   Flip store writes and head macro registers   -181       >= +203    >= +22
   Flip choice, head to head pointer            -105       >= +203    >= +22
   ===========================================  =========  =========  =========

A figure given as a bound is that of the last of the 20 worst endpoints
that the report lists, which the path is not among. The "before" figures
of the flip paths come from intermediate full-size builds of this rework,
in which they had become the worst paths of the unit. By the layout
estimate of synthesis the unit alone meets the clock with 12 ps to spare.

In place, seven ``beta12_r`` endpoints of the outer-bank power units remain
below zero (-44 to -12 ps), from the crossing powers of the inner front
(``pend_power_r``) through the pick and the cube. The path from zf_bufctl
into the flip registers and head pointers is not among the 20 worst
endpoints. The ready inputs no longer reach the flip choice, so that path
ends at the port and spare registers of its own port.

6.4 Block tags and error detection
----------------------------------

The block tags, the acceptance counts and the error detection of sections
3.7 and 3.8 are listed in the next table with their estimate by structure,
counted as in section 6.2. The result is the difference between flat builds
(``make build/synth/zf_xupd/synth.log``) before and after them.

.. table:: Structures for block tags and error detection

   ============================================  ===========  ==================
   Structure                                     Estimate     Result
   ============================================  ===========  ==================
   Two tag bits for each of the 592 store        +4,400       Registers +1,285
   positions, with their write and head read
   Tags in the result stages, port and spare     +200
   registers, arm and acceptance counts
   Full bank detection and head step past lost   +700
   flips, both stores
   Room compares and full tail of the 16 group   +1,900
   FIFOs
   Total                                         +7,200       -227 cells,
                                                              +122 um2 of area
   ============================================  ===========  ==================

The flat build gives 217,221 cells, 30,837 registers and a worst slack of
+54 ps with an ideal clock, against 217,448 cells, 29,552 registers and
+23 ps before. Synthesis trades spare time for area, so the cell count moves
by more than the added logic from build to build, and the area is the
better measure. An earlier version stepped the head macro register past lost
flips in the same cycle. It read a third row of every inner bank for the
macro and put the count of a cycle's writes on the macro path, which then
missed the clock by 12 ps, so the head is now held back for a cycle instead.

7. Verification
===============

The unit testbench ``dv/unit/zf_xupd`` computes every expected effect with
the reference model's map, class and increment functions (``zfm_map_inner``,
``zfm_map_outer``, ``zfm_macro_class``, ``zfm_inner_increment``,
``zfm_outer_increment``) and its own budgets and cap in decode order. Flips
and clears are compared as multisets, increments as sums per codeword, and
counters as totals, once both lanes are idle and the flips have left. The
flip ports are ready at random in most cases. The cases are listed in the next
table.

.. table:: Unit test cases

   ==================================  ============================================
   Case                                Check
   ==================================  ============================================
   One decode into idle lanes, inner   Clear, flip and increment latencies equal
   and outer                           the package values
   Random halves on both lanes         Map, placement, increments, group budget,
   (inner and outer at once, gaps)     clears, per-iteration counts, flip ports
                                       ready 70 % of cycles
   Positions from four classes         Flip budget in decode order, deferrals,
                                       both limits, ready 50 %
   Halves that begin right after the   Budgets and caps of the old and the new
   last group of a full inner half     halves of one lane kept apart
   64 groups of four 4-error decodes   Group budget reached, drain
   16 crossings of one inner result    Last increment ``XUPD_INC_LATENCY`` +
   on one outer group, and 12 of two   ceil(n / 2) - 1 cycles after the first
   outer decodes on one inner group,   result, one write per pair when all name
   on one codeword or spread           one codeword, both sub-ports used when
                                       spread
   Three halves of 1 to 4 inner        Cap crossed inside a result
   parity positions per decode
   Two blocks on each lane, inner      Each first half arms the next tag of its
   half of iteration 1 first           lane with the lane base, every flip
                                       carries the tag of its block
   Three inner halves, every decode    Full events, in the inner store only in
   of four positions, then five outer  the third half, the flips that reach the
   halves, every flip port held        ports are a part of those expected,
                                       every other output exact, a normal round
                                       exact afterwards
   One inner result of 16 crossings    One group full event, the two crossings
   on one outer group on each lane,    that fit are kept, every other output
   both lanes in inner halves, in      exact, a normal round exact afterwards
   consecutive cycles
   Reset in mid-traffic, then a group  Nothing of the cut halves survives, the
   in the first cycle out of reset     next half is exact
   Every cycle                         Distinct macros on the flip ports, and
                                       sub-ports of a group that fill from the
                                       first and name distinct codewords of a
                                       lane
   Every case                          Flips compared with their tags,
                                       acceptance counts per tag, no error
                                       event outside the error cases
   ==================================  ============================================

Both error conditions are reached from the ports of the unit, so no
internal signal is forced. The store case holds ``i_flip_ready`` low, and
the group case runs inner halves on both lanes at once, each within its own
budgets. ``a_no_overwrite`` and ``a_fifo_bound`` flag exactly these writes,
so the testbench switches them off for the two cases. The event-driven
simulator switches off only those two, and Verilator switches off every
assertion for the time.

The model-driven testbench ``dv/unit/zf_xupd_model`` drives 66 slots of
random and directed halves, checks every effect against the reference model
as it appears, and checks ``o_busy`` against the clears and increments still
owed. The proof properties of the formal description run in simulation in
``dv/unit/zf_formal_sva``, bound into every group port.
