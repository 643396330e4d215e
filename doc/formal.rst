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
constants. Modules that only carry data are replaced by stand-ins, or cut
with ``cutpoint`` so that their outputs take a free value in every cycle,
and the proofs hold for any value of those outputs. The front end flattens
the design unless it is read with ``--keep-hierarchy``, and a ``cutpoint``
on a module then selects nothing. Only bufctl_queue, bufctl_port_wait and
xupd_flip_take read the design with that option, and only they cut modules:
the 51 flip engines other than that of macro 0, and the two front ends of
zf_xupd. The scheduler proofs cut one wire of each lane (``unsolved_sum``).
Every other proof keeps every module that it reads, and in the update
proofs the position maps, group ports and power units of zf_xupd are the
design's own.

The files are listed in the next table.

.. table:: Files

   ==============================  ===============================================
   File                            Content
   ==============================  ===============================================
   formal/formal.mk                Make include, target ``formal``
   formal/strip_sva.py             RTL copies without concurrent assertions
   formal/zf_fv_macros.svh         Property macro in proof and simulation form
   formal/zf_sched_ctrl_props.sv   Admission and window properties
   formal/zf_sched_lane_props.sv   Half timing properties and lane invariants
   formal/zf_sched_bound_props.sv  Full-rate lane chain invariants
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
   formal/zf_bufctl_queue_bind.sv  Binds into every engine and zf_flip_ports
   formal/zf_bufctl_port_bind.sv   Bind of the port checks into zf_flip_ports
   formal/zf_bufctl_stubs.sv       Free-valued RAM wrapper
   formal/zf_bufctl_fv_top.sv      Store harness and flip port rules
   formal/zf_bufctl_flip.sby       Engine queue and port proof tasks
   formal/zf_xupd_head_props.sv    Bank head service, store and port rules
   formal/zf_xupd_head_bind.sv     Bind into zf_xupd
   formal/zf_xupd_flip_fv_top.sv   Flip choice harness, front ends cut
   formal/zf_xupd_flip.sby         Bank head service proof tasks
   dv/unit/zf_formal_sva           Simulation of the same properties
   dv/unit/zf_bufctl_ports         Simulation of the port wait bound
   dv/unit/zf_xupd_heads           Simulation of the bank head service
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

With ``FULL_RATE`` the harness also instantiates ``zf_sched_bound_props``,
which checks two properties of the lane bound:

- p_owed_bound: a lane owes its step at most ``OUTER_SPAN + XUPD_TAIL + 3 -
  SLOT_WORDS`` cycles (8 in sched_outer_contract and sched_lane_bound). An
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
   l_full_grid        With ``FULL_RATE``, the harness grid count is the stream
                      block grid and no relock is seen
   =================  ===========================================================

The invariants of the next table make the lane-bound properties inductive.
Those of ``zf_sched_lane_props`` hold for any stream and are checked in every
scheduler task. Those of ``zf_sched_bound_props`` hold at full rate only, from the
cycle after the first boundary, and are checked where ``FULL_RATE`` is set,
except in sched_outer_contract, which defines ``ZF_NO_INVARIANTS``. That
define also leaves out the invariants of ``zf_sched_lane_props``. The cycle
count ``since_step_r`` of each lane counts from its last step and, unlike
the half length, keeps counting after the evaluation. A ghost register keeps
the slot word of each lane's last step.

