..
   ==========================================================================
   formal.rst
   Formal proofs of zf_sched, zf_xupd and zf_bufctl
   ==========================================================================

###################################
Formal proofs
###################################

1. Design
=========

Three units carry formal properties: zf_sched, which must finish every block
within its window, zf_xupd, which must lose and duplicate no update, and the
flip path of zf_xupd and zf_bufctl, which must never overwrite a stored flip
nor leave one owed when its word is read. The proofs run in SymbiYosys on the Yosys SystemVerilog front end. That front end
takes immediate assertions only, so every property is written once through
the macro ``ZF_PROPERTY`` of ``formal/zf_fv_macros.svh``. With ``ZF_FORMAL``
defined it becomes an immediate assertion under the clock. Otherwise it
becomes a concurrent implication with ``disable iff (!i_rst_n)`` that runs in
the simulators. The property modules are bound into the RTL, so the RTL
files are not changed.

The front end also refuses the concurrent assertions that the RTL carries.
The proofs therefore read copies of the RTL that ``formal/strip_sva.py``
writes into ``build/formal``, with every ``assert property`` statement
removed and nothing else changed. A reduced-size copy also sets package
constants. Modules that only carry data are replaced by stand-ins or cut
with ``cutpoint``, so their outputs take a free value in every cycle, and
the proofs hold for any value of those outputs. The front end flattens the
design unless it is read with ``--keep-hierarchy``, and a ``cutpoint`` on a
module type then selects nothing. The flip path proofs that cut engines read
the design with that option.

The files are listed in the next table.

.. table:: Files

   ==============================  ===============================================
   File                            Content
   ==============================  ===============================================
   formal/formal.mk                Make include, target ``formal``
   formal/strip_sva.py             RTL copies without concurrent assertions
   formal/zf_fv_macros.svh         Property macro in proof and simulation form
   formal/zf_sched_ctrl_props.sv   Admission and window properties
   formal/zf_sched_lane_props.sv   Half timing properties
   formal/zf_sched_bind.sv         Binds into zf_sched_ctrl and zf_sched_lane
   formal/zf_sched_stubs.sv        Free-valued syndrome bank
   formal/zf_sched_fv_env.sv       Block stream and neighbour stand-ins
   formal/zf_sched_fv_top.sv       Window harness and proof lemmas
   formal/zf_sched_window.sby      Window proof tasks
   formal/zf_xupd_props.sv         Conservation properties at the ports
   formal/zf_xupd_bind.sv          Bind into zf_xupd
   formal/zf_xupd_fv_top.sv        Update harness and decoder rules
   formal/zf_xupd_updates.sby      Update check, whole unit
   formal/zf_xupd_group_props.sv   Conservation and order at one group port
   formal/zf_xupd_group_bind.sv    Bind into every zf_xupd_group
   formal/zf_xupd_group_fv_top.sv  Group port harness
   formal/zf_xupd_group.sby        Group port proof tasks
   formal/zf_xupd_store_props.sv   Overwrite check of one flip store
   formal/zf_xupd_store_bind.sv    Bind into both front ends
   formal/zf_xupd_store_fv_top.sv  Flip store harness, rules and lemmas
   formal/zf_xupd_store.sby        Flip store proof tasks
   formal/zf_flip_engine_props.sv  Queue wait and queue lemmas of one engine
   formal/zf_bufctl_room_props.sv  Queue room of the flip ports
   formal/zf_bufctl_port_props.sv  Room rule and wait bound of the flip ports
   formal/zf_bufctl_queue_bind.sv  Binds into every engine and zf_bufctl
   formal/zf_bufctl_port_bind.sv   Bind of the port checks into zf_bufctl
   formal/zf_bufctl_stubs.sv       Free-valued RAM wrapper
   formal/zf_bufctl_fv_top.sv      Store harness and flip port rules
   formal/zf_bufctl_flip.sby       Engine queue and port proof tasks
   dv/unit/zf_formal_sva           Simulation of the same properties
   dv/unit/zf_bufctl_ports         Simulation of the port wait bound
   ==============================  ===============================================

2. Scheduler window
===================

2.1 Harness
-----------

The harness contains the real zf_sched, zf_sched_ctrl and zf_sched_lane. The
syndrome bank module is replaced by a free-valued stand-in, so the bank heads,
the zero flags and the solver dirty flags take any value. The outer count of
each lane (``unsolved_sum`` of zf_sched_lane) is cut in the proof script, so
it takes a free value in every cycle, and every stop decision of a lane is
free. No clears or increments are sent, because the banks behind them are
free already.

The environment module ``zf_sched_fv_env`` produces only legal inputs from
free choices. Its rules are listed in the next table.

