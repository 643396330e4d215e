..
   ==========================================================================
   verification.rst
   Top-level scenarios, cover groups and coverage
   ==========================================================================

###################################
Verification
###################################

1. Testbench
============

The top-level testbench (``dv/tb``) drives zf_top through its ports only. An
OTU4 source sends the transmit model's line stream at a bit offset, with bit
slips, loss of signal and an error pattern added. A client source sends row
words, and an APB master reads and writes the registers. The reference model
(``dv/model``) is called through DPI-C. Every client output word, every line
transmit word, both fixed latencies, the status and every counter are
compared with the model. At the end of every run INT_ERROR is read first.
Legal traffic sets none of its causes, so a set cause fails the run, with a
message that starts with "internal error", as does an INTERNAL_ERROR
interrupt cause that disagrees with it. Then each interrupt cause that is
set must clear when one is written to it. The output payload of every
decoded block is also
compared with the input, and the distance must equal the model's flips for
every block without a repeated flip. A block that arrived without a channel
error must have no flip.

The error patterns are written by ``dv/channel/zf_channel.py`` from the bit
map of the specification (section 4), with the seed of the scenario given in
``dv/tests/tests.txt``. Errors start with the third block of the stream, and
the decode-path scenarios send twelve errored blocks at full rate.

Every scenario runs in both simulators from a random state of every flop and
RAM model, with assertions on. The event-driven simulator draws the state
from the scenario's seed, Verilator from its own seed and
``--x-initial unique``.

A test that is known to fail is listed in ``dv/tests/known_failures.txt``
with the check that it fails, as a pattern of that check's message, and a
reason. The summary of ``make test`` counts it as XFAIL only when its log
holds a failure of that check and no other failure line (a model mismatch,
an assertion, the watchdog or any other error) and ends at the testbench's
own stop. A listed test that fails in any other way, or whose run was cut
short, is a FAIL. No entry names the internal error message.

2. Scenarios
============

The scenarios that target the decode path are listed in the next table with
the case they build. Outer group ``g`` is the outer codewords with index
``mod 8 = g``, and inner group ``g`` is the inner codewords ``32g`` to
``32g + 31``.