.. table:: Invariants of the lane-bound proof

   +------------------------------+------------------------+--------------------------------------------------+
   | Invariants                   | Module                 | Check                                            |
   +==============================+========================+==================================================+
   | p_phase_legal,               | zf_sched_lane_props    | The phase is a legal state, a lane holds a block |
   | p_occupied_phase,            |                        | exactly when it is not idle, and each phase      |
   | p_inner_phase, p_outer_phase |                        | serves one kind of half                          |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_since_range,               | zf_sched_lane_props    | The half length equals the cycles since the step |
   | p_half_cycles, p_half_done   |                        | while the half is open, and no more after it     |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_drain_range, p_wait_range, | zf_sched_lane_props    | The drain, wait, group and solver read counters  |
   | p_group_range, p_group_home, |                        | stay in range and are at rest outside their own  |
   | p_kes_range, p_kes_home      |                        | phases                                           |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_stop_phase, p_stop_final,  | zf_sched_lane_props    | The stop, the solver send and the age of the     |
   | p_kes_send_phase,            |                        | last solver read are set only by the phases that |
   | p_since_read_phase           |                        | set them, and a final half stops                 |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_start_first,               | zf_sched_bound_props   | The state of the admission cycle after reset and |
   | p_start_admit,               |                        | of the first boundary                            |
   | p_start_boundary,            |                        |                                                  |
   | p_start_lanes                |                        |                                                  |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_grid_index, p_grid_word,   | zf_sched_bound_props   | Slot word, parity and boundary follow from the   |
   | p_grid_odd, p_grid_boundary, |                        | stream's block index. A waiting block sits in    |
   | p_grid_whole, p_grid_hold,   |                        | the first slot of a block and enters lane 1, and |
   | p_grid_enter0, p_grid_enter1 |                        | a direct block enters lane 0.                    |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_lane_kind,                 | zf_sched_bound_props   | The kind of a lane's half is that of the slot in |
   | p_lane_kind_owed,            |                        | which it stepped. The cycles since the step and  |
   | p_lane_since,                |                        | the word of the step add up to the slot word,    |
   | p_lane_since_owed,           |                        | and a step comes at most 8 words late. Only an   |
   | p_lane_late, p_lane_owed,    |                        | outer half owes its step, for at most 8 cycles.  |
   | p_lane_owed_cycles,          |                        | No relock cut is pending, and the iteration      |
   | p_lane_no_cut,               |                        | count is legal.                                  |
   | p_lane_iterations            |                        |                                                  |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_inner_wait, p_inner_read,  | zf_sched_bound_props   | Each phase of an inner half comes at its cycle   |
   | p_inner_drain, p_inner_kes,  |                        | count from the step, and the age of the last     |
   | p_inner_eval, p_inner_done   |                        | solver read follows from the evaluation          |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_inner_left_start,          | zf_sched_bound_props   | The update stand-in's inner tail counts down     |
   | p_inner_left_read,           |                        | with the half. Its outer tail and the outer      |
   | p_inner_left_drain,          |                        | decoder stand-in belong to the lane's own outer  |
   | p_inner_left_tail,           |                        | half.                                            |
   | p_left_range,                |                        |                                                  |
   | p_in_left_owner,             |                        |                                                  |
   | p_out_left_owner,            |                        |                                                  |
   | p_active_owner               |                        |                                                  |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_outer_start, p_outer_wait, | zf_sched_bound_props   | An outer half starts in its boundary cycle, the  |
   | p_outer_land, p_outer_eval,  |                        | decoder stand-in counts with it, and the half    |
   | p_outer_done                 |                        | evaluates by cycle 143                           |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_track_lane, p_track_age,   | zf_sched_bound_props   | A tracked block of lane 0 came direct and one of |
   | p_track_occupied,            |                        | lane 1 waited. Its age is its block slot plus a  |
   | p_track_age_owed,            |                        | multiple of 6, and two tracked blocks differ in  |
   | p_track_retiring,            |                        | age. Tracker and lane agree within the slot, and |
   | p_track_enter_owed,          |                        | around a boundary a lane holds only a block that |
   | p_track_entry,               |                        | enters or one that leaves.                       |
   | p_track_empty,               |                        |                                                  |
   | p_track_leaving,             |                        |                                                  |
   | p_track_apart                |                        |                                                  |
   +------------------------------+------------------------+--------------------------------------------------+
   | p_hold_behind,               | zf_sched_bound_props   | A waiting block finds lane 0 one block ahead and |
   | p_entry_iterations           |                        | lane 1 in its last iteration, and the entry      |
   |                              |                        | settings are legal                               |
   +------------------------------+------------------------+--------------------------------------------------+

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