.. table:: Environment of the window proof

   ======================  ======================================================
   Input                   Rule
   ======================  ======================================================
   Words                   Any pattern of valid and idle cycles, or a word in
                           every cycle with ``FULL_RATE``
   Relock                  Any word, which takes any place in the block grid,
                           or none with ``FULL_RATE``
   Block end               Every ``SLOTS_PER_BLOCK`` slots of words within one
                           alignment
   Admission               Only a block with no relock among its words, with
                           decoding enabled and 1 to 6 iterations. Out of reset
                           the stream may be anywhere, and the first block may
                           be admitted.
   Clean block             Free
   ``i_outer_done``        1 to ``OUTER_SPAN`` cycles after the commit of the
                           lane. With ``OUTER_FLOOR`` below ``OUTER_SPAN``, each
                           cycle by which the lane's last solver pair came more
                           than ``OUTER_COMMIT_GAP`` cycles before the commit
                           takes one cycle off, down to ``OUTER_FLOOR``.
   ``i_xupd_busy``         Free while the lane has inner results to come, up to
                           ``INNER_LATENCY + XUPD_IN_TAIL`` cycles after its
                           last group, and from a commit up to ``XUPD_TAIL``
                           cycles after its done. Once low after the lane's
                           last result, low until its next one. Low
                           otherwise.
   Reset                   Asserted in the first cycle, free after it, or
                           released for good with ``FULL_RATE``, which also
                           admits a block in the first cycle after reset
   ======================  ======================================================

The outer stand-in follows the port timing of zf_outer: ``o_done`` at most
``OUTER_DONE_LATENCY`` = 130 cycles after the commit when the last pair came
``OUTER_COMMIT_GAP`` = 14 cycles before it, one cycle less for each cycle of
extra gap, down to what the closed-form decodes need. The Chien rounds that
start before the commit fall inside this bound, so the stand-in does not model
them. The closed-form decodes of a half leave one a cycle from
``OUTER_FIRST_DEC`` = 20 cycles after the commit, which gives
``OUTER_FLOOR`` = 84 for 64 codewords. The update stand-in drains a full group
budget at two writes a port cycle after the last result of a half, as the
worst-case table of specification 8.3 does: ``XUPD_INC_LATENCY`` + 7 = 13
cycles after an inner result (``XUPD_IN_TAIL`` 14, with the cycle of the
result) and ``XUPD_INC_LATENCY`` + 5 = 11 after the outer done. The proofs
at full latency read copies of the RTL with ``GROUP_RATE`` = 2, so the half
bounds of the RTL are those of that table (``SCHED_INNER_BOUND`` 109,
``SCHED_OUTER_BOUND`` 143). The values of each task are given in section 4.

2.2 Properties
--------------

The properties are listed in the next table. A tracker in
``zf_sched_ctrl_props`` follows the block of each lane from its admission
and counts the slot ends since then. It drops the block at the slot end at
which its lane shows the stop, or, for a stop evaluated after the slot end,
when the lane reports it.

.. table:: Window properties

   =====================  ===================  ===============================================
   Property               Module               Check
   =====================  ===================  ===============================================
   p_late_in_slot         zf_sched_lane        No lane owes a step at a slot end, so a half
                                               that runs past its slot is evaluated, and its
                                               lane steps, before the next slot ends
   p_half_bound           zf_sched_lane        Every half is evaluated within
                                               ``SCHED_INNER_BOUND`` or ``SCHED_OUTER_BOUND``
                                               cycles of its start
   p_window_lane0, 1      zf_sched_ctrl        A block stops at the latest at the 13th slot
                                               end after its last word
   p_admit_on_grid        zf_sched_ctrl        A block admitted while the grid runs ends at
                                               a slot end
   p_admit_has_lane       zf_sched_ctrl        An admitted block has a lane now or after one
                                               slot
   p_hold_single          zf_sched_ctrl        An admitted block finds no other block
                                               waiting
   p_lane_tracked         zf_sched_ctrl        At every slot end, every admitted block sits in
                                               its lane, and no lane holds an untracked block
   p_hold_tracked         zf_sched_ctrl        The waiting state holds exactly the blocks that
                                               wait
   =====================  ===================  ===============================================

With ``FULL_RATE`` the harness also checks two properties of the lane bound:

- p_owed_bound: a lane owes its step at most ``OUTER_SPAN + XUPD_TAIL + 3 -
  SLOT_WORDS`` cycles (6 in sched_outer_contract and sched_lane_bound). An
  outer half that starts in its boundary cycle lands within ``OUTER_SPAN +
  XUPD_TAIL`` cycles of its commit, evaluates two cycles later and steps in
  the next, so a lane that never evaluated its half, or fell behind the
  grid, fails this check.
- p_commit_on_boundary: every commit comes in a boundary cycle, so the
  commit of a block's last half is never late (specification 8.3).

The harness adds the lemmas of the next table. They are proved with the
properties and only shorten the search.

.. table:: Proof lemmas

   =================  ===========================================================
   Lemma              Check
   =================  ===========================================================
   l_block_grid       While the grid runs with no relock, the stream block grid
                      is the slot grid
   l_slot_word        Word count of the slot follows from the grid
   l_slot_odd         Slot parity follows from the grid
   l_relock_cut       The grid stops within two slots of a relock
   l_iterations       A lane runs iteration 1 to its own setting, at most 6
   l_age              Slot ends since admission equal the halves run, plus one
                      for a block that waited, while the lane owes no step
   l_enter_owed       A kept block entry belongs to an owed step
   l_cut_next         A relock kept for the next half belongs to an owed step
   l_outer_open       The scheduler's outer decoder state matches the stand-in
   =================  ===========================================================