.. table:: Decode-path scenarios

   ========================  ================================================================
   Scenario                  Case
   ========================  ================================================================
   intersect_t_t1            4, 5, 8 or 9 errors on the crossing of one inner and one outer
                             codeword
   shortened_miscorrect      Five errors in a quarter of the inner codewords
   same_cycle_outer          The four codewords of each inner issue group cross one outer
                             codeword
   two_engine_outer          One error per inner codeword. Two codewords of each issue group,
                             every pair of engines in turn, cross one outer codeword
   chien_budget              24 Chien candidates in the first outer half
   nonconverge_full_rate     Nine errors on one crossing in every block
   flip_class_adversarial    Four errors per inner codeword in one macro class, and a
                             640-bit burst in every other block
   flip_classes              Sixteen macro classes at the inner flip budget, 32 flips each
                             and 512 in all, which is the correction cap, and one flip over
                             it in every other block
   worst_case_budget         All 256 inner codewords in error, Chien candidates at outer
                             codewords 48 to 63
   inner_outer_group         Every inner correction of the first half on outer group
                             ``block mod 8``, one to three per inner codeword
   outer_inner_group         Every outer correction of the first outer half on inner group
                             ``block mod 8``, two or three per outer codeword, which leaves
                             four to six errors per inner codeword
   inner_tail_group          Only inner codewords 240 to 255 in error, three or four each,
                             all on four outer codewords of one outer group
   chien_round_group         Sixteen Chien candidates with six or eight errors. The eight
                             of the second round have all their errors in one inner group
   chien_degree8             32 outer codewords with eight errors each. Sixteen Chien jobs
                             of degree 8 in the first two outer halves of every block, on
                             both lanes
   back_to_back              Blocks at the operating point and error-free blocks in the order
                             H H C H C C H H C H C H, so both kinds occur on blocks that wait
                             for their lane and on blocks that do not
   awgn                      BPSK over AWGN at the operating point on the whole stream
   burst                     One burst of 16 to 1,000 bits per block
   cfg_every_slot            AWGN, with a write of the decode settings in every slot
   counter_distance          Independent bit errors at the raw rate of the operating point
                             on every line bit of every third block, blocks 2 to 29, with
                             six iterations. The corrected-bit counters of each errored
                             block are compared with its input-output distance
   wait_solver_read          Twelve-half blocks. Outer halves 1 to 6 run sixteen Chien jobs
                             and accept only those of the last round, 12 crossings on inner
                             group 5. Inner halves 3 to 6 accept four-error decodes of
                             codewords 240 to 255, 16 crossings on outer group 7. A block
                             that waited retires while the next waiting block is admitted
                             to its lane
   wait_worst_halves         The load of wait_solver_read on every block that waits, with
                             three-error decodes of codewords 224 to 239 on outer group 3 for
                             inner halves 1 and 2. The other blocks only keep a lane busy
   retire_class_burst        Closed-form decodes fill the outer flip budget of class 1 in
                             outer halves 1 to 5, which defers a Chien decode with three
                             errors in block word 0 to the last half. The block two later
                             puts 20 flips on its class 5, the same macro, in its first inner
                             half in the next slot
   relock_lane_entry         Twelve-half blocks and a relock on word 0 of block 7, in the
                             slot after block 6 entered the lane whose block ended its last
                             half in the admission slot. Block 6 must be cut after one half
   relock_drop_wait          The same one block later. The relock falls into the waiting slot
                             of block 7, which must be cut without a half
   outer_drain_meet          Blocks of lane 0 accept only their last Chien round, 12
                             crossings on inner group 5, in every outer half. Blocks of
                             lane 1 fill the same group with closed-form decodes in the
                             next slot
   chien_inner_group0        Sixteen Chien candidates of six errors. The second round's have
                             theirs on six inner codewords of group 0, four each, and two of
                             them are accepted, which the next inner half then corrects
   flip_budget_macro         Every load on the class of one macro. Two-error inner decodes
                             fill the inner flip budget for four inner halves. Closed-form
                             decodes fill the outer budget for five outer halves and defer
                             two Chien decodes to the block's last half, where they are its
                             last decodes
   flip_queue_hold           Four errors in every inner codeword, five codewords in a row on
                             one of eight classes, so that from iteration 3 on every engine
                             decodes four errors into full class budgets
   wait_group0_read          The outer halves of wait_solver_read with the accepted last Chien
                             round on inner group 0, 12 crossings. Inner halves 3 to 5 fill
                             the budget of outer group 7 with codewords 32 to 43, early in
                             the half. Inner half 6 ends with codewords 252 to 255, 16
                             crossings on outer group 7, in the slot in which the next
                             waiting block is admitted to the lane
   wait_last_iterations      The outer halves of wait_group0_read with 20 closed-form decodes,
                             so that the last half of every block also accepts two Chien
                             decodes with all their errors in block words 0 to 10. Inner
                             halves 3 and 4 take codewords 32 to 39, and inner halves 5 and
                             6 end with codewords 248 to 251 and 252 to 255, so iterations
                             5 and 6 both reach the worst case of each half
   group_fifo_bursts         Inner half 3 accepts codewords ``32g`` to ``32g + 3`` with four
                             corrections each on outer group ``g``, two on every codeword of
                             the group, for ``g`` = 0 to 6, and codewords 252 to 255 in the
                             same way on group 7. That is 16 per group and 128 in all
   flip_engine_tail          Inner half 3 ends with 20 flips on one class, its budget. The
                             last result (codewords 252 to 255) carries 8 of them, the
                             round budget, and rounds 6 and 5 carry 8 and 4
   early_stop_relock         Block 6 enters its lane at admission and stops clean at its
                             outer half 3, which accepts 16 Chien decodes, in the slot in
                             which block 7 is admitted. The last Chien round puts 12
                             crossings on one inner group. A relock falls into the next
                             slot, so block 7 must be cut after its first inner half, which
                             corrects two errors in each of 20 inner codewords
   miscorrect_restore        Even blocks hold 20 of the 23 bits of a shifted inner generator
                             in one inner codeword. Inner half 1 decodes it to the other
                             three, and the outer halves restore them. Odd blocks hold two
                             errors in each of 24 inner codewords
   flip_round_macro          Every inner half accepts one issue group of round 6 (200 to 223)
                             and one of round 7 (232 to 255, codewords 248 to 251 in inner
                             half 5), each with 8 flips on the class of one macro, which is
                             the round budget. Every outer half accepts two Chien decodes of
                             its last round with 8 flips on the same macro
   group_burst_runs          Inner half 1 accepts codewords 224 to 255 with three errors
                             each, the 12 of codewords ``224 + 4g`` to ``227 + 4g`` on outer
                             group ``g``, in eight consecutive result cycles. Outer half 1
                             runs 16 Chien decodes, and the k-th of its last round carries
                             eight errors on inner group k
   worst_halves_lane         Both halves of every iteration at the worst case that the count
                             rules allow. Inner halves 1 and 2 end with three-error decodes
                             of 232 to 235 and 236 to 239, inner halves 3 to 6 with
                             four-error decodes of 240 to 255, four a half, and each inner
                             half puts 16 crossings on outer group 7. Every outer half runs
                             16 Chien jobs and accepts two of its last round, 12 crossings
                             on inner group 0
   flip_engine_flood         Every half of both lanes on the seven macros of flip engine 0.
                             Inner halves aim at 20 flips on every macro, and every outer
                             half puts 13 on each macro of pick slot 0 with seven Chien
                             decodes of eight errors
   flip_engine_gaps          The load of flip_engine_flood with OTU4-rate gaps
   flip_engine_relock        The load of flip_engine_flood on even blocks and nine errors
                             on one crossing in odd blocks, with OTU4-rate gaps. A moved
                             multiframe at block 8 cuts the blocks in both lanes, and lost
                             signal with a bit slip in block 12 relocks the frame at a new
                             offset
   flip_tail_read_first      Even blocks run six iterations with the load of
                             flip_engine_flood on the engine of the next block's first word.
                             Odd blocks run one iteration. Their inner half puts 20 flips
                             on every macro of that engine. Their outer half, the last,
                             first puts 5 flips on each other macro of the engine with
                             closed-form decodes, then corrects block words 0 to 10 in its
                             first Chien round, and its last round puts the round budget of
                             8 flips on the macro of word 0, while the even block before
                             runs its inner half 5 in the other lane
   flip_inner_store_short    Block 2 with the load of flip_engine_flood, and block 3 with
                             one inner half of 20 flips on every macro of the same engine.
                             The shortest stream found that overflows the inner flip store
   flip_outer_store_short    Block 2 with the Chien loads of flip_engine_flood alone, on the
                             engine of block 3's first word, and block 3 as an odd block of
                             flip_tail_read_first. The shortest stream found that overflows
                             the outer flip store
   flip_cluster_inner        The loads of flip_engine_flood with the inner loads of every
                             round placed in macro order. The loads of one macro take
                             consecutive codewords, then those of the next macro, and odd
                             rounds take the macros in reverse order
   flip_cluster_both         flip_cluster_inner with every Chien load of an outer half on one
                             macro of pick slot 0. The eight loads of a half carry 8, 8, 8, 8,
                             5, 5, 5 and 5 errors on the macros A, B, C, D, D, C, B and A
   flip_port_share           Even blocks run six iterations with the inner loads of
                             flip_cluster_inner and no Chien load. Odd blocks run one
                             iteration. Their outer half, the last, puts 248 flips on the
                             macros of engines 1 to 7, the class budget on as many macros as
                             the bits allow, with its first Chien round on block words 0 to
                             10, while the even block before runs its inner half 5
   flip_port_share_gaps      The load of flip_port_share with OTU4-rate gaps
   flip_share_short          The odd block of flip_port_share alone, as block 3, with two
                             Chien rounds instead of four (184 flips). The smallest load of
                             that block found to overflow the outer flip store with the
                             scenario's seed, where one Chien round (152 flips) or the Chien
                             decodes alone (128) do not. Another draw of 152 flips does
   flip_share_light          flip_port_share with odd blocks of 104 flips, which fit the
                             outer flip store: closed-form decodes of outer codewords 16 to
                             39 and one Chien round on block words 0 to 10
   ========================  ================================================================