sched_lane_bound proves this chain unbounded, by induction over two cycles
with the invariants of section 2.2. It keeps the full slot,
latencies, rates and bounds but only 4 inner and 4 outer codewords, so that
the proof engine meets few counters. To keep the cycle count of every half,
the copy sets ``INNER_LATENCY`` to 90, zf_inner's 12 and the 63 inner and 15
solver reads that the small banks leave out. The half bounds then derive in
the package to the full-size figures, and the last solver read of an inner
half still comes at ``S+108`` at the latest. The outer latency and both drain
tails come from the package, so the proof follows a change of any of them.
sched_outer_contract runs the same copy from reset as a bounded check,
without the invariants.

3. Update conservation
======================

3.1 Harness
-----------

The harness contains the whole zf_xupd with its maps, count rules, group
FIFOs, power units and flip stores, and nothing is cut. No property reads an
increment value. The properties read the ports of zf_xupd only and hold for any internal
arrangement of the unit. The decoder and scheduler rules of the next table
are assumed.

The drain tasks read a copy with flip stores of 4 and 2 rows, group budgets
of 4 and 3 and 4 macro classes, leave out the properties that read
crossings and increments (section 3.2), and add the rules marked drain in
the table. The maps and group ports of that copy stay in the proof. Every
input sequence then settles within a few cycles of its last result, so the balance properties are
reached within the proof depth of 14 frames, which the cover task
xupd_drain_reach shows.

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
   Iterations              1 to ``MAX_ITER`` on every result
   ``i_flip_ready``        Free
   Drain: results          Half starts only in the first three cycles after
                           reset and results only in the second and third, the
                           first two cycles in which a half can be open
   Drain: positions        At most one position a decode
   Drain: flip ready       High on every port from the fifth cycle after reset
   ======================  ======================================================

3.2 Properties
--------------

A decode counts when its codeword was sent and the decoder accepted it, so a
clean codeword or a rejected decode counts for nothing. A flip counts when it
is taken. A position crosses when it is an inner payload position (degree 40
or more) or an outer payload position (degree 96 or more). The unit is
settled when both lanes have shown ``o_busy`` low, with no input and no flip
on any port, for two cycles. An accepted position enters the flip store a
cycle after its check and reaches its port a cycle later, and a store entry
always drives a free port, so two quiet cycles show an empty store. A
shorter quiet time makes more cycles settled and the settled checks
stronger. The properties are listed in the next table.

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
                            decodes
   p_crossings_sent         Crossings handed to the group ports never outnumber the
                            crossing positions of the decodes
   p_decodes_settled        Settled, clears and budget deferrals together equal the decodes
   p_flips_settled          Settled, taken flips equal the accepted positions
   p_increments_settled     Settled, increments never outnumber the flips
   =======================  ===============================================================

A task that defines ``ZF_MAPS_CUT`` skips p_increments_crossings and
p_crossings_sent, and one that defines ``ZF_GROUPS_CUT`` skips the three
increment properties. Despite their names, neither define cuts a module. The
maps and the group ports stay in the design, and only the properties are
left out. The group port proofs show that every crossing handed to a port leaves it exactly once, so
p_crossings_sent together with them bounds the increments as
p_increments_crossings does.

Every property is an assertion under the clock, which the proof checks on
the values of a cycle in the frame after it. A check to a depth of ``N``
frames therefore covers the cycles up to ``N - 2`` after the reset cycle. A
result comes two cycles after reset at the earliest, because it needs a half
that was open in the cycle before. Its clears and the crossings that it
hands to the group ports come 4 cycles later, its counts 5, and its first
flips and increments 6, so the first flip and increment fall in cycle 8 and
in frame 10.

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
still owed, which fails ``a_no_overwrite`` of zf_xupd_store, and a word is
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
   2     With every port taken within 11         xupd_flip_take              Fails
         cycles, a bank head is taken within
         ``TAKE`` cycles
   3     A port's flip is taken within 11        bufctl_port_wait            Proved,
         cycles                                                              unbounded
   4     A taken flip lands within 15 cycles     bufctl_queue                Proved,
                                                                             unbounded
   5     No flip is owed when its word is read   None                        Not proved
   ====  ======================================  ==========================  ==============

Link 2 does not hold for the design as built, so the chain is open and both
assertions of the flip path still rest on simulation. It fails for both
stores with the port wait of link 3, and also with every port ready in every
cycle, so the wait lies in the flip choice of zf_xupd and not in zf_bufctl.
Two waits of a bank head are bounded by no count rule:

- A candidate waits while a port register or spare register names its
  macro, and a taken register is free only in the cycle after its take, so
  one macro passes the ports at most every second cycle. A bank is read in
  decode order, so a head held this way also holds every later flip of its
  bank, whatever their macros (head-of-line blocking). Up to 13 outer and
  20 inner flips of a slot may name one macro.
- Port ``b`` carries bank ``b`` of both stores, the outer one first, so an
  inner head waits as long as the outer bank ``b`` offers a head that may
  go, and it yields to every free outer head of its macro.

The shortest failing cases are listed in the next table. Each was found
with every port ready in every cycle (section 4.4).

.. table:: Failing cases of link 2

   =======  =====  =====  ==========================================================
   Store    TAKE   Step   Case
   =======  =====  =====  ==========================================================
   Outer    4      5      In the first cycle after reset, the outer heads of banks
                          1, 2 and 7 name one macro. Bank 1 goes in cycle 1, bank 2
                          in cycle 3 and bank 7 in cycle 5, after 4 cycles offered.
   Inner    6      7      The inner head of bank 0 is offered in cycles 1 to 6. It
                          yields to the outer head of its bank or to a free outer
                          head of its macro in cycles 1 and 3 to 6, and waits for
                          a port register of its macro in cycle 2.
   Inner    11     12     The inner head of bank 1 is offered in cycles 1 to 11
                          behind the outer and inner heads of its macro, which
                          pass the ports one every second cycle.
   =======  =====  =====  ==========================================================

The outer case keeps every count rule of the specification. Its three flips
are the three positions of one closed-form outer decode that lie in one
macro, which are written to three banks in one cycle, against a class budget
of 13 for the half, and closed-form decodes form no round. The same pace
holds for one flip a cycle: five closed-form decodes in consecutive cycles
with one position each in one macro make the fifth head wait 5 cycles. The
inner cases take their heads from stores that already hold a backlog of
outer flips, and were not checked against the count rules.

The chain cannot be closed the other way either. The store proofs need a
service of 6 cycles for the inner store and 4 for the outer one. An outer
bank receives up to 34 flips in a slot of 136 cycles, so a service of 11
cycles a head lands only 12 of them, and the store would fill within two
slots. The inner induction fails with ``TAKE`` = 7 and with ``TAKE`` = 11
(a run by hand). Link 2 fails at 11 cycles as well, so no value of
``TAKE`` closes the chain. A bound on the wait of a flip in its store has to
count the flips of each macro, which the class budgets limit, across both
stores, the choice and the engines at once. That proof was not done.

Link 4 and the deadline of specification 9.3 would give link 5 for every
flip taken at least 16 cycles before its word is read, but the time from a
flip's acceptance to its take is what link 2 leaves unbounded.

4.2 Flip store
--------------

The harness ``zf_xupd_store_fv_top`` contains one zf_xupd_front, with its
position map, count rules and flip store, and the property module
``zf_xupd_store_props``, bound into the store, which repeats the count of
``a_no_overwrite`` as ``p_no_overwrite`` for every bank. Positions are free,
so the classes, groups and crossings of a result follow the map from any
positions. The copy has one macro class and one update group, and a class
index past the first counts in no class, so no class, round or group budget
limits the stream that the harness can choose. The harness assumes the rules
of the next table.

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

Position ``i`` of a store lies in bank ``i mod BANKS``, so of ``N``
positions written in a half a bank receives at most ``ceil(N / BANKS)``, and
a bank of the full store sees an eighth of the stream. The proofs keep what
one bank sees: the flips it receives in a half, the rate at which they come,
the rows it holds and ``TAKE``. The inner proof does so at a quarter of the time
scale, with two banks. The outer proof keeps the full time scale, because
the round time of 31 cycles is fixed, and lets one reduced Chien decode of 8
positions stand for a round of four. The sizes are given in the next table.

.. table:: Sizes of the flip store proofs

   ==================================  ===========  ===========  ===========  ===========
   Quantity                            Inner, full  Inner proof  Outer, full  Outer proof
   ==================================  ===========  ===========  ===========  ===========
   Banks (``FLIP_PORTS``)              8            2            8            2
   Rows a bank                         40           10           34           16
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