2.3 Lane bound
--------------

At full rate, a lane reads its first inner group two cycles after its step
``S`` and its last at ``S+65``. The last inner result comes 13 cycles after
the group and its drain takes 13, so busy falls at ``S+92``, the solver reads
run from ``S+93`` to ``S+108`` and the half evaluates at ``S+109``. The
commit then waits until the last read is ``OUTER_COMMIT_GAP`` cycles old,
which is ``S+122``, and for the next boundary.

In an outer half, the lane sees ``i_outer_done`` at most 130 cycles after its
commit, waits ``SCHED_DONE_WAIT`` = 1 cycle and evaluates in the cycle after
busy is low. With 11 cycles of drain, busy falls at ``S+142``, the half
evaluates at ``S+143``, 7 cycles past the end cycle of its slot, and the
lane's next inner half starts at ``S+144``, 8 cycles after its boundary. That
inner half is ready to commit 130 cycles after its boundary, so the chain
closes with every commit on its boundary.

sched_lane_bound proves this chain unbounded. It keeps the full slot,
latencies, rates and bounds but only 4 inner and 4 outer codewords, so that
the proof engine meets few counters. To keep the cycle count of every half,
the copy sets ``INNER_LATENCY`` to 90, zf_inner's 12 and the 63 inner and 15
solver reads that the small banks leave out. The half bounds then derive in
the package to the full-size figures, and the last solver read of an inner
half still comes at ``S+108`` at the latest. The outer latency and both drain
tails come from the package, so the proof follows a change of any of them.
sched_outer_contract runs the same copy as a bounded check.

3. Update conservation
======================

3.1 Harness
-----------

The harness contains the whole zf_xupd with its maps, count rules, group
FIFOs and flip stores. The power units are cut, so the increment values are
free. The properties read the ports of zf_xupd only and hold for any internal
arrangement of the unit. The decoder and scheduler rules of the next table
are assumed.

The drain task reads a copy with flip stores of 4 and 2 rows, group budgets
of 4 and 3 and 4 macro classes, cuts the position maps as well, so the class,
group and crossing of every position are free, and adds the two rules marked
drain in the table. Every input sequence then settles within a few cycles of
its last result, so the balance properties are reached within the proof
depth of 20 cycles. No cover property shows that a settled state is reached
within that depth.

.. table:: Rules of the update check

   ======================  ======================================================
   Input                   Rule
   ======================  ======================================================
   Half start              Only when neither lane is busy, as at a slot boundary,
                           with no result in the same cycle. Base address and
                           iteration of the lane stay fixed within the half.
   Inner results           Only for a lane in an inner half, at most
                           ``SCHED_GROUPS`` groups a half, none after the last
                           group, at most ``IN_T`` positions a decode
   Outer results           Only for a lane in an outer half, at most one a
                           codeword, at most ``OUT_T`` positions a decode
   ``i_out_done``          Never with a decode of the other lane
   ``i_flip_ready``        Free
   Drain: results          Only in the first cycle after reset
   Drain: flip ready       High on every port from the fourth cycle after reset
   ======================  ======================================================

3.2 Properties
--------------

A decode counts when its codeword was sent and the decoder accepted it, so a
clean codeword or a rejected decode counts for nothing. A flip counts when it
is taken. A position crosses when it is an inner payload position (degree 40
or more) or an outer payload position (degree 96 or more). The unit is
settled when both lanes have shown ``o_busy`` low, with no input and no flip
on any port, for four cycles. The properties are listed in the next table.

.. table:: Update properties

   =======================  ===============================================================
   Property                 Check
   =======================  ===============================================================
   p_clears_lane0, 1        Clears of a lane never outnumber its decodes
   p_accepted_bound         Accepted positions on ``o_corr_iter`` never outnumber the
                            positions of the decodes
   p_flips_bound            Taken flips never outnumber the positions of the decodes
   p_increments_bound       Increments never outnumber the positions of the decodes
   p_increments_crossings   Increments never outnumber the crossing positions of the
                            decodes (not in the drain task, whose maps are cut)
   p_decodes_settled        Settled, clears and budget deferrals together equal the decodes
   p_flips_settled          Settled, taken flips equal the accepted positions
   p_increments_settled     Settled, increments never outnumber the flips
   =======================  ===============================================================

The ports give no lane for a flip or a deferral, so these checks are by count
over both lanes. A group port may join two crossings of one codeword into
one write, so the increments number at most the crossings. The value of each
joined increment is checked by the unit testbench of zf_xupd, as a sum per
codeword.

4. Flip path
============

4.1 Argument
------------

Every accepted position becomes a flip in the flip store of the front end
that accepted it (specification 9.1). Each store is kept in eight banks of
decode order, and each bank offers its oldest flip. zf_xupd moves a bank
head into the register of its flip port, and zf_bufctl takes the flip from
the port into the queue of the read-modify-write engine that owns its macro.
Two faults are possible on this path: a store write reaches a flip that is
still owed, which fails ``a_no_overwrite`` of zf_xupd_front, and a word is
read while a flip for it is still owed, which fails ``a_no_pending_at_read``
of zf_bufctl. The argument that neither happens has the links of the next
table. ``TAKE`` is the number of cycles within which a bank head must be
taken, 6 for the inner store and 4 for the outer one (section 4.2).