The flip engine scenarios were written for eight flip engines shared by the
macros ``m`` with ``m mod 8 = e``, each with two pick slots. Flip engine ``e``
in their descriptions names that set of macros and pick slot 0 the macros
``8j + e`` with ``j`` even. zf_bufctl now has one engine per macro, and the
loads and checks of the scenarios are unchanged. The two shortest streams
overflowed the flip stores with the shared engines and pass with the engines
per macro.

All 52 macro classes cannot reach their flip budget in one half. The
correction cap holds an inner half to 512 flips, 16 classes at 32, and an
outer half corrects at most 272 bits (16 Chien decodes of 8 and 48
closed-form decodes of 3), 22 classes at 12.

The scenarios from ``wait_solver_read`` on keep their loads for several
halves with two kinds of codeword. A sink is an outer codeword with nine or
more errors for the whole run, and a pinned inner codeword has nine errors on
its crossing with a sink, so neither ever decodes and the block runs all six
iterations. A load whose errors sit on pinned codewords or on sinks is
corrected only by the halves of one code, and decodes deferred by a budget
take its place half by half. Note that a sink is also a Chien job, because
its locator is random and of degree 8, and the search fails. The patterns
place the sinks so that they take the early jobs of a half and leave the last
round to the loads. Apart from the relock scenarios, these patterns put no
error on the FAS and MFAS bytes.

The relock scenarios give frames 2b to 2b+2 the MFAS value of the frame after
them. The multiframe count is reloaded at the third frame with a new low bit,
which flags a relock on word 0 of block b+1 without an out-of-frame period,
so the relock falls exactly into the first slot after the admission of
block b. The count is reloaded back three frames later, which flags a second
relock that cuts the one block admitted in between after its first half.

A pinned inner codeword has nine errors, but about one syndrome in 27 of
that weight still decodes to four wrong bits. The patterns from
``wait_group0_read`` on therefore redraw each pin until the channel script's
own inner decoder accepts it in no state of the run, with the outer halves
taking its other errors away by outer codeword index. The codewords of
``early_stop_relock`` that carry the Chien loads are drawn in the same way.
The patterns of ``wait_solver_read`` to ``flip_queue_hold`` are not redrawn.
In ``wait_solver_read`` the model decodes some of the pins from iteration 3
on, so some inner halves accept fewer than four of codewords 240 to 255. In
``group_fifo_bursts`` every outer codeword is a sink with its own pinned
inner codeword. In ``flip_engine_tail`` every outer codeword that is hit
holds 9 to 16 errors, all from four-error inner decodes, so the outer halves
of iterations 1 and 2 leave it and inner half 3 clears it.

The Chien jobs of an outer half are taken by index, and block row 0 holds
outer codewords 0 to 7 only, so no last Chien round can correct a bit of
block words 0 to 10. In ``wait_last_iterations`` those corrections therefore
come from the first Chien round of the block's last half.

In ``flip_round_macro`` and ``worst_halves_lane`` the round budgets of the
flip rule keep each inner load to its own half. The issue group that a half
accepts fills the round budget of its class, and every codeword of the next
group has a flip on that class, so the whole group is deferred to the next
half. Their sinks are the twelve outer codewords of groups 3 and 7 below 48,
which take the first 12 Chien jobs of every outer half, and the last Chien
round takes four of 14 candidates at outer codewords 50 to 63. Each candidate
has six errors in one inner group (group 0 in ``worst_halves_lane``), whose
budget of 12 accepts two of them a half. The class of ``flip_round_macro``
moves by 24 from block to block, so that every block loads the same macro,
and its candidates sit in the first of inner groups 0, 1, 3, 4 and 5 that
has room for 8 errors of the class in each pair that a half accepts. A
block whose class lacks the bits would take another class, which does not
happen with the scenario's seed.
``group_burst_runs`` places the errors of each Chien decode four to an inner
codeword, which the limit of iteration 1 refuses, so the block is clean after
its first outer half.