The package derives the outer rows of a bank from a whole outer half over
the banks, which in a two-bank copy gives 136 rows a bank, four times the
34 of a bank of the full store. With that copy xupd_store_outer_step was
not decided within 1,500 s, and with 34 rows a bank frame 137 of 138 was
still open after 830 s. The outer copy therefore sets ``OUT_QUEUE_ROWS`` to
16. A bank of the copy receives at most 68 / 2 = 34 flips a half, as a bank
of the full store receives at most 272 / 8, at the same rate and ``TAKE``.
The owed count of a bank is the write pointer less its read pointer, and it
does not depend on the number of rows as long as it stays within them. The
proof that a bank of the copy never owes more than its 16 rows therefore
shows that a bank of the full store, which sees the same stream and service,
never owes more than 16 of its 34 rows.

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
``zf_bufctl_port_props`` into zf_flip_ports, the flip ports of zf_bufctl.

.. table:: Engine queue and port properties

   =============  ====================  ==========================================
   Property       Module                Check
   =============  ====================  ==========================================
   p_queue_wait   zf_flip_engine        Every queue entry leaves within 12 cycles
                                        of its push (``QUEUE_WAIT``)
   p_queue_used   zf_flip_engine        The queue holds at most its depth
   p_queue_order  zf_flip_engine        Every entry has waited longer than the
                                        one behind it
   p_room         zf_flip_ports         The flips taken in the last cycle fit the
                                        free entries of their queue, per macro
   p_port_room    zf_flip_ports         A port's flip is taken in every cycle in
                                        which its queue has room
   p_port_wait    zf_flip_ports         A flip offered for 11 cycles is taken in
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

4.4 Bank head service
---------------------

The harness ``zf_xupd_flip_fv_top`` contains the full-size zf_xupd, read
with ``--keep-hierarchy`` so that both front ends can be cut. Their bank
heads then take any value in every cycle, within the store rules that
``zf_xupd_head_props`` assumes: a head stays, with the same flip, until it
is taken, and its macro register names the macro of its flip. A port's
flip is taken within 11 cycles, which bufctl_port_wait proves, or, with the
harness parameter ``READY``, in every cycle. The rules are the assumptions
a_in_head_held, a_out_head_held, a_in_head_macro, a_out_head_macro and
a_port_wait, which are assertions in simulation. The group ports and power
units drive nothing that the check reads. The properties are listed in the
next table.

.. table:: Bank head properties

   =================  ===============  ==========================================
   Property           Module           Check
   =================  ===============  ==========================================
   p_in_head_take     zf_xupd          An inner bank head offered for
                                       ``TAKE_IN`` = 6 cycles is taken in the
                                       last of them
   p_out_head_take    zf_xupd          An outer bank head offered for
                                       ``TAKE_OUT`` = 4 cycles is taken in the
                                       last of them
   =================  ===============  ==========================================

xupd_flip_take checks both with the port rule to 16 cycles, and fails. The
runs of section 4.1 were made by hand with the tasks ``take_ready`` (every
port ready), ``take_inner`` (every port ready, ``TAKE_OUT`` raised to 40 so
that the inner check is reached) and ``take_eleven`` (every port ready, both
``TAKE`` at 11) of the same sby file. They are not part of ``make
formal``.

4.5 Decode hold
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

``make formal`` runs the proofs of the next table in turn, each under its
own limit (``FORMAL_TIMEOUT_NAME``, or ``FORMAL_TIMEOUT`` = 600 s where none
is set), and closes with a line ``N passed, N failed``. ``make formal-NAME``
runs one proof, and ``make ci`` runs each as a test of its own, named
``formal.NAME``. A failure, an undecided result, an error or a time-out
counts as failed. No proof writes a trace (``vcd off``), so a cover or a
failure is reported by its name and step. A trace for debugging is written
by running the task with sby by hand, with that option removed.