.. table:: Links of the flip path argument

   ====  ======================================  ==========================  ==============
   Link  Statement                               Proof                       Result
   ====  ======================================  ==========================  ==============
   1     With every bank head taken within       xupd_store_inner,           Proved at
         ``TAKE`` cycles, no store write         xupd_store_outer,           reduced size,
         reaches an owed flip                    xupd_store_outer_step       unbounded
   2     A bank head reaches its port register   None                        Not proved
         within ``TAKE`` cycles
   3     A port's flip is taken within           bufctl_port_wait            Proved 11,
         4 cycles                                                            4 fails
   4     A taken flip lands within 15 cycles     bufctl_queue                Proved,
                                                                             unbounded
   5     No flip is owed when its word is read   None                        Not proved
   ====  ======================================  ==========================  ==============

Links 2 and 3 do not hold for the design as built, so the chain is open and
both assertions of the flip path still rest on simulation. A port no longer
waits for other ports, since every macro has its own queue and the ports of
a cycle name distinct macros. It waits only while the queue of its own
macro is full, and bufctl_port_wait proves that this ends within 11 cycles
(section 4.3). A queue fills whenever a macro receives flips faster than it
lands them, and with ``PORT_WAIT`` = 4 bufctl_port_wait fails at step 15, so
link 3 with 4 cycles stays open. Two waits are bounded by no count rule:

- A bank is read in decode order. A head whose macro is named by a port
  register, or whose engine queue is full, holds every later flip of its
  bank, whatever their macros (head-of-line blocking). Up to 13 outer flips
  of a half may name one macro, and that macro lands one flip in about 2.6
  cycles beside the stream.
- Port ``b`` carries bank ``b`` of both stores, the outer one first, so an
  inner head waits as long as the outer bank ``b`` offers flips.

Closing the chain with the proved port wait would need link 1 with a
``TAKE`` of 11 cycles or more, which the stores were not proved for.

Link 4 and the deadline of specification 9.3 would give link 5 for every
flip taken at least 16 cycles before its word is read, but the time from a
flip's acceptance to its take is what link 2 leaves unbounded.

4.2 Flip store
--------------

The harness ``zf_xupd_store_fv_top`` contains one zf_xupd_front, with its
position map, count rules and flip store, and the property module
``zf_xupd_store_props``, which repeats the count of ``a_no_overwrite`` as
``p_no_overwrite`` for every bank. Positions are free, so the classes,
groups and crossings of a result follow the map from any positions. The
copy has one macro class and one update group, and a class index past the
first counts in no class, so no class, round or group budget limits the
stream that the harness can choose. The harness assumes the rules of the
next table.

.. table:: Environment of the flip store proofs

   ==================  ==========================================================
   Input               Rule
   ==================  ==========================================================
   Reset               In the first cycle only. A later reset empties the store.
   Half start          At a slot boundary, for the lane whose turn it is. Halves
                       of one kind alternate between the lanes, one a slot.
   Results             Only in a slot whose half has started, for its lane, from
                       ``FIRST`` to ``LAST`` cycles after the boundary, spaced by
                       ``GAP`` cycles
   Inner results       At most ``INNER_CAP`` positions in a half. The cap of the
                       front end defers the rest, and a stream without the
                       deferred decodes is accepted alike.
   Outer results       At most ``HALF_DECODES`` codewords a half. Closed-form
                       decodes (up to 3 positions) take one slot of ``GAP``
                       cycles each from ``FIRST`` on, and a slot without a
                       decode is a rejected locator, which takes a codeword.
                       At most ``CHIEN`` Chien decodes (4 to 8 positions) follow
                       every closed-form decode of the half. Chien decode ``k``
                       comes no earlier than ``CHIEN_FIRST + k ROUND`` cycles
                       after the boundary, and ``ROUND`` cycles after decode
                       ``k - 1`` unless the closed-form decodes held both and
                       they follow them directly.
   Bank heads          Taken only when offered. A head offered for ``TAKE``
                       cycles is taken in the last of them.
   ==================  ==========================================================

The outer rules follow zf_outer (the zf_outer unit page, section 3):
closed-form decodes leave one a cycle from cycle 20 after the commit, Chien
decodes follow them in job order, and round ``r`` of four Chien jobs ends its
search no earlier than cycle ``31 r + 28``, so its decodes leave from cycle
``31 r + 34``. Rounds search one after the other, and the decodes of a round
leave once it ends, unless closed-form decodes are still leaving. Every
commit comes at its boundary (specification 8.3).

Each bank of a store receives a contiguous share of the positions, so a bank
of the full store sees an eighth of the stream. The proofs keep what one
bank sees: the flips it receives in a half, the rate at which they come, the
rows it holds and ``TAKE``. The inner proof does so at a quarter of the time
scale, with two banks. The outer proof keeps the full time scale, because
the round time of 31 cycles is fixed, and lets one reduced Chien decode of 8
positions stand for a round of four. The sizes are given in the next table.