The scenarios from ``flip_engine_flood`` on load the macros of one flip
engine, and the class that a macro holds moves from block to block. Stream
word ``s`` is stored as aligned word ``s + 1`` at the testbench's bit offset,
so the class of macro ``m`` in stream block ``b`` is
``(m - 5 (816 b + 1)) mod 52``. The channel script takes that mapping, and
the testbench takes the mapping from the model's first word of each block,
which assumes that the store pointer counts aligned words from zero after
reset. The sinks are outer codewords 48 to 63, two in every outer group, and
three inner codewords of every inner group are pinned. An inner load is an
inner codeword with three errors (iterations 1 and 2) or four (iterations 3
to 6), all on one class of the engine, on sink bits or on the codeword's own
parity bits, which cross no group. The loads of each class are spread over
the eight rounds, so that the half and round budgets defer the rest of each
class to the next inner half. A Chien load has eight errors on pinned bits,
two on each macro of pick slot 0, or one on each with four on the other
macros, so the class budget of 13 takes seven of them a half in index order.
Their crossings are spread so that no inner group reaches its budget.
Inner halves come to between 90 and 140 flips on the engine, 125 on average,
because the group budgets and the leftovers of earlier halves defer some
loads. In ``flip_tail_read_first`` the odd blocks have sinks at outer
codewords 4 to 11, so that their Chien jobs run in the order of the loads,
and the testbench writes the iteration count in the middle of every block.

The even blocks of ``flip_tail_read_first`` and the blocks of
``flip_cluster_inner`` and ``flip_cluster_both`` carry paced inner loads
instead. A half flips at most 8 bits of a class in one round, which is two
decodes of three or four errors, so the loads of one class in one round
leave two a half. A class has four three-error decodes in each of three
rounds and eight four-error decodes in each of two others. Iterations 1 and
2 then take 18 flips of the class each, and iterations 3 to 6 take 16 each.
In ``flip_cluster_both`` the classes of pick slot 1 have two early rounds,
and two of them one late round. The last inner half thus keeps the load of
the others. With the loads of ``flip_engine_flood`` the earlier halves took
up to 20 flips a class and left the last inner half 53 to 84 flips on the
engine in these three scenarios. The loaded set of blocks 4, 8 and 12 of
``flip_tail_read_first`` has six macros, and the clustered placement left 8
to 28 loads of a block without a codeword (``flip_cluster_both`` has 208
free codewords for 220 loads). The paced loads need 196 codewords a block,
and 168 in ``flip_cluster_both``, where up to three loads of a block find no
codeword with room for them.

``flip_engine_tail`` was written for 16 flips of one class in its last
result, which the round budget makes unreachable. Codewords 252 to 255 lie
in inner round 7 (224 to 255), and a round flips at most
``FLIP_ROUND_IN`` = 8 bits of a class, so the last result carries at most 8
flips of its class. The class budget of 20 then takes at least three rounds,
and the highest tail that the rules allow is 8 flips in the last result
after 8 in round 6 (two each in codewords 220 to 223) and 4 in round 5 (one
each in 188 to 191). The pattern is drawn at that load, with four errors in
each of the 20 codewords as before. Beside the block record, the testbench
requires 20 flips, the class budget, on one class in inner half 3.

The scenarios from ``flip_cluster_inner`` on aim at the order in which the
flip stores release their flips, rather than at their size alone. The stores
keep eight banks in decode order, each bank offers its oldest flip on one
port, and the ports of one cycle name distinct macros. When the decodes of a
half put their flips on one macro after another, the heads of all eight banks
can name the same macro, and only one flip a cycle can leave, at the landing
rate of that macro. The clustered inner loads do this in every inner half of
both lanes and of consecutive blocks, and ``flip_cluster_both`` does the
same with the Chien rounds of the outer halves. The inner loads are placed
greedily, each on the next codeword with room for it. A load that finds none
is left out, which the channel script reports, except that a paced load
takes the first free codeword of its round with room for it.
``flip_cluster_both`` has six pinned inner codewords a group, so that an
outer codeword holds eight pinned bits of one class.

The outer front goes first on a port. In ``flip_port_share`` the last outer
half of an odd block keeps the ports busy with flips for other engines while
the inner half of the even block in the other lane waits behind them, and
the odd block's first words are read soon after that half. Its flips take the
class with the most flips that still has room, so they are held by few
macros. An odd block of ``flip_port_share`` and ``flip_port_share_gaps`` is
drawn again until at least 16 classes reach the class budget, which its
check requires. The closed-form decodes use outer parity bits only, which
cross no codeword, so the group budgets are left to the Chien decodes.
``flip_share_light`` keeps the outer half within the 128 positions of the
outer flip store, so that a failure there comes from the sharing of the
ports and not from the size of the store.

With the flip path as built, ``flip_share_short`` shows that the outer flip
store overflows from one outer half of 184 flips with no other load, so the
port sharing scenarios fail on the size of the store before the sharing of
the ports matters. ``flip_share_light`` passes in both simulators, and
``a_no_pending_at_read`` fired in none of these runs.

The largest loads that a half of each pattern reaches are given in the next
table, from the model's block decoder run on every errored block of the
pattern alone with the scenario's seed. The tool is
``dv/model/tools/zf_half_loads.cpp``, which has no make target and is built
with ``g++ -O2 -std=c++17 -Idv/model`` together with ``zf_code.cpp``,
``zf_map.cpp`` and ``zf_block.cpp`` of the model. The relock scenarios,
``early_stop_relock`` among them, are left out, because a relock cuts their
blocks.