The times are wall times of ``make formal-NAME``, measured with at most
three proofs running at once on an 8-core machine shared with other jobs,
at load averages of 8 to 25. xupd_store_outer_step took 960 s with ``make
formal-NAME`` at a load average of about 10 and 2,228 s with sby directly at
about 20, and the table gives the longer. Each limit is at least twice the
measured time. At these loads several proofs took two to four times as long
as in earlier runs on a less loaded machine (xupd_drain_reach 601 s against
162 s, xupd_store_inner_fill 554 s against 127 s). The limit of
xupd_store_outer_step, 4,500 s, exceeds the half hour that ``make ci`` aims
at, and on a loaded machine that proof alone sets the length of the run.

.. table:: Proof runs

   =====================  ===========  ==============================  ================  ==========  ========  ========
   Proof                  Engine       Sizes                           Mode              Result      Time      Limit
   =====================  ===========  ==============================  ================  ==========  ========  ========
   sched_window           abc pdr      4 inner and 4 outer codewords   Unbounded         Pass        246 s     1,800 s
                                       in one update group,
                                       INNER_LATENCY 1, slot of 10
                                       words, both half bounds 10
                                       cycles, commit gap 1,
                                       OUTER_SPAN 5, XUPD_TAIL 1,
                                       XUPD_IN_TAIL 1
   sched_window_full      abc bmc3     Full, GROUP_RATE 2,             Bounded, 140      Pass        442 s     1,800 s
                                       OUTER_FLOOR 84, outer latency   cycles
                                       and drain tails of the package
   sched_outer_contract   abc bmc3     As sched_lane_bound,            Bounded, 420      Pass        552 s     1,800 s
                                       ZF_NO_INVARIANTS                cycles
   sched_lane_bound       smtbmc       Full slot, latencies, rates     Unbounded,        Pass        14 s      600 s
                          yices        and bounds, 4 inner and 4       induction over 2
                                       outer codewords in one update   cycles
                                       group, INNER_LATENCY 90,
                                       GROUP_RATE 2, FULL_RATE
   xupd_group_outer       abc pdr      Outer-bank port, budget 4, two  Unbounded         Pass        240 s     600 s
                                       sub-ports
   xupd_group_inner       abc pdr      Inner-bank port, budget 3, two  Unbounded         Pass        12 s      600 s
                                       sub-ports
   xupd_drain             abc bmc3     Flip stores of 4 and 2 rows,    Bounded, 14       Pass        265 s     900 s
                                       budgets 4 and 3, 4 macro        frames
                                       classes, crossing and
                                       increment properties left out,
                                       one position a decode
   xupd_drain_reach       smtbmc       As xupd_drain                   Cover, frames 12  Pass        601 s     1,500 s
                          bitwuzla                                     and 13
   xupd_updates           abc bmc3     Full, increment properties      Bounded, 10       Pass        340 s     900 s
                                       left out                        frames
   xupd_updates_short     abc bmc3     Full                            Bounded, 9        Pass        510 s     1,200 s
                                                                       frames
   xupd_store_inner       smtbmc       Inner front end, 2 banks of 10  k-induction,      Pass        68 s      600 s
                          yices        rows, quarter time scale, TAKE  depth 8
                                       6
   xupd_store_inner_fill  smtbmc       As xupd_store_inner             Cover, 50 cycles  Pass, step  554 s     1,200 s
                          yices                                                          47
   xupd_store_outer       abc bmc3     Outer front end, 2 banks of 16  Bounded, 150      Pass        187 s     600 s
                                       rows, full time scale, TAKE 4   cycles
   xupd_store_outer_step  abc bmc3     As xupd_store_outer, one slot   Slot step, 138    Pass        2,228 s   4,500 s
                                       from a boundary with up to 8    cycles
                                       rows owed a bank
   xupd_flip_take         smtbmc       Full zf_xupd, front ends cut,   Bounded, 16       Fail, step  93 s      600 s
                          yices        port wait 11, TAKE 6 and 4      cycles            5
   bufctl_queue           smtbmc       Full size, full rate, engine    k-induction,      Pass        32 s      600 s
                          yices        of macro 0 kept                 depth 20
   bufctl_port_wait       smtbmc       As bufctl_queue, ports to       k-induction,      Pass        55 s      600 s
                          yices        macro 0 checked                 depth 20
   =====================  ===========  ==============================  ================  ==========  ========  ========