.. table:: Sizes of the flip store proofs

   ==================================  ===========  ===========  ===========  ===========
   Quantity                            Inner, full  Inner proof  Outer, full  Outer proof
   ==================================  ===========  ===========  ===========  ===========
   Banks (``FLIP_PORTS``)              8            2            8            2
   Rows a bank                         40           10           16           16
   Positions a half, at most           160          10           272          68
   Flips a bank a half, at most        20           5            34           34
   Slot (cycles)                       136          34           136          136
   Results, cycles after boundary      14 to 86     4 to 21      20 to 130    20 to 130
   Cycles from result to result        1            2            1            4
   Positions a result, at most         16           8            8            8
   Codewords a half                    256          any          64           16
   Chien decodes a half                none         none         16           4
   ``TAKE`` (cycles)                   6            6            4            4
   ==================================  ===========  ===========  ===========  ===========

``TAKE`` is the slowest service per bank for which the store can keep up
with a full stream. An inner bank receives 20 flips a slot and must take
them in 136 cycles, so ``TAKE`` is at most 6. An outer bank receives 34
flips a slot, which needs ``TAKE`` of 4. With ``TAKE`` = 7 the induction of
the inner proof fails.

The inner proof is a k-induction of depth 8 with the lemmas of the next
table, proved with the property. The potential of a bank is ``TAKE`` cycles
for every row it owes, less the cycles its head has waited. It falls by one
in every cycle in which the bank owes a row and rises by ``TAKE`` for every
flip written to the bank.

.. table:: Lemmas of the flip store proofs

   ===========  ==============================================================
   Lemma        Check
   ===========  ==============================================================
   l_slot       The slot counter stays within the slot
   l_write      The write pointer stays within twice the store
   l_row        Each bank's read pointer stays within twice its rows
   l_owed       A bank owes at most its rows, and its head is offered exactly
                when it owes one
   l_wait       A head waits less than ``TAKE`` cycles, and none waits while
                the bank owes nothing
   l_drained    No result is in the front end after the last write cycle of
                the slot
   l_written    Inner: positions written in the slot and those in the front
                end never exceed those offered
   l_potential  Inner: until the last write cycle, the potential less the
                cycles to it, plus ``TAKE`` for each flip that the half can
                still bring to the bank, is at most ``TAKE`` times the bank's
                share of the cap. After it, the potential falls by one a cycle
                from that value.
   ===========  ==============================================================

At the last write cycle a bank may have received its whole share, so its
potential is at most 30 (inner proof) and falls to 22 by the next boundary,
which leaves room for the next half's share. The lemma limits a bank to 8 of
its 10 rows, and xupd_store_inner_fill reaches 7.

4.3 Engine queues and ports
---------------------------

The harness ``zf_bufctl_fv_top`` contains the full-size zf_bufctl with its
52 engines and stream pipeline. The RAM wrapper is replaced by a stand-in
whose read data is free, since no property of the flip path depends on the
data. A word is written in every cycle after reset, which is the stream
access pattern of specification 9.3. A flip stays on its port with the same
macro until it is taken, the flips of one cycle name distinct macros and
every flip lies within the store, as zf_xupd provides. Nothing limits how
many flips a macro receives, so the bounds hold for any load.

The properties are listed in the next table. ``zf_flip_engine_props`` is
bound into every engine, ``zf_bufctl_room_props`` and
``zf_bufctl_port_props`` into zf_bufctl.

.. table:: Engine queue and port properties

   =============  ====================  ==========================================
   Property       Module                Check
   =============  ====================  ==========================================
   p_queue_wait   zf_flip_engine        Every queue entry leaves within 12 cycles
                                        of its push (``QUEUE_WAIT``)
   p_queue_used   zf_flip_engine        The queue holds at most its depth
   p_queue_order  zf_flip_engine        Every entry has waited longer than the
                                        one behind it
   p_room         zf_bufctl             The flips taken in the last cycle fit the
                                        free entries of their queue, per macro
   p_port_room    zf_bufctl             A port's flip is taken in every cycle in
                                        which its queue has room
   p_port_wait    zf_bufctl             A flip offered for 11 cycles is taken in
                                        the last of them (``PORT_WAIT``)
   =============  ====================  ==========================================

An entry is valid while it lies between the head and the tail pointer of
its queue. It leaves in the cycle of its pick, or of its merge into a pick
of the same piece. A flip taken at a port in cycle ``y`` is pushed in
``y + 1``, is valid from ``y + 2``, is picked by ``y + 13`` and written by
``y + 15``.

The queue wait follows from ``S(L)`` of specification 9.3. An entry pushed
in cycle ``p`` has at most ``FLIP_QUEUE_DEPTH - 1`` = 3 entries ahead of it
and one flip in progress, and from ``p + 1`` on its macro holds flips in
every cycle until it lands. With ``L(5)`` = 16 it lands by ``p + 16`` and
leaves by ``p + 15``, which gives ``QUEUE_WAIT`` = 15. The proof shows 12,
the bound of the engines that served six or seven macros, which is kept.
With 11 the induction fails at depth 20, while the basecase finds no
counterexample in 20 cycles from reset.