.. table:: Largest loads of a half

   ======================  ======  ==========  ==============  ==============
   Scenario                Halves  Chien jobs  Group load      Class load
                                               (inner, outer)  (inner, outer)
   ======================  ======  ==========  ==============  ==============
   Limit                   12      16          16, 12          20, 13
   wait_solver_read        12      16          16, 12          4, 5
   wait_worst_halves       12      16          16, 12          5, 6
   retire_class_burst      12      14          6, 12           20, 13
   outer_drain_meet        12      16          5, 12           3, 4
   chien_inner_group0      4       16          12, 12          4, 5
   flip_budget_macro       12      14          7, 12           20, 13
   flip_queue_hold         12      16          16, 12          20, 12
   wait_group0_read        12      16          16, 12          3, 4
   wait_last_iterations    12      16          16, 12          3, 4
   group_fifo_bursts       12      16          16, 0           7, 0
   flip_engine_tail        5       8           11, 0           20, 0
   miscorrect_restore      4       0           13, 12          5, 3
   flip_round_macro        12      16          12, 12          16, 9
   group_burst_runs        2       16          12, 12          6, 6
   worst_halves_lane       12      16          16, 12          9, 4
   flip_engine_flood       12      16          16, 12          20, 13
   flip_engine_gaps        12      16          16, 12          20, 13
   flip_engine_relock      12      16          16, 12          20, 13
   flip_tail_read_first    12, 2   16          16, 12          20, 13
   flip_inner_store_short  12      16          16, 11          20, 13
   flip_outer_store_short  12, 2   16          15, 12          20, 13
   ======================  ======  ==========  ==============  ==============

The scenarios from ``flip_cluster_inner`` on were not run through the tool
and are not in the table. Their loads are checked in the testbench from the
model's records, as given further below.

At the end of each of these scenarios the testbench reads the model's block
records and fails the run if the case was not reached. Every errored block
must run all twelve halves in ``wait_solver_read``, ``wait_worst_halves``,
``retire_class_burst``, ``outer_drain_meet`` and ``flip_budget_macro``. In
``relock_lane_entry`` block 6 must be cut after one half, and in
``relock_drop_wait`` block 7 must be cut without a half.

The patterns from ``wait_group0_read`` on fix the record of every block
exactly, and the testbench requires the values of the next table. They were
read from ``dv/model/tools/zf_half_trace.cpp``, which is built like the tool
above and prints the accepted decodes of every half in decode order.

.. table:: Block records required

   ====================  ===============  ===========  ======  =====================
   Scenario              Blocks           Stop         Halves  Payload flips
   ====================  ===============  ===========  ======  =====================
   wait_group0_read      2 to 13          Iterations   12      208
   wait_last_iterations  2 to 13          Iterations   12      208
   group_fifo_bursts     2 to 13          Iterations   12      128
   flip_engine_tail      2 to 13          Clean        5       80
   early_stop_relock     6                Clean        6       192
   early_stop_relock     7                Cut          1       At least 1
   miscorrect_restore    Even, 2 to 12    Clean        4       26
   miscorrect_restore    Odd, 3 to 13     Clean        1       48
   flip_round_macro      2 to 13          Iterations   12      240
   group_burst_runs      2 to 13          Clean        2       176
   worst_halves_lane     2 to 13          Iterations   12      248
   ====================  ===============  ===========  ======  =====================

In ``miscorrect_restore`` the testbench also checks that the Hamming check
leaves out exactly the even blocks, for their repeated flips, and that the
output of each of them differs from its input in 6 bits fewer than its flips
(three bits flipped twice). The counters are compared with the model as in
every scenario.

The flip engine scenarios check the model's flips of every half on the
macros of the loaded engine, which the model keeps per class and half. The
testbench prints them by macro once a slot, for every half that the model
has run since, so that a run that an assertion stops still shows the loads
of the halves before it. At the end of the run it requires the values of
the next table. A block of ``flip_engine_relock``
that a relock cuts is checked for the halves that it ran, and blocks 7 and
8, whose frames carry the moved MFAS bytes as errors, are left out.

.. table:: Engine loads required

   ======================  =============================  ==========================================
   Scenario                Blocks                         Loads
   ======================  =============================  ==========================================
   flip_engine_flood,      Every errored block, 12        Every inner half at least 85 flips on the
   flip_engine_gaps,       halves each                    engine's macros, every outer half exactly
   stress_flip_engine                                     13 on each macro of pick slot 0
   flip_engine_relock      Even blocks 2 to 10 but 8. At  As above for every half that ran
                           least one block cut and half
                           of the blocks with 12 halves
   flip_tail_read_first    Even, 12 halves                As above, on the engine of the next
                                                          block's first word
   flip_tail_read_first    Odd, 2 halves                  Inner half 20 on every macro of the engine
                                                          of the block's first word, outer half 8 on
                                                          the macro of word 0
   flip_inner_store_short  Block 2, 12 halves             As flip_engine_flood
   flip_inner_store_short  Block 3, 12 halves             Inner half 1 20 on every macro of the
                                                          engine
   flip_outer_store_short  Block 2, 12 halves             Outer halves as flip_engine_flood
   flip_outer_store_short  Block 3, 2 halves              As the odd blocks of flip_tail_read_first
   flip_cluster_inner,     Every errored block, 12        As flip_engine_flood
   flip_cluster_both       halves each
   flip_port_share,        Even, 12 halves                Inner halves as flip_engine_flood, outer
   flip_port_share_gaps,                                  halves not checked
   flip_share_light
   flip_port_share,        Odd, 2 halves                  No inner flip, at least 240 outer flips,
   flip_port_share_gaps                                   none on engine 0, and at least 16 macros
                                                          at 13
   flip_share_short        Block 3, 2 halves              No inner flip, at least 184 outer flips,
                                                          none on engine 0, and at least 10 macros
                                                          at 13
   flip_share_light        Odd, 2 halves                  No inner flip, at least 100 outer flips,
                                                          none on engine 0, and at least 5 macros
                                                          at 13
   ======================  =============================  ==========================================