After the block tags and pending counts were added to zf_bufctl,
bufctl_queue and bufctl_port_wait were run again alone (``make
formal-bufctl_queue`` and ``make formal-bufctl_port_wait``) and passed in
33 s and 66 s on a loaded machine.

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

sched_lane_bound proves every property and lemma of section 2.2 unbounded at
the full cycle counts, by induction over two cycles: the base case checks
the first two cycles from reset, and the step shows that any two
consecutive cycles in which every assertion holds are followed by a third in
which they hold too. The invariants of section 2.2 make the assertions
inductive, so the step needs no longer window. The property engine of the
earlier version (abc pdr) proved 9 of 27 assertions in 1,800 s, because it
had to find the relations between the lane counters and the slot grid for
itself. With ``OUTER_SPAN`` raised by one cycle the step fails at
p_half_bound, so the proof depends on the outer latency as the bound of
section 2.3 does.

xupd_updates_short takes the whole unit with free inputs and checks the
properties of section 3.2 to a depth of 9 frames, which covers the cycles up
to 7. That holds the clears and the crossings handed to the group ports of
the results of cycles 2 and 3 and the counts of the result of cycle 2, but no
flip or increment, since the first comes in cycle 8 (section 3.2).
xupd_updates checks the same inputs to 10 frames, through cycle 8, without
the three increment properties (``ZF_GROUPS_CUT``). The group ports stay in
the design. It covers the clears and crossings of
the results of cycles 2 to 4, the counts of those of cycles 2 and 3 and the
first flips of the result of cycle 2. From the group port inputs on, the
group port proofs cover every crossing for any number of cycles. Each leaves
exactly once, on the sub-port or join that its rank sets, within
ceil(budget / 2) + 1 cycles of the last arrival. p_crossings_sent and
those proofs together bound the increments. With the increment properties
in, the check to 10 frames, the first frame that holds an increment, was
not decided within 1,500 s on an earlier run, so they are checked to 9
frames only. The unit testbench of zf_xupd checks the increments of every
result in simulation.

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
never name one codeword of a lane. The power units stay in, but no property
reads an increment value, so the value of a joined increment is left to the
unit testbench. The drain bound is exact,
since a bound one cycle shorter fails the inner-bank proof. The reduced
budgets leave the ring logic as it is, and the inner-bank ring of 3 is not a
power of two like the full one of 12. A copy that names the wrong codeword on
the port fails p_watched_leaves. The same properties are bound into every
group port of the unit in simulation (section 5).

xupd_drain takes the whole unit from reset with results in the two cycles
in which a half can first be open (cycles 2 and 3), every flip port ready
from cycle 5 and the crossing and increment properties left out, and checks the balance properties of
section 3.2 at every settled cycle up to cycle 12, the depth of 14 frames.
xupd_drain_reach covers a settled cycle after results in both cycles with a
taken flip, in cycle 11 (frame 12), so the balances are checked on real
results. It looks at frames 12 and 13 only, since the solver did not show
within several minutes that no such cycle comes earlier. The earlier version
of the task took results only in the cycle after reset, when no half can be
open yet. No result could reach it, so it passed without checking a balance.

The task keeps one position a decode, a narrower proof than the rules of the
decoders allow, for this reason. With up to ``t`` positions a decode and
results in two cycles the check did not decide frame 12 within several
minutes without the increment properties, nor frame 9 with them, while one
position a decode decides the 14 frames in under a minute. An inner result
still brings four decodes, so the second result starts from the rooms left
by the first in the check, and the inner group budget of 4 still defers
decodes. Results of
up to ``t`` positions are covered by the bound properties of xupd_updates to
10 frames and by the unit testbench of zf_xupd. The increment properties are
left out because the group port proofs cover the drain of the group ports.
The group ports stay in, so their busy is that of the design, but the
increment balance is not checked in this task.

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
without a bound on time, by induction over slots, for the copy of 16 rows a
bank and so for the full store (section 4.2). Only the bound of 8 rows was
run with these rules, so a smaller one may hold as well. The step passes in
960 s at a load average of about 10, and in 2,228 s of wall time (1,110 s
of processor time) at about 20. Frame 137, which holds the bound at the next boundary, takes most of
it, and it was not decided within 830 s with 34 rows a bank nor within
4 minutes with 32.