A port waits only while its queue is full, counting a flip still on its
way. The oldest entry was then pushed at least three cycles before the
port's flip came, leaves within ``QUEUE_WAIT`` cycles of its push, and the
port is taken in the cycle after. A flip therefore waits at most
``QUEUE_WAIT - 2`` cycles, so it is taken in the last of
``PORT_WAIT`` = ``QUEUE_WAIT - 1`` = 11 cycles. A run with 10 also passes,
and one with 4 fails at step 15.

Both proofs keep the engine of macro 0 and cut the other 51, whose free
entries then take free values. ``p_room`` is kept for macro 0 only, and
bufctl_port_wait checks the port properties for flips to macro 0 only
(``ZF_FV_PORT_MACRO``), since a cut queue may stay full for ever. At full
rate the stream visits the macros in a period of 52 words, so every macro
sees the stream accesses of macro 0 in another phase, and the induction
covers every pointer value. Both are k-inductions of depth 20.
p_queue_used, p_queue_order and p_room are proved with p_queue_wait and
make it inductive, and bufctl_port_wait proves them again with the port
properties.

The stream holds a macro for a read and a write in two consecutive cycles
every 10 or 11 cycles. During a gap in the input the engines keep the macros
of the word at the pointer busy, so a gap of ``g`` cycles can hold a flip
``g`` cycles longer. The bounds are therefore proved at full rate only.
The unit testbench of zf_bufctl, which has gaps, passes p_queue_wait in both
simulators.

4.4 Decode hold
---------------

zf_outer's decode hold ``i_dec_hold`` is tied low at the top level: zf_top
connects the port of its only zf_outer instance to a constant 0, and nothing
else drives it (no bind, force or second instance). The assertion
``a_hold_guard_never_raised`` of zf_outer therefore holds by construction in
the design, and no sequential proof is run for it. The assertion is active
in every top-level test, and the zf_outer unit testbench, which drives the
hold, turns it off with ``HOLD_GUARD``.

5. Results
==========

``make formal`` runs the proofs of the next table in turn, each under a limit
of 600 seconds (``FORMAL_TIMEOUT``), the four scheduler proofs under 1,800
seconds (``FORMAL_TIMEOUT_NAME``), and closes with a line
``N passed, N failed``. ``make formal-NAME`` runs one proof, and ``make ci``
runs each as a test of its own, named ``formal.NAME``. A failure, an
undecided result, an error or a time-out counts as failed. The times are wall
times of ``make formal-NAME`` on an 8-core machine with other jobs running.
The scheduler proofs ran at a load average of about 10, with
``XUPD_INC_LATENCY`` = 7, ``OUTER_DONE_LATENCY`` = 127 and
``OUTER_COMMIT_GAP`` = 16, and have not been run with the present constants. With every core
busy (a load average of about 25) sched_window took 942 s and
sched_outer_contract 847 s, which sets their limit of 1,800 s.

.. table:: Proof runs

   =====================  ===========  ==============================  ================  ==========  ========
   Proof                  Engine       Sizes                           Mode              Result      Time
   =====================  ===========  ==============================  ================  ==========  ========
   sched_window           abc pdr      4 inner and 4 outer codewords   Unbounded         Pass        218 s
                                       in one update group,
                                       INNER_LATENCY 1, slot of 10
                                       words, both half bounds 10
                                       cycles, commit gap 1,
                                       OUTER_SPAN 5, XUPD_TAIL 1,
                                       XUPD_IN_TAIL 1
   sched_window_full      abc bmc3     Full, GROUP_RATE 2,             Bounded, 140      Pass        176 s
                                       OUTER_FLOOR 84, outer latency   cycles
                                       and drain tails of the package
   sched_outer_contract   abc bmc3     As sched_lane_bound             Bounded, 420      Pass        374 s
                                                                       cycles
   sched_lane_bound       abc pdr      Full slot, latencies, rates     Unbounded         Undecided   1,800 s
                                       and bounds, 4 inner and 4
                                       outer codewords in one update
                                       group, INNER_LATENCY 90,
                                       GROUP_RATE 2, FULL_RATE
   xupd_group_outer       abc pdr      Outer-bank port, budget 4,      Unbounded         Pass        47 s
                                       two sub-ports
   xupd_group_inner       abc pdr      Inner-bank port, budget 3,      Unbounded         Pass        17 s
                                       two sub-ports
   xupd_group_outer_bmc   abc bmc3     As xupd_group_outer             Bounded, 24       Pass        77 s
                                                                       cycles
   xupd_group_inner_bmc   abc bmc3     As xupd_group_inner             Bounded, 24       Pass        9 s
                                                                       cycles
   xupd_drain             abc bmc3     Flip stores of 4 and 2 rows,    Bounded, 20       Pass        61 s
                                       budgets 4 and 3, 4 macro        cycles
                                       classes, maps cut
   xupd_updates           abc bmc3     Full                            Bounded, 10       Time-out    1,500 s
                                                                       cycles
   xupd_updates_short     abc bmc3     Full                            Bounded, 9        Pass        about
                                                                       cycles                        4 min
   xupd_store_inner       smtbmc       Inner front end, 2 banks of 10  k-induction,      Pass        18 s
                          yices        rows, quarter time scale,       depth 8
                                       TAKE 6
   xupd_store_inner_fill  smtbmc       As xupd_store_inner             Cover, 50 cycles  Pass,       127 s
                          yices                                                          step 47
   xupd_store_outer       abc bmc3     Outer front end, 2 banks of 16  Bounded, 150      Pass        81 s
                                       rows, full time scale, TAKE 4   cycles
   xupd_store_outer_step  abc bmc3     As xupd_store_outer, one slot   Slot step, 138    Pass        432 s
                                       from a boundary with up to 8    cycles
                                       rows owed a bank
   bufctl_queue           smtbmc       Full size, full rate, engine    k-induction,      Pass        4 s
                          yices        of macro 0 kept                 depth 20
   bufctl_port_wait       smtbmc       As bufctl_queue, ports to       k-induction,      Pass        6 s
                          yices        macro 0 checked                 depth 20
   =====================  ===========  ==============================  ================  ==========  ========