The testbench prints, with the engine loads of every half, its flips on all
52 macros, and for the odd blocks of the port sharing scenarios the flips of
the outer half on every macro that has one. A shorter stream of the
scenarios from ``flip_cluster_inner`` on runs with ``+blocks=N`` and the
channel script's ``--blocks N``.

In ``counter_distance`` the testbench writes SNAPSHOT after the first output
word of every errored block and reads CORR_ONES and CORR_ZEROS. The interface
places a block's counts before its first output word and gives no earlier
bound, so the errored blocks are three blocks apart. The next one has not
arrived when the snapshot is taken, and the two error-free blocks between
them have no flips. Both counts must equal the model's and the distance
between the block's received payload, after descrambling, and its output
payload. A bit received as one and delivered as zero counts as a corrected
one, and a bit received as zero and delivered as one as a corrected zero.
No bit is exempt. A payload bit that one decode miscorrects and a later
decode restores is counted in both counters (specification, section 11),
and a bit flipped ``k`` times adds ``k / 2``, rounded down, to each counter
beyond the distance. The testbench prints each block's counts, its distance
and the model's number of payload bits flipped more than once. It fails the
run separately when the two counters exceed the distance by different
counts, or by another count than the model's flips give. At least 8 errored
blocks must be decoded. The scenario is a known failure, because every
errored block with the seed of ``dv/tests/tests.txt`` has payload bits that
are flipped twice.

The testbench drives and observes zf_top at its ports only. The half bounds
(specification 8.3), the landing of every flip before its word is read and
the flip margin (specification 9.2) are checked by the assertions of zf_sched
and zf_bufctl, and an overflow of a flip store by ``a_no_overwrite`` of
zf_xupd, which end the run when they fire. The testbench measures no
cycle count of a half and no flip margin itself. It reads one value inside
the design: zf_sched keeps, in simulation only, the most cycles by which a
lane step (retire, enter, advance) came after the slot boundary that it
belongs to. At the end of every run, and before it stops on mismatches, the
testbench prints the larger of the two lanes' values as "latest lane step
after its boundary".

The scenarios of the line side, the transmit path and the registers are
``tx_loopback_clean``, ``tx_loopback_gaps`` (OTU4-rate gaps), ``offsets``,
``bit_slip``, ``los_relock``, ``lof_mid_block``, ``decode_off``,
``plain_line`` and ``apb_first_cycle``. In ``plain_line`` the scrambler, the
descrambler, the FEC area and decoding are switched off before the first word,
so the line carries the client rows unscrambled with a zero FEC area.

3. Reset cases
==============

Each reset case runs traffic, asserts reset at the point that the next table
gives, and releases it so that the DUT takes a line word, a client word with
its start of frame and the setup phase of an APB read in its first cycle out
of reset. The read must return the reset value of CTRL, a read of INT_ERROR
after it must return zero, and the traffic after
the reset is compared with a restarted model.

.. table:: Reset cases

   ==================  =============================================================
   Scenario            Reset asserted
   ==================  =============================================================
   reset_mid_traffic   At line word 2,759, in the fourth block, with no errors
   reset_mid_decode    60 words into the first inner half of the first errored
                       block, while its flips are queued (same_cycle_outer pattern)
   reset_mid_apb       In the access phase of a CTRL write, 400 words after the
                       first errored block. The write must end with an error and
                       leave CTRL unchanged.
   reset_mid_tx        At client word 2,948, in the middle of a transmit block. A
                       start of frame on client word 1,000, which starts no frame,
                       must be ignored and set TX_SOF_ERR.
   apb_first_cycle     Register checks from the first cycle after reset, a write
                       while reset is asserted, and a write in the first cycle
                       after a reset under traffic
   reset_edge_read     Reads and writes whose setup phase is the last cycle of
                       resets of 1 to 32 cycles, with the line stopped and under
                       traffic
   reset_pulse_decode  For exactly one cycle, six times, 3,000 to 5,400 line words
                       after the reset before, while blocks at the operating point
                       are in decode. A STATUS read is set up in the first cycle
                       after each reset.
   ==================  =============================================================

In ``reset_edge_read`` every readable register (ID, CTRL, LOF_TIME, STATUS,
IRQ_STATUS, IRQ_ENABLE, INT_ERROR and counter 0) is read with its setup phase
in the last cycle of a reset and its access phase in the first cycle after
it. The read must end without an error and return the register's reset
value. Before every reset, CTRL, LOF_TIME and IRQ_ENABLE are written away
from their reset values. With the line stopped, each register is read after
resets of 1, 2, 3, 4, 6, 11 and 32 cycles. Under traffic, each register is
read once after 6 blocks at the operating point with a misplaced client start
of frame and a counter snapshot, so that STATUS, IRQ_STATUS and counter 0
also hold other values than their reset values, with resets of 1, 2, 3 and 7
cycles in turn. Writes of CTRL, LOF_TIME, IRQ_ENABLE and SNAPSHOT in the same
place must be taken, and a write of ID refused, as anywhere else. The last
reset leaves the line running, and three blocks are then compared with the
model.