The outer store needs a service of 4 cycles a bank head, which is exactly
the rate at which a full stream brings flips (34 flips a bank in 136
cycles), so it has no margin in rate. The lemmas of the inner proof do not
carry over. With the positions of an outer half (68) as the cap, the
induction of l_potential fails in 4 s from a state in which a bank owes 31
rows in cycle 60 of a slot. The rate rules of the outer decodes exclude that
state, but a cap does not, so an outer invariant would have to carry the
state of those rules. The property engine (abc pdr) did not decide the step
task within 27 minutes in a run by hand. The step over slots is used
instead.

bufctl_queue proves link 4 for every macro without a bound on time. The
basecase covers 20 cycles from reset, and the induction covers every later
state. bufctl_port_wait proves link 3, a port wait of 11 cycles, in the same
way. A wait of 4 cycles fails at step 15 (section 4.3).

xupd_flip_take fails link 2 at step 5 and is listed as a known failure. No
port is ready in cycles 1 to 5, which the port rule allows, and the outer
head of bank 7 waits behind the flip of its macro on port 6. Ports cannot
wait that long right after reset, since their queues are empty, so that
trace alone is not a legal stream. The outer case of section 4.1, with every
port ready, is one.

6. Simulation
=============

The testbench ``dv/unit/zf_formal_sva`` binds the same property modules, in
their concurrent form, into the real zf_sched and zf_xupd with all their
submodules, ``zf_xupd_store_props`` into both front ends included. zf_sched is driven by ``zf_sched_fv_env`` with random choices at
full size (``OUTER_SPAN`` 130, and ``XUPD_TAIL`` and ``XUPD_IN_TAIL`` from
the drain of a full group budget at the package's ``GROUP_RATE``), 90 % word
rate and rare relocks. A second zf_sched runs beside it at full rate under the
rules of sched_lane_bound (a word in every cycle, no relock, one reset and a
block admitted in the first cycle after it), with ``zf_sched_bound_props``
instantiated on its state, so every invariant of section 2.2 also runs as a
concurrent assertion. zf_xupd receives random inner groups and outer decodes
that keep the rules of section 3.1, including clean codewords, rejected
decodes and budget deferrals. A reset in mid-traffic is applied to the first
scheduler and to zf_xupd. The assumption of a proof is an assertion in
simulation. The harness lemmas of section 2.2 read proof-only counters and
are not simulated.

The unit testbench of zf_bufctl binds the queue checks of section 4.3
(p_queue_wait, p_queue_used, p_queue_order and p_room) into the store it
drives, with gaps, bursts on one macro and a reset under traffic. The unit
test ``dv/unit/zf_bufctl_ports`` binds the same checks and the port
properties for every macro into its flip ports at full rate. For 2,000 cycles
every port offers a new flip as soon as its last one is taken, to one of ten
macros that no other port names, so the queues of those macros stay full.

The unit test ``dv/unit/zf_xupd_heads`` binds ``zf_xupd_head_props`` into
zf_xupd, which it drives with the random inner groups and outer decodes of
``zf_formal_sva``. Each flip port is ready at random, and at the latest in
the last of 11 cycles that its flip waits, so the port rule of the proof
holds by construction. The store and port rules are assertions there, and
they hold. p_in_head_take fails at 215 ns in the event-driven run and
p_out_head_take at 225 ns in the Verilator run, as in the proof, so the test
is listed as a known failure. The results are listed in the next table.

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
   Event-driven       Fail        ``make build/test/results/unit.zf_xupd_heads.sim.res``
   Verilator          Fail        ``make build/test/results/unit.zf_xupd_heads.verilator.res``
   =================  ==========  ===============================================================

Both runs pass with the late-half properties and the invariants of section
2.2 bound into both schedulers. The run at full rate decodes about 35 blocks.
The zf_sched unit testbench and the top-level tests do not bind the property
files. The scheduler's own concurrent assertions, among them
``a_half_bound`` and ``a_late_in_slot``, also run in the zf_sched unit
testbench and in every top-level test. The zf_bufctl_ports runs offer
8,986 flips (event-driven simulator) and 8,935 (Verilator) and pass
p_port_room and p_port_wait on every port.