The reduced sizes of sched_window keep one inner group and one solver read
a half, and leave one cycle of slack in the inner slot as the full budget
leaves some. The window and admission properties count slots and do not
depend on the sizes. The unbounded result covers every gap pattern, relock,
admission, iteration setting and stop decision, and a reset at any time.
p_half_bound is proved there with both half bounds at the slot length of 10
cycles, and p_late_in_slot with a commit gap of one cycle.

sched_window_full checks the full-size unit from reset for 140 cycles with
the real slot, group, read and latency counts and the update drain of a full
group budget at two writes a port cycle. A block admitted in the first cycle
after reset reaches the end cycle of its first slot at step 137, so the
bound covers the admission and the whole first inner half at full rate,
including p_half_bound (109 cycles). No outer half is reached within the
bound. With gaps in the stream the first slot ends later, and those runs are
covered only up to step 139.

sched_outer_contract and sched_lane_bound check the chain of section 2.3
with the cycle counts of the full unit. ``FULL_RATE`` gives a word in every
cycle, no relock and no reset after the first cycle, and admits the first
block in the first cycle after reset. The first inner half starts at step 2,
its outer half commits at step 138 and the lane's second inner half starts by
step 282, 8 cycles after its boundary, which p_owed_bound bounds. The depth
of 420 reaches the commit of the second outer half at step 410, which
p_commit_on_boundary checks. The second block of the stream is admitted at
step 817, so only sched_lane_bound covers a waiting block and the other
lane's solver read at admission.

sched_lane_bound did not finish within its limit of 1,800 s. The engine
proved 9 of its 27 assertions, the lemmas of owed steps and kept relocks,
the grid, outer decoder and holding lemmas, and left the lane-bound
properties (p_late_in_slot, p_half_bound, p_owed_bound,
p_commit_on_boundary) and the admission and window properties open, with no
counterexample up to frame 600 of its last pass. A run of the same task by
hand with a limit of 2,400 s proved 12, the slot lemmas and
p_admit_on_grid besides, and left the same properties open. The run is
listed as a known failure. At the full cycle counts ``a_late_in_slot`` therefore rests on
the bounded check to 420 cycles, the unbounded proof of sched_window at the
reduced slot, and the worst-timing case of the unit testbench.

xupd_updates takes the whole unit with free inputs and checks the
properties of section 3.2 to a depth of 10 cycles. Since the group ports
have two sub-ports, its last frame is not decided within 1,500 s, while
every earlier frame passes within seconds. The same check of the source with
one sub-port per port passed in 84 s on the same machine at the same time.
The same properties are therefore also checked to 9 cycles
(xupd_updates_short), which passes, and the 10-cycle check stays in the
list as a known failure.

The group port proofs take one port of each kind with all crossings of a
result at its input, free in every cycle, and assume only what the group
budget provides: the crossings owed to the port and those arriving never pass
its FIFO depth. The harness forms the head flags of the crossings (the rank
of each valid crossing within its group, up to two) from the same inputs, as
the front ends do. That the front ends form them the same way is checked
by ``a_cross_head`` in simulation only.
``zf_xupd_group_props`` then proves that nothing leaves that
is not owed, that a crossing picked by a free input leaves exactly once,
after the crossings ahead of it, with its own lane and codeword, that every
crossing has left ceil(budget / 2) + 1 cycles after the last arrival, and
that ``o_busy`` is high while any crossing is owed. The k-th oldest crossing
of a cycle leaves on sub-port k, or, when it joined an earlier crossing of
its codeword, on that crossing's sub-port, and the proof takes the joins from
the head copies, a cycle ahead of the port. It also proves that sub-port 1
carries a crossing only with sub-port 0 and that the sub-ports of a cycle
never name one codeword of a lane. The power units are cut, so the value of
a joined increment is left to the unit testbench. The drain bound is exact,
since a bound one cycle shorter fails the inner-bank proof. The reduced
budgets leave the ring logic as it is, and the inner-bank ring of 3 is not a
power of two like the full one of 12. A copy that names the wrong codeword on
the port fails p_watched_leaves. The same properties are bound into every
group port of the unit in simulation (section 5).