In ``reset_pulse_decode`` the line runs at full rate with independent bit
errors at the raw rate of the operating point on every line bit, and CTRL
keeps its reset value. Reset is asserted for one cycle once 3,000, 4,921,
3,483, 5,400, 3,962 and 4,443 line words have been accepted since the reset
before. The interface gives the reset no least length, so a single cycle is
legal. The line and client words go on in every cycle, the reset cycle
included, and the output words of the reset cycle are compared with the model
before it restarts. Each run after a reset takes the error pattern from where
the run before it stopped, at the next bit offset (37 first, then 211, 5,
160, 298, 91 and 319). Before each reset STATUS must show the receive path in
frame with the multiframe locked, as the model does, and INT_ERROR must be
zero. STATUS, CTRL, IRQ_STATUS, INT_ERROR and every counter snapshot are then
read in turn, the first with its setup phase in the first cycle after the
reset, and must return their reset values. A snapshot must then give the
model's counters. The testbench prints the blocks that the model holds in
decode at each reset, with the halves that each has run. Every reset must
meet a block in decode, and at least two must meet one in an outer half (an
odd count of halves run). After the last reset the line runs for seven
blocks, and the run ends with the usual drain and final comparison.

4. Cover groups
===============

The cover groups of the top-level testbench sample the model's record of every
block, the model's counters and the interrupt causes at the end of every run,
every completed APB transfer and every reset edge. They are listed in the
next table.

.. table:: Cover groups

   ============  =====================================================================
   Group         Cover points
   ============  =====================================================================
   cg_block      Stop reason (not admitted, clean at admission, clean, iterations,
                 cut), halves run (1, 2, 3 to 4, 5 to 11, 12), flips (none, 1 to 64,
                 65 to 511, 512 or more), a repeated flip
   cg_outcome    Chien budget exhausted, flip budget exhausted, relock cut, a block
                 passed undecoded, uncorrectable codewords, corrections after
                 iteration 2
   cg_irq        OOF, LOF, relock, transmit start-of-frame error, uncorrectable
   cg_apb        Register (every register, INT_ERROR included, and an unmapped
                 address) crossed with read or write, error response, a transfer
                 that ends in reset, a setup phase in the first cycle after reset
   cg_reset      Line word, client word and APB transfer at the edge where reset is
                 asserted and at the first edge after it
   cg_traffic    Bit offset (0, 1 to 159, 160 to 318, 319), OTU4-rate gaps, loopback,
                 bit slips, loss of signal
   ============  =====================================================================

The internal error causes have no cover point at the top level, because
legal traffic never sets them and a set cause fails the run. The unit
testbenches of zf_xupd and zf_bufctl set each cause from the unit's inputs,
and their runs count the lines and branches of the detection logic.

5. Coverage
===========

Every Verilator test build, unit and top level, counts lines, branches and
cover group bins, and every run writes its counts beside its result. ``make
coverage`` runs the Verilator tests, merges their counts and reports the line
and branch figures of the RTL in ``rtl/`` per synthesis unit of
``syn/units.txt``, against a goal of 90% of lines and of branches. A point
counts for the unit whose instance holds it, so the unit tests and the top
level add up, and a line or branch reached in any instance or run is covered.
Branches are the arms of ``if``, ``else`` and ``case`` statements and of the
conditional operator. Lines are the source lines that Verilator gives a
coverage point. A failed run leaves no counts, so its points are not
covered. The report is ``build/coverage/report.txt``, with the annotated
sources in ``build/coverage/annotated`` and an lcov file beside them. The
target fails when a unit or the whole RTL is below the goal in lines or in
branches, when a bin of ``dv/coverage/plan_bins.txt`` is missing or not hit
or a bin of the counts is not in that list, when a unit has no points, or
when the counts cannot be read. The report then lists each failure and ends
with ``FAIL coverage``, and it ends with ``PASS coverage`` otherwise.
``make ci`` runs the report on the counts of its own Verilator runs, and its
coverage result passes only on that closing line.

No line or branch is excluded.

6. Stress runs
==============

The stress scenarios run at full rate with every assertion on and are
compared with the model bit for bit, as every scenario is. They are listed in
the next table.

.. table:: Stress scenarios

   ==================  ==========================================================
   Scenario            Load
   ==================  ==========================================================
   stress_random       Random words in place of every errored block, with the FAS
                       and MFAS bytes kept, so every codeword is dirty in every
                       half and the frame is held
   stress_awgn_5e3     Independent bit errors at a raw rate of 5 x 10^-3 on the
                       whole stream
   stress_awgn_1e2     Independent bit errors at a raw rate of 10^-2 on the whole
                       stream
   stress_worst        The load of ``worst_halves_lane`` on every block, so both
                       halves of each lane are at their worst case in all six
                       iterations of consecutive blocks
   stress_flip_engine  The load of ``flip_engine_flood`` on every block, so every
                       half of both lanes loads the macros of flip engine 0
   ==================  ==========================================================

In ``make test`` each stress scenario runs 8 errored blocks. ``make stress``
runs the same scenarios over ``STRESS_BLOCKS`` = 24 errored blocks in both
simulators, with their channel files in ``build/stress/24``, and lists the
latest lane step of every run before its summary. The other flip engine
scenarios run 12 errored blocks in ``make test`` only, and
``stress_flip_engine`` is their sustained form. Every errored block must
run all twelve halves in ``stress_random`` and in both error-rate runs.
``stress_worst`` requires the block record of ``worst_halves_lane`` for every
block, and ``stress_flip_engine`` the engine loads of ``flip_engine_flood``.
The Hamming check is off in ``stress_random``, because the testbench finds
the frame of an output word by comparing its payload with the sent frames,
and the random words match none of them.

The run times of the new scenarios are given in the next table, measured one
run at a time on a loaded machine shared with other jobs. The flip engine
rows are the times of their make targets, channel script included, and a
run marked fails stops at its first mismatches. The times marked
fails were taken on the RTL before the lane rework, where those runs stopped
at their first mismatch. They pass with the rework, and their full times
were not measured. The rows of ``flip_tail_read_first``, the cluster and the
port sharing scenarios were taken before their patterns were redrawn, when
they failed their load checks. Their runs with the present patterns were not
timed.

.. table:: Run times

   ======================  ======  ================  =============
   Scenario                Blocks  Event-driven (s)  Verilator (s)
   ======================  ======  ================  =============
   flip_round_macro        12      44                23
   group_burst_runs        12      43                42
   worst_halves_lane       12      28, fails         14, fails
   stress_random           8       56                52
   stress_awgn_5e3         8       34                42
   stress_awgn_1e2         8       51                29
   stress_worst            8       34, fails         10, fails
   stress_random           24      40                35
   stress_awgn_5e3         24      72                40
   stress_awgn_1e2         24      62                34
   stress_worst            24      19, fails         7, fails
   flip_engine_flood       12      14, fails         17, fails
   flip_engine_gaps        12      12, fails         19, fails
   flip_engine_relock      12      31                28
   flip_tail_read_first    12      18, fails         11, fails
   stress_flip_engine      8       18, fails         14, fails
   stress_flip_engine      24      21, fails         75, fails
   flip_inner_store_short  2       15, fails         6, fails
   flip_outer_store_short  2       25, fails         5, fails
   flip_cluster_inner      12      39, fails         11, fails
   flip_cluster_both       12      43, fails         6, fails
   flip_port_share         12      35, fails         7, fails
   flip_port_share_gaps    12      16, fails         6, fails
   flip_share_short        2       14, fails         4, fails
   flip_share_light        12      18                27
   ======================  ======  ================  =============

The latest lane step of each run is given in the zf_sched microarchitecture,
section 9.

7. Netlist runs
===============

The full-size netlist that ``make synth`` writes for zf_top, with every unit
kept in place, runs in the top-level testbench in the event-driven simulator.
The cells are the functional models of the ASAP7 library with timing off, and
no start state is given, so every flop and every macro word starts at x. The
macros use ``dv/gate/fakeram_256x64.sv``, which reads the addressed word in
every enabled cycle and drives x on its output in every other cycle. An
unknown enable, write enable or address sets every word and the output to x.
It differs from the platform's model only in the write, which that model ORs
into the old word. The testbench observes zf_top at its ports only, so it
takes the netlist unchanged. The simulator's options are given in section 4
of the tools README.

A checker bound into the testbench (``dv/gate/zf_gate_xcheck.sv``) fails the
run at any rising edge from the first one after the end of the first reset
where one of the following is unknown:

- o_rx_valid, o_rx_sof, o_rx_in_frame, o_line_tx_valid, o_irq, o_pready or
  o_pslverr,
- a bit of o_rx_data or o_line_tx_data while its valid is asserted,
- a bit of o_prdata in a read that completes without an error.

The checks stay on through later resets. The checker also fails the run when
it has seen no output word, no line word or no register read. With
``+status_reads`` the testbench reads STATUS, IRQ_STATUS and INT_ERROR while
the line runs, three reads after every 37 idle cycles.

Both runs are listed in the next table. Each rebuilds the netlist when a
source of zf_top, the constraints or the synthesis script changes, and writes
PASS only when the testbench ends with its pass line and no error or failed
assertion.

.. table:: Netlist runs

   ===========  ============================  =================================  ======
   Target       Scenario                      Checked                            Result
   ===========  ============================  =================================  ======
   gate         ``awgn``, 12 errored blocks   15,640 output words, 17,476 line   PASS
                at the operating point, full  words, both latencies and every
                rate                          counter against the model, and
                                              the known outputs over 18,766
                                              cycles
   xstart       ``apb_first_cycle`` with      Register checks from the first     PASS
                ``+status_reads``             cycle after reset, three clean
                                              blocks with 357 register reads,
                                              a reset in mid-traffic and a
                                              write in the first cycle after
                                              it, against the model, and the
                                              known outputs over 12,363 cycles
   ===========  ============================  =================================  ======

The x-start check is part of ``make ci`` (``build/test/results/xstart.res``).
``make gate`` is not, and writes ``build/gate/gate.awgn.res``. Both runs of
the table used the full-size netlist of commit db25c58 (889,957 cells).

The variables ``GATE_TEST`` and ``XSTART_TEST`` choose other scenarios. Every
other top-level scenario was also run once on the netlist of commit 676b67c,
whose RTL differs only in the read data register of zf_regs, with ``make
gate GATE_TEST=<scenario>``. All passed but ``flip_engine_tail``, which
failed only its case check, with every output word and counter matching the
model. That run used the pattern of ``flip_engine_tail`` before its redraw,
on which the RTL failed the same check.