xupd_drain takes the whole unit from reset with results in the first cycle
only and every flip port ready from the fourth, so each decode settles within
a few cycles, and checks the balance properties of section 3.2 at every
settled cycle of the depth of 20. With the maps cut and 4 macro classes, which
keep the class rooms of the count rules small, it passes in about a
minute. Results in the first two cycles, flip ports ready from the eighth and
52 classes had checked 11 of 24 cycles in 40 minutes. With the pair check of
the count rules and the sizes of this task, results in the first two cycles
had checked 10 of 20 cycles after 4 minutes and no more after 25, when the
run was stopped, so the task keeps results in the first cycle. The flip
stores stay in the unit, so the task keeps their reduced sizes as well. A
second cycle of results would add a result that starts from the rooms left
by the result ahead of it in the check. xupd_updates covers that case to 10
cycles, for the bounds of section 3.2 but not for the settled balances, and
the unit testbenches of zf_xupd cover it in simulation.

xupd_store_inner proves link 1 of section 4.1 for the inner store without a
bound on time. Its basecase covers the first 8 cycles from reset and the
lemmas of section 4.2 carry the rest. xupd_store_inner_fill shows that the
proof is not vacuous: a bank reaches 7 of its 10 rows at step 47, in the
second slot, where the share of the previous half has not yet drained.

xupd_store_outer checks the outer store from reset to 150 cycles, which
covers one outer half from an empty store, with its last write at cycle 134
of the slot. It does not cover a half that starts while the previous half
still owes rows. xupd_store_outer_step covers that case: it starts at a
boundary from any state in which each bank owes at most 8 rows (``CARRY``),
no half is open, the front end is empty and the pointers are in range, runs
one slot and checks the overwrite property and the lemmas of section 4.2 in
every cycle and the bound of 8 rows at the next boundary. Every register of
the front end that these conditions leave out starts free. The store is
empty at reset, so the two together prove link 1 for the outer store
without a bound on time, by induction over slots. Only the bound of 8 rows
was run with these rules, so a smaller one may hold as well. The step took
432 s at a load average of about 15, and 560 s in a run by hand at about 19,
close to its limit of 600 s.

The outer store needs a service of 4 cycles a bank head, which is exactly
the rate at which a full stream brings flips (34 flips a bank in 136
cycles), so it has no margin in rate. The property engine did not decide the
outer store in a run by hand that was stopped after about three minutes,
and the lemmas of the inner proof do not carry over, because the outer
stream is bounded by rates and not by a cap, hence the step over slots.

bufctl_queue proves link 4 for every macro without a bound on time. The
basecase covers 20 cycles from reset, and the induction covers every later
state. bufctl_port_wait proves a port wait of 11 cycles in the same way, and
link 3 with 4 cycles remains open (section 4.1).

6. Simulation
=============

The testbench ``dv/unit/zf_formal_sva`` binds the same property modules, in
their concurrent form, into the real zf_sched and zf_xupd with all their
submodules, ``zf_xupd_store_props`` into both front ends included. zf_sched
is driven by ``zf_sched_fv_env`` with random choices at full size
(``OUTER_SPAN`` 130, and ``XUPD_TAIL`` and ``XUPD_IN_TAIL`` from the drain of
a full group budget at the package's ``GROUP_RATE``), 90 % word rate and rare
relocks. zf_xupd receives random inner groups and outer decodes that keep the
rules of section 3.1, including clean codewords, rejected decodes and budget
deferrals. A reset in mid-traffic is applied. The assumption of a proof is
an assertion in simulation.

The unit testbench of zf_bufctl binds the queue checks of section 4.3
(p_queue_wait, p_queue_used, p_queue_order and p_room) into the store it
drives, with gaps, bursts on one macro and a reset under traffic. The unit
test ``dv/unit/zf_bufctl_ports`` binds the same checks and the port
properties for every macro into zf_bufctl at full rate. For 2,000 cycles
every port offers a new flip as soon as its last one is taken, to one of ten
macros that no other port names, so the queues of those macros stay full. The results are listed in the next table.

.. table:: Simulation runs

   =================  ==========  ===============================================================
   Simulator          Result      Target
   =================  ==========  ===============================================================
   Event-driven       Pass        ``make build/test/results/unit.zf_formal_sva.sim.res``
   Verilator          Pass        ``make build/test/results/unit.zf_formal_sva.verilator.res``
   Event-driven       Pass        ``make build/test/results/unit.zf_bufctl.sim.res``
   Verilator          Pass        ``make build/test/results/unit.zf_bufctl.verilator.res``
   Event-driven       Pass        ``make build/test/results/unit.zf_bufctl_ports.sim.res``
   Verilator          Pass        ``make build/test/results/unit.zf_bufctl_ports.verilator.res``
   =================  ==========  ===============================================================

Both zf_formal_sva runs pass with the late-half properties of section 2.2
bound into zf_sched. The scheduler's own concurrent assertions, among them
``a_half_bound`` and ``a_late_in_slot``, also run in the zf_sched unit
testbench and in every top-level test. Both zf_bufctl_ports runs offer
8,975 flips and pass p_port_room and p_port_wait on every port.
