..
   ==========================================================================
   model.rst
   Reference model of the FEC subsystem
   ==========================================================================

###############################
Zapalerin-FEC reference model
###############################

1. Design
=========

The reference model is a C++17 library that implements the functional
specification at the transaction level. It is written from the specification
alone and shares no code with the RTL. The testbench calls it through DPI-C,
and it runs standalone for error-rate runs and for its own tests. It builds
with ``g++ -O2 -std=c++17`` and needs no other library.

The model works in word time. Every receive or transmit call carries one
320-bit word, and every rule that the specification states in words (slots,
the relock cut, the receive and transmit delays) is applied at the word that
triggers it. A decode half executes at once at the end of its slot, which
gives the result that the specification defines, because a half reads only
the syndromes of its start.

Admission is decided from slots alone, as specification 8.2 states. A block
is admitted at the last word of a slot, the admission slot, and its lane is
the one that has the inner unit in the next slot. That lane is free if it
has held no block since before the admission slot, if its block stopped at a
half due before the admission slot, or if its block ran its last half in the
admission slot. A block that stopped clean at a non-final half due in
the admission slot keeps the lane busy for this admission, so the new block
waits one slot and enters the other lane, and the lane is free again from the
next admission on. The slot grid also runs on through that admission when no
other block is in flight. The model evaluates every half at its slot end, so
this rule gives the same lane whether the half would end early or late in
its slot.

A block that waits enters the other lane at the end of the slot after its
admission slot, once that lane's half of the slot has been evaluated. The
lane is then empty in every stream with blocks six slots apart, because its
block runs its last half in that slot or has stopped before, also when it
stopped clean at its half of the admission slot. The model reports any other
case as a fault instead of refusing the block.

The next table lists the sources in ``dv/model``.

.. table:: Model sources

   ========================  ====================================================
   File                      Content
   ========================  ====================================================
   ``zf_code``               Fields, generator polynomials, encoders,
                             syndromes, Berlekamp-Massey and root search
   ``zf_map``                Frame constants, bit map both ways, macro class
   ``zf_frame``              320-bit words, FAS, scrambler
   ``zf_block``              Halves of one block, the budgets, early stop,
                             Chien candidate rules for error-rate runs
   ``zf_rx``                 Aligner, receive delay, admission, lanes,
                             relock cut, counters
   ``zf_tx``                 Transmit framing, encoders and scrambler
   ``zf_model.h``            C interface, also the DPI-C functions
   ``zf_model_dpi.svh``      SystemVerilog import declarations
   ``tests/``                Model tests and a DPI-C loopback testbench
   ``tools/``                Error-rate run and codec command line
   ``check_galois.py``       Cross-check against the galois package
   ========================  ====================================================

2. Codecs
=========

Both generator polynomials are computed as products of minimal polynomials
and are compared with ``IN_GEN`` and ``OUT_GEN`` of ``zf_pkg`` by the model
tests. A codeword is decoded with the textbook Berlekamp-Massey algorithm,
with inversion, on ``S_1`` to ``S_2t``. Its locator is normalized
(``L_0 = 1``). The roots are found by evaluating ``L(a^-d)`` for every degree
``d`` below the shortened length, and the decode is accepted under the rules
of the specification. A locator that does not divide ``x^(2^m) - x`` cannot
have as many distinct roots as its degree, so its search is skipped. A model
test shows that this shortcut never changes an outcome.

A clean codeword gives an accepted decode with no positions. A rejected
decode reports no positions.

3. C interface
==============

All functions are ``extern "C"``. A SystemVerilog vector is passed as
``svBitVecVal`` (``uint32_t``) elements, least significant element first, so
bit 0 of element 0 is bit 0 of the vector. Packed syndromes follow
``in_syn_t`` and ``out_syn_t`` (element ``s`` holds ``S_(2s+1)``), and packed
positions hold element ``i`` at bits ``m*i`` upwards, ascending by degree.

The next table lists the functions.

.. table:: C interface

   ============================  =============================================================
   Function                      Result
   ============================  =============================================================
   ``zfm_inner_decode``          1 if accepted in the given iteration (four errors are refused
                                 up to iteration 2), positions and count
   ``zfm_outer_decode``          1 if accepted, positions, count and locator length ``l``
   ``zfm_inner_syndromes``       Syndromes of up to 4 error degrees
   ``zfm_outer_syndromes``       Syndromes of up to 8 error degrees
   ``zfm_inner_increment``       Adds the syndrome terms of one degree in place
   ``zfm_outer_increment``       Adds the syndrome terms of one degree in place
   ``zfm_map_inner``             Row, row bit, crossing outer codeword and degree; 0 for inner
                                 parity
   ``zfm_map_outer``             Row, row bit, crossing inner codeword and degree; 0 for outer
                                 parity
   ``zfm_macro_class``           Class, with block word, piece and piece bit
   ``zfm_rx_reset``              Receive chain to its reset state, counters cleared
   ``zfm_rx_config``             Settings for the words pushed after the call
   ``zfm_rx_push``               One line word
   ``zfm_rx_pop``                1 and output word ``k`` once word ``k + 2652`` was pushed,
                                 with FEC columns zero, ``sof`` and ``in_frame``
   ``zfm_rx_status``             IN_FRAME, OOF, LOF and MFAS_LOCK, also returned as STATUS[3:0]
   ``zfm_rx_snapshot``           Copies every live counter to its snapshot and clears it
   ``zfm_rx_counter``            Snapshot value of a counter (``CNT_*`` index)
   ``zfm_rx_blocks``             Number of block records
   ``zfm_rx_block_info``         One block record, 1 if it has stopped, 2 if it is still
                                 decoding, 0 for an index out of range
   ``zfm_rx_block_lane``         Lane of a block record, whether it waited, whether it waited
                                 for an early stop in its admission slot, and the Chien
                                 searches of its last half, with the same result
   ``zfm_rx_half_class_flips``   Flips of one macro class in one half of a block record, or
                                 -1 for a half that the block did not run
   ``zfm_tx_reset``              Transmit chain to its reset state
   ``zfm_tx_config``             Scrambler and FEC area enables
   ``zfm_tx_push``               One client word and its start-of-frame flag
   ``zfm_tx_pop``                1 and the next line word, if any
   ============================  =============================================================

A block record holds the admission, the stop reason, the number of halves
run, the number of payload flips, whether a payload bit was flipped twice, and
the index of the block's first aligned word. Parity flips are left out of
both, so for a block without a repeated flip the payload flips equal the
distance between input and output payload. The stop reasons are given in the
next table.

.. table:: Stop reasons

   =====  ===============================================  ==================
   Code   Meaning                                          Counter
   =====  ===============================================  ==================
   0      Not admitted                                     BLK_UNDECODED
   1      Clean at admission, not decoded                  BLK_CLEAN
   2      Clean at the end of a half                       BLK_DECODED
   3      Ran its iterations                               BLK_DECODED
   4      Cut by a relock, in a lane or in holding         BLK_CUT
   =====  ===============================================  ==================

Every block increments exactly one of the four block counters. The
uncorrectable counters are added when a block in a lane stops, including a
cut one. A block cut in the holding bank adds none, and so does a block that
stops clean. The inner count is that of the end of the block's last inner
half, because the last half of a block adds nothing to its inner syndromes.

4. Conventions
==============

The model follows the receive and transmit conventions of the functional
specification (section 13), which settle the points that the first draft left
open.

5. Use
======

The model's make include defines the targets in the next table. They build
into ``build/model``.

.. table:: Make targets

   ==================  ===========================================================
   Target              Action
   ==================  ===========================================================
   ``model-test``      Builds and runs the model tests, which end with
                       "N passed, N failed" and fail on any failure
   ``model-galois``    Compares generators and single-codeword decoding with the
                       galois package (``pip install galois numpy``)
   ``model-dpi``       Runs the DPI-C loopback testbench in Verilator
   ``ber``             Residual errors at ``MODEL_P`` over ``MODEL_BLOCKS``
                       blocks, failing when the target is missed, then at
                       ``MODEL_P_HIGH`` over ``MODEL_BLOCKS_HIGH`` blocks,
                       reported only (an empty ``MODEL_P_HIGH`` skips it)
   ``ber-sweep``       Reported points over ``MODEL_SWEEP`` (from:to:step in dB
                       of Eb/N0 per line bit)
   ==================  ===========================================================

The error-rate run draws Bernoulli errors at the raw bit error rate ``p`` on
all 261,120 bits of each block and decodes the error pattern alone, because
syndrome decoding depends on nothing else. The defaults are the operating
point of the functional specification (section 7.6), 3.83 x 10^-3, and
4.96 x 10^-3, each over 16,345 blocks (4.0 x 10^9 payload bits). Each block
uses its own random stream, so the result does not depend on the thread
count. Every block is decoded twice, once with all budgets and once with
none. For each half of a block the run also reports the largest crossing
load of one update group and the largest flip load of one macro class, as
maximum, 99.9th and 99th percentile over the halves that ran, and splits the
flip deferrals into cap, class and group deferrals.

The group budgets are read from ``GROUP_BUDGET_IN`` and ``GROUP_BUDGET_OUT``
of the package unless ``MODEL_GROUP_IN`` and ``MODEL_GROUP_OUT`` are given.
The Chien candidate rules of section 7.5 are turned on by the make variables
in the next table, which the receive chain and the DPI-C functions never use.

.. table:: Chien candidate rules of the error-rate run

   ========================  =======================  ==================================================
   Make variable             Option                   Rule
   ========================  =======================  ==================================================
   ``MODEL_OUTER_LIMIT``     ``--outer-limit I:D``    Outer locators of degree ``D`` to 8 are refused in
                                                      iterations 1 to ``I``
   ``MODEL_SKIP_UNCHANGED``  ``--skip-unchanged``     A failed outer codeword is no candidate until an
                                                      increment reaches it (value 1 turns it on)
   ``MODEL_SPLIT_TESTS``     ``--split-tests N``      Split test on up to ``N`` candidates a half after
                                                      the first Chien round
   (none)                    ``--split-first``        Split test on every candidate, unlimited
   ========================  =======================  ==================================================

``MODEL_BER_ARGS`` is passed last and changes the budgets (``--chien``,
``--flip-in``, ``--flip-out``, ``--cap-in``, ``--group-in``, ``--group-out``,
``--group`` for both group budgets, where 0 removes a budget).
``--iterations`` (up to 64) and ``--limited-iterations`` (the iterations in
which the inner code accepts at most three errors) change the decode for
surveys. ``--budgeted-only`` drops the decode without budgets, ``--no-loads``
the load tables and ``--first-block`` shifts the block numbers, so that a
single block of a seed can be decoded again. ``--analyse`` decodes every
block that the decoder without budgets leaves with errors once more and
reports what holds it (section 7.7). The decode without budgets uses none of
the candidate rules, so it is the same reference for every rule.

For the DPI-C build, the testbench compiles ``MODEL_DPI_SRCS`` together with
its SystemVerilog sources and includes ``zf_model_dpi.svh``.

6. Tests
========

The model tests are listed in the next table.

.. table:: Model tests

   ===========================  ================================================================
   Test                         Check
   ===========================  ================================================================
   generators                   Generators equal the package constants, ``a^1`` to ``a^2t``
                                are roots
   map_properties               The three map properties and the crossing round trip over a
                                block
   inner_round_trip             Encode, 0 to 4 errors, decode; the iteration limit
   outer_round_trip             Encode, 0 to 8 errors, decode
   shortened_miscorrection      Patterns whose locator has a root at degree ``n`` or above are
                                rejected, for both codes
   split_shortcut               The root-search shortcut changes no outcome
   intersection_errors          4, 5, 8 and 9 errors on the bits shared by one inner and one
                                outer codeword, through a block and the receive chain
   syndrome_invariant           Held syndromes equal those of the corrected bits after every
                                half
   chien_budget                 20 Chien candidates in the first outer half: 16 searched,
                                4 deferred and counted, at most 12 updates per group
   early_stop                   Stops after one and after two halves
   parity_corrections           An inner and an outer parity correction counted per iteration
                                but not as corrected bits or payload flips
   uncorrectable_counts         Inner codewords that only the last half corrects are counted
                                as uncorrectable, and not when a later half follows
   lock_offsets                 Lock at six bit offsets from 0 to 319, blocks bit exact
   mfas_error_at_lock           One MFAS bit error at lock moves no block
   wrong_mfas_load              A wrong multiframe load is replaced three frames later
   relock_cut                   A bit slip cuts the blocks in flight, later blocks bit exact
   holding_bank                 Blocks that run all halves alternate lanes, every other one
                                waits one slot, and each ends within 1,768 words
   admission_slots              A block that stops clean at its sixth half makes the next
                                block wait, with and without a block in the other lane, and
                                frees its lane for the admission after; a last half in the
                                admission slot frees the lane; a block that waits takes the
                                other lane after that lane's block stopped clean at its half
                                of the admission slot; a relock in the waiting slot drops the
                                waiting block with no half and no flip
   flip_budget                  36 inner flips in class 0: 30 made, 2 decodes deferred and
                                counted
   group_budget_inner           Inner decodes past ``GROUP_BUDGET_IN`` on outer group 0
                                deferred, a later decode on group 1 taken, bit exact through
                                the receive chain
   group_budget_outer           Outer decodes past ``GROUP_BUDGET_OUT`` on inner group 0
                                deferred, bit exact through the receive chain
   chien_unchanged_skip         A failed outer codeword is skipped until an increment reaches
                                it, only with the rule on
   chien_split_first            Ten locators that do not split are rejected ahead of the
                                budget with the rule on, and take ten of the 16 jobs without
   chien_outer_limit            Codewords of eight and seven errors are refused, unmarked and
                                undeferred, up to the limit's iteration and solved after it
   chien_split_tests            The first round is never tested, at most ``N`` tests a half,
                                none once the budget is full
   chien_unchanged_handoff      A block's last half sets no mark, a load clears the marks, and
                                a solvable codeword in the lane's next block is corrected in its
                                first outer half through the receive chain
   settings_per_block           Decode enable and iterations taken from each block's last word
   loss_of_frame                OOF, LOF and its clearing after ``LOF_TIME`` frames, same
                                alignment found again
   counter_saturation           Counters stop at all ones
   loopback                     Transmit to receive bit exact with no correction
   snapshot                     Snapshot-and-clear of the counters
   false_oof                    No OOF in 100,000 framed frames with FAS errors at a raw bit
                                error rate of 4.96e-3
   ===========================  ================================================================

7. Error-rate results
=====================

7.1 Residual errors
-------------------

Each seed of an error-rate run decodes 16,345 blocks (4.0 x 10^9 payload
bits), so the mean count over the seeds run is the rate per 4 x 10^9 bits.
The reference is the decoder without budgets: six iterations, the limit of
three inner errors in iterations 1 and 2, no Chien, flip, cap or group budget
and no candidate rule. Every run decodes each block twice, with the budgets of
its schedule and without budgets, so the reference is measured in each run.

The figures of this section were taken with the model of commit ``0c068ed``,
after admission was decided from slots. The error-rate run decodes each
block's error pattern alone and never passes through admission or the lanes,
and every residual count equals the one measured before that change. The schedules and
their commands are listed in the next table. Each command is run with
``MODEL_SEED=N`` and ``MODEL_THREADS=3``.

.. table:: Schedules of the residual-error runs

   ========  ================================  ==================================================================
   Column    Schedule                          Command
   ========  ================================  ==================================================================
   A         Design budgets: Chien 16, flip    ``make ber``
             20 and 13, rounds 8 and 8, inner
             cap 160, group budgets 16 and 12
   B         A with group budgets of 64        ``make ber MODEL_P_HIGH= MODEL_GROUP_IN=64 MODEL_GROUP_OUT=64
                                               MODEL_BER_ARGS="--no-loads --analyse"``
   C         B with skip-unchanged and the     ``make ber MODEL_P_HIGH= MODEL_GROUP_IN=64 MODEL_GROUP_OUT=64
             outer limit 2:8                   MODEL_SKIP_UNCHANGED=1 MODEL_OUTER_LIMIT=2:8
                                               MODEL_BER_ARGS=--no-loads``
   D         B without the inner cap, with     ``make ber MODEL_P_HIGH= MODEL_GROUP_IN=64 MODEL_GROUP_OUT=64
             skip-unchanged and 32 split       MODEL_SKIP_UNCHANGED=1 MODEL_SPLIT_TESTS=32
             tests                             MODEL_BER_ARGS="--no-loads --cap-in 0"``
   ========  ================================  ==================================================================

The next table gives the residual payload bit errors at 3.83e-3 per seed and,
in parentheses, the blocks left with errors. The count without budgets is the
same in every schedule for a given seed.

.. table:: Residual payload bit errors at 3.83e-3 by seed

   ======  ==================  ======================  ======================  ==================  ==============
   Seed    Without budgets     A                       B                       C                   D
   ======  ==================  ======================  ======================  ==================  ==============
   1       8 (1)               2,975,321 (16,279)      1,151,874 (6,882)       397,166 (3,512)     142 (9)
   2       19 (1)              2,965,104 (16,267)      1,138,510 (6,805)       386,785 (3,488)     159 (6)
   3       75 (1)              2,983,614 (16,283)      1,131,273 (6,884)       392,150 (3,495)     499 (15)
   4       462 (1)                                     1,155,567 (6,890)       402,521 (3,549)     964 (14)
   5       350 (2)                                     1,138,223 (6,915)       390,439 (3,484)     821 (12)
   Mean    183 (1.2)           2,974,680 (16,276)      1,143,089 (6,875)       393,812 (3,506)     517 (11.2)
   ======  ==================  ======================  ======================  ==================  ==============

Every schedule misses the target of fewer than 10, and so does the decoder
without budgets, which leaves 914 errors in six blocks of 81,725, from 8 to
462 a seed. Over seeds 1 to 3, the seeds of column A, it leaves 34. Section
7.7 gives what holds those six blocks. With the design budgets nearly every
block runs all twelve halves and keeps errors, because the group budgets
defer about 130 decodes a block (2,135,019 a seed). With budgets of 64 the
inner cap of 160 defers about 60 inner decodes a block (988,310 a seed),
because the cap was sized for group budgets of 16 and 12, which allow at most
128 crossing corrections in an inner half. Without the cap, seed 1 left
840,206 in the runs of section 7.2 (cap of 512), which were not run again.

Column A also reports 4.96e-3, where neither schedule converges and an outer
codeword holds about 19 errors on average. The next table gives that point.

.. table:: Residual payload bit errors at 4.96e-3, design budgets

   ======  ==================  ==================
   Seed    Budgeted            Without budgets
   ======  ==================  ==================
   1       14,545,678          13,850,989
   2       14,523,152          13,817,378
   3       14,557,776          13,873,805
   Mean    14,542,202          13,847,391
   ======  ==================  ==================

7.2 Chien budget
----------------

Sections 7.2 to 7.4 and the budgets of 64 in section 7.6 were measured with
an inner cap of 512, before the cap was lowered to 160, and were not run
again. The current cap defers about 60 inner decodes a block with group
budgets of 64 (section 7.1).

The Chien budget sets the budgeted count, as the next table shows
(``make ber MODEL_BER_ARGS="--chien N"``, where 0 removes the budget).

.. table:: Residual payload bit errors against the Chien budget

   ===========  ===========  ===========  ===========  ============
   Raw p        Budget 16    Budget 24    Budget 32    No budget
   ===========  ===========  ===========  ===========  ============
   3.83e-3      840,206      106,051      12,633       8
   4.96e-3      14,550,460   14,446,278   14,334,302   13,850,989
   ===========  ===========  ===========  ===========  ============

With a budget of 32, the flip and group budgets defer 50 decodes at 3.83e-3
(43 for a class, 7 for a group).

7.3 Group and class loads
-------------------------

The next table gives, for each half of the budgeted schedule at 3.83e-3, the
largest crossing load of one update group and the largest flip load of one
macro class, as maximum and 99.9th percentile over the halves that ran. It
comes from ``make ber MODEL_P_HIGH= MODEL_BER_ARGS="--flip-in 0 --flip-out 0
--group 0"``, which removes the flip and group budgets so that the loads are
not cut. An inner half loads the outer groups and an outer half the inner
groups.

.. table:: Largest loads per half at 3.83e-3, budgeted schedule

   ========  =========  ===============  ===============  ================
   Half      Runs       Group load       Class load       Chien locators
   ========  =========  ===============  ===============  ================
   Inner 1   16,345     60 / 54          20 / 17
   Outer 1   16,345     18 / 15          7 / 6            64 / 64
   Inner 2   16,345     21 / 15          8 / 6
   Outer 2   16,345     19 / 13          7 / 5            64 / 64
   Inner 3   16,345     56 / 51          18 / 15
   Outer 3   16,345     33 / 29          11 / 9           64 / 64
   Inner 4   16,345     35 / 31          11 / 10
   Outer 4   16,344     51 / 40          12 / 10          63 / 61
   Inner 5   16,336     39 / 32          12 / 10
   Outer 5   15,902     55 / 44          11 / 10          63 / 61
   Inner 6   15,073     34 / 32          12 / 9
   Outer 6   10,783     52 / 44          11 / 9           63 / 61
   ========  =========  ===============  ===============  ================

The largest loads are 60 per outer group in an inner half, 55 per inner group
in an outer half, and 20 and 12 flips per class. Flip budgets of 20 (inner)
and 12 (outer) would therefore defer nothing in this run. Without any budget
the largest loads are 68 and 80 per group and 20 and 15 per class, because
more outer decodes are taken.

7.4 Group budget and port rate
------------------------------

The group budget decides which decodes are taken, and the port rate
(``GROUP_RATE``) only when their increments land. The model applies the
budgets by counts in decode order, so deferrals and residual errors depend on
the group budget alone, and the port rate sets the drain after the last
decode of a half, at most the group budget divided by the rate. The next
table gives group deferrals and residual errors for equal inner and outer
group budgets over 4,000 blocks at 3.83e-3, under the Chien budget of 16,
with the split test of section 7.5 and without a Chien budget
(``make ber MODEL_BLOCKS=4000 MODEL_P_HIGH= MODEL_BER_ARGS="--group G
--budgeted-only"``, with ``--split-first`` or ``--chien 0`` added). The flip
budgets and the inner cap stay in force. Each cell gives deferrals and then
residual errors.

.. table:: Cost of the group budget at 3.83e-3, 4,000 blocks

   ======  ===================  ===================  ===================  ==============
   Group   Chien budget 16      Split test           No Chien budget      Drain cycles
   budget                                                                 at rate 2/4/8
   ======  ===================  ===================  ===================  ==============
   16      511,302 / 621,394    790,798 / 79,511     829,342 / 74,836     8 / 4 / 2
   24      175,055 / 269,244    249,197 / 156        285,053 / 79         12 / 6 / 3
   32      52,119 / 221,004     75,029 / 23          90,310 / 0           16 / 8 / 4
   48      216 / 209,076        1,311 / 0            1,778 / 0            24 / 12 / 6
   64      0 / 209,063          0 / 0                5 / 0                32 / 16 / 8
   96      0 / 209,063          0 / 0                0 / 0                48 / 24 / 12
   ======  ===================  ===================  ===================  ==============

Without a group budget the same blocks leave 209,063 errors under the Chien
budget and none with the split test or without a Chien budget. A group budget
of 48 costs 13 errors in 4,000 blocks under the Chien budget, and 64 costs
nothing in any of the three schedules.

7.5 Chien candidate rules
-------------------------

With the Chien budget of 16, lowest index first, most outer jobs of the
early iterations go to codewords of nine or more errors, whose locators of
degree 8 fail only after a full search. The error-rate run has four rules
that keep such codewords from taking jobs. Each is a count rule taken in
decode order, applied to the candidates of an outer half (locator length 4
to 8 with matching degree) in index order, in the order of this list, ahead
of the budget:

- Outer limit ``I:D``. In iterations 1 to ``I``, a locator of length ``D``
  or more is refused. It takes no job, is not accepted, is not counted as a
  Chien deferral and sets no mark.
- Skip-unchanged. Each lane holds one mark per outer codeword. A Chien
  search or split test that fails sets the codeword's mark, except in the
  last half of a block, and an inner correction that adds to the codeword's
  syndromes clears it. Loading a block's outer syndromes into a lane clears
  all of that lane's marks. A marked candidate takes no job and is not
  counted as a deferral.
- Split tests ``N``. The first ``CHIEN_ENGINES`` = 4 candidates of a half
  form the first round and are never tested. Each later candidate is tested
  (whether its locator divides ``x^4096 - x``) while the budget has room
  and fewer than ``N`` tests were made in the half. A candidate that fails
  takes no job and is not deferred. Once the budget is full, the remaining
  candidates are deferred without a test.
- Split test first (``--split-first``). Every candidate is tested, with no
  limit, ahead of the budget.

Marks that a closed-form or key-equation failure would set change nothing,
because such a codeword cannot become a candidate before an increment clears
its mark. The skip and the split test remove only decodes that would fail,
so they change no count without budgets. The outer limit also refuses
locators that would be accepted, and those codewords are taken in a later
iteration.

The rules were first screened on blocks 0 to 1,999 of seed 1 (4.9 x 10^8
payload bits), in which the decoder without budgets leaves no error. The
next table gives the residual payload bit errors and, in parentheses, the
blocks left with errors, from ``make ber MODEL_BLOCKS=2000 MODEL_P_HIGH=
MODEL_THREADS=3 MODEL_GROUP_IN=G MODEL_GROUP_OUT=G MODEL_BER_ARGS="--no-loads
--budgeted-only"`` with the rule's make variables. The last two rows add
``--split-first`` or ``--chien 0`` to ``MODEL_BER_ARGS``, and the column
without a cap adds ``--cap-in 0``. For 16/12, ``MODEL_GROUP_IN`` is 16 and
``MODEL_GROUP_OUT`` 12.

.. table:: Screen of the rules at 3.83e-3, 2,000 blocks of seed 1

   ==================================  =================  =================  =================
   Rule                                64/64, cap 160     64/64, no cap      16/12
   ==================================  =================  =================  =================
   (none)                              137,326 (830)      101,376 (602)      360,995 (1,990)
   Outer limit 1:8                     95,157 (623)
   Outer limit 2:8                     66,772 (471)
   Outer limit 1:7                     124,769 (791)
   Outer limit 2:7                     118,212 (769)
   Skip-unchanged                      82,277 (667)
   Skip, outer limit 1:8               61,367 (526)
   Skip, outer limit 2:8               46,981 (426)       26,638 (240)       259,624 (1,974)
   Skip, outer limit 1:7               81,232 (684)
   Skip, outer limit 2:7               84,400 (701)
   Split tests 16                      7,664 (97)
   Split tests 24                      1,748 (35)
   Split tests 32                      360 (9)            33 (1)             134,352 (1,887)
   Skip, split tests 32                187 (4)
   Outer limit 2:8, split tests 32     713 (15)
   Skip, limit 2:8, split tests 16     3,685 (70)
   Skip, limit 2:8, split tests 24     1,150 (24)
   Skip, limit 2:8, split tests 32     617 (12)           62 (5)
   Split test first                    10 (1)
   No Chien budget                                                           97,621 (1,808)
   ==================================  =================  =================  =================

A limit on degree 7 as well as 8 does worse than one on degree 8 alone,
because it holds back codewords of seven errors that would be accepted. The
outer limit also does worse beside the split test than without it, for the
same reason. The skip and the outer limit together take about two thirds of
the count away, and the split test removes nearly all of it with group
budgets of 64. With 16/12 every rule leaves errors in nearly every block,
and so does the schedule without a Chien budget, because the group budgets
defer 130 to 220 decodes a block.

The rules that came nearest, and the cheapest pair, were then run over whole
seeds of 16,345 blocks at 3.83e-3, from ``make ber MODEL_P_HIGH= MODEL_SEED=N
MODEL_THREADS=3 MODEL_GROUP_IN=G MODEL_GROUP_OUT=G MODEL_BER_ARGS="--no-loads
--budgeted-only"`` with the rule's make variables, seeds 1 upwards. The next
table gives the mean count per seed, which is the rate per 4 x 10^9 payload
bits, with its range where more than one seed was run. Blocks hit and
deferrals are means per seed as well. The reference and the rows of
schedules A to D of section 7.1 come from the runs of that section, and gave
the same counts as before admission was decided from slots, except 10 flip
deferrals a seed for skip with 32 split tests without a cap, against 9. The
difference is class deferrals of the round budgets: with
``--flip-round-in 0 --flip-round-out 0`` added, seed 1 of that row leaves the
same 142 errors with 16 flip deferrals, against 17. The other rows were not
run again.

.. table:: Chien candidate rules at 3.83e-3, 16,345 blocks a seed

   ==============  ======================  =====  ====================================  =======  ==========  ==========
   Budgets         Rule                    Seeds  Residual (range)                      Blocks   Chien       Flip
                                                                                        hit      deferrals   deferrals
   ==============  ======================  =====  ====================================  =======  ==========  ==========
   None            (reference)             5      183 (8 to 462)                        1.2      0           0
   64/64, cap 160  (none)                  5      1,143,089 (1,131,273 to 1,155,567)    6,875    3,198,277   988,310
   64/64, cap 160  Outer limit 1:8         2      809,124 (801,921 to 816,326)          5,259    2,194,944   1,002,861
   64/64, cap 160  Outer limit 2:8         5      557,457 (546,597 to 568,176)          3,898    1,308,681   1,053,444
   64/64, cap 160  Skip, outer limit 2:8   5      393,812 (386,785 to 402,521)          3,506    1,263,407   1,053,446
   64/64, cap 160  Split tests 16          2      66,828 (65,376 to 68,281)             864      1,904,730   1,060,875
   64/64, cap 160  Split tests 24          2      14,686 (14,642 to 14,731)             261      1,467,332   1,108,864
   64/64, cap 160  Split tests 32          5      4,347 (2,772 to 5,882)                89       1,115,857   1,153,047
   64/64, cap 160  Skip, split tests 32    5      1,615 (899 to 2,500)                  45       1,002,173   1,183,601
   64/64, no cap   (none)                  5      836,255 (828,614 to 845,449)          4,875    2,916,927   0
   64/64, no cap   Skip, outer limit 2:8   5      215,870 (209,380 to 224,644)          1,944    969,746     0
   64/64, no cap   Split tests 32          5      1,746 (891 to 2,883)                  30       1,032,505   4
   64/64, no cap   Skip, split tests 32    5      517 (142 to 964)                      11       861,145     10
   16/12           (none)                  3      2,974,680 (2,965,104 to 2,983,614)    16,276   3,682,439   2,135,019
   16/12           Skip, outer limit 2:8   3      2,137,817 (2,127,759 to 2,142,879)    16,099   1,805,973   2,412,923
   16/12           Split tests 32          1      1,104,664                             15,424   1,317,511   2,974,056
   16/12           Skip, split tests 32    3      1,015,491 (1,010,930 to 1,021,844)    15,281   1,123,941   3,053,980
   ==============  ======================  =====  ====================================  =======  ==========  ==========

The cost of each rule in logic and latency is estimated by structure in the
next table, at 190 cells for a general GF(2^12) product and three cells for
a held flop (specification 14.1). The latency is counted against the outer
half of zf_outer, whose last decode comes at most 127 cycles after the
commit, against 128 for its increments to land in the slot.

.. table:: Cost of the candidate rules

   ==============  ==============================================  ==============  ==========================================
   Rule            Structure                                       Cells           Latency
   ==============  ==============================================  ==============  ==========================================
   Outer limit     Length and iteration compares at each of the    about 60        None, taken at the solver output
                   two solver outputs, iteration per lane
   Skip-unchanged  64 marks per lane (128 flops), set from a       about 800       None. A mark is set by the end of an
                   failed job's index, cleared by the group port                   outer half and read a slot later, when
                   writes and at load, one 64-to-1 read per                        the lane's solver runs again
                   solver output
   Split tests     Pipeline of 18 stages: ``x^8``, ``x^10``,       about 105,000   ``N`` + 18 cycles after round 0 starts
                   ``x^12`` and ``x^14`` modulo the locator        for one test    when every test fails, against 31 for
                   (about 112 products), then 12 squarings that    a cycle         round 1 to start on time. At one test a
                   reduce four terms each (384 products), about                    cycle this is 3, 11 and 19 cycles late
                   9,000 pipeline flops                                            for 16, 24 and 32 tests, so 16 and 24
                                                                                   tests need two pipelines and 32 need
                                                                                   three
   ==============  ==============================================  ==============  ==========================================

No rule brings the budgeted count within the spread of the reference, which
leaves 8 to 462 errors a seed. The nearest schedule (skip-unchanged with 32
split tests, group budgets of 64 and no inner cap) leaves 142 to 964 a seed,
517 per 4 x 10^9 bits against 183, and each seed is 134 to 502 above its
own reference. It would also need two to three split test pipelines (about
210,000 to 320,000 cells) to hold its latency, and an inner cap raised to
about 512. The cheap rules stay three to four orders of magnitude away: the
skip and the outer limit 2:8 together leave 393,812 with group budgets
of 64 and 2,137,817 with 16/12. No rule is therefore taken into the
specification or the receive chain. Because the reference itself leaves 183
per 4 x 10^9 bits (section 7.7), no Chien candidate rule can meet the
target within six iterations and the limit of three inner errors in
iterations 1 and 2.

The skip with the outer limit 2:8 remains the cheap step if one is wanted.
It costs about 900 cells and no latency, and divides the budgeted count by
2.9 with group budgets of 64 and by 1.4 with 16/12. With group budgets of 64
the inner cap of 160 must be derived again, because it defers about 60
decodes a block and multiplies the count by 2.5 to 3 beside the split test
(five seeds: 4,347 against 1,746 with 32 tests, 1,615 against 517 with the
skip added).

7.6 Group budgets of 16 and 12
------------------------------

The receive path takes group budgets of 16 for an inner half
(``GROUP_BUDGET_IN``) and 12 for an outer half (``GROUP_BUDGET_OUT``). The next
table compares them with budgets of 64 over 16,345 blocks at 3.83e-3, from
``make ber MODEL_P_HIGH= MODEL_THREADS=2 MODEL_BER_ARGS="--group-in 16
--group-out 12"`` and from the same command with ``--group 64``, each also run
with ``--split-first`` and with ``--chien 0`` added. The flip budgets and the
inner cap stay in force. Each cell gives group deferrals, residual payload bit
errors and the blocks left with errors.

.. table:: Cost of the group budgets 16/12 at 3.83e-3, 16,345 blocks

   ==================  ============================  ================================
   Schedule            Group budgets 64/64           Group budgets 16/12
   ==================  ============================  ================================
   Chien budget 16     0 / 840,206 / 4,933           2,130,539 / 2,975,321 / 16,279
   Split test first    8 / 8 / 1                     3,268,064 / 843,961 / 14,762
   No Chien budget     25 / 8 / 1                    3,525,066 / 791,709 / 14,648
   ==================  ============================  ================================

With 16/12 the decoder leaves errors in at least nine blocks in ten under
every schedule, and nearly every block runs all twelve halves (a mean of 12.00
halves, against 11.55 with 64/64 under the Chien budget). The largest group
load of every half equals its budget, while without budgets the loads go up to
68 per outer group and 80 per inner group. The split test first and the removal of the
Chien budget, which bring the count to that of the unbudgeted decoder with
budgets of 64, still leave about 800,000 errors with 16/12. The unbudgeted
count (8 errors in one block) does not depend on the group budgets. A run
takes between 2.5 and 4 minutes on two threads.

The tables of sections 7.2 to 7.4 were measured with group budgets of 64,
which ``MODEL_GROUP_IN=64 MODEL_GROUP_OUT=64`` or ``--group 64`` give
whatever values the package holds.

More update groups cut the cost at the same budgets. Copies of the model with
16 groups a code (outer group ``cw mod 16``, inner group ``cw div 16``) were
run over 4,000 blocks at 3.83e-3 with the Chien budget of 16
(``zf_ber --p 3.83e-3 --blocks 4000 --group-in 16 --group-out 12
--budgeted-only``). They left 271,759 residual errors, against 728,414 with
eight groups and 209,063 without group budgets in the same blocks. Sixteen
outer groups with eight inner groups left 404,988, and eight outer groups with
sixteen inner groups 593,106. Sixteen groups a code need sixteen power units a
bank, about 27,000 more cells in zf_xupd, and the design keeps eight.

7.7 Blocks left with errors without budgets
-------------------------------------------

The six blocks that the decoder without budgets leaves with errors in the
five seeds of section 7.1 were decoded again with ``--analyse``, which
counts the accepted decodes that flipped a bit that was not in error
(miscorrections), the error bits left after each half, and, at the end,
the codewords of each code that hold more errors than the code corrects.
The next table gives the result, which the runs of column B in section 7.1
printed again unchanged. A bit on an intersection is one whose inner and
outer codeword both hold more than ``t`` errors.

.. table:: Blocks left with errors without budgets at 3.83e-3

   ====  ======  ======  ========  =============  ==========  ==========  ==========  ==========
   Seed  Block   Raw     Residual  Miscorrected   Error bits  On over-    Inner over  Outer over
                 errors            inner decodes  at the end  loaded      t / 1 to t  t
                                                              crossings
   ====  ======  ======  ========  =============  ==========  ==========  ==========  ==========
   1     7499    1,112   8         17             21          1           0 / 14      1
   2     6074    1,102   19        10             28          1           0 / 18      2
   3     3197    1,139   75        22             89          7           1 / 36      8
   4     7652    1,144   462       20             505         473         76 / 8      42
   5     5117    1,121   341       40             389         324         50 / 19     33
   5     13376   1,103   9         27             15          0           0 / 10      1
   ====  ======  ======  ========  =============  ==========  ==========  ==========  ==========

The error bits left after each of the twelve halves are given in the next
table, for the same blocks in the same order.

.. table:: Error bits after each half

   ====  ======  =============================================================
   Seed  Block   Halves 1 to 12
   ====  ======  =============================================================
   1     7499    860 838 829 821 670 580 490 391 336 214 123 21
   2     6074    861 816 793 785 630 584 553 470 388 282 176 28
   3     3197    915 887 881 881 701 633 591 513 440 347 248 89
   4     7652    902 851 833 825 710 664 640 617 602 562 531 505
   5     5117    887 837 813 805 691 654 638 585 551 489 475 389
   5     13376   864 802 763 747 613 555 517 444 369 241 136 15
   ====  ======  =============================================================

No outer decode miscorrected in these blocks (0.003 a block on average), and
every block holds 1,100 or more raw errors against a mean of 1,000. Two
causes hold them:

- Slow convergence after inner miscorrections. The inner code miscorrects
  10 to 40 decodes in each of these blocks, against 2.2 a block on average
  (2,000 blocks of seed 1 without budgets). Every miscorrection adds up to
  four wrong bits to the outer codewords, which hold about 15 errors each
  at the start, so each outer half of iterations 1 and 2 removes at most 62
  bits, and the block is still shrinking by 90 to 160 bits a half when it
  runs out of iterations. Four blocks (seeds 1, 2, 3 and the second of
  seed 5) end with their errors in 10 to 36 inner codewords of at most four
  errors and one to eight outer codewords over ``t``, so that one more inner
  half would correct them. Six iterations are fixed by the requirements, so
  this is a property of the code and schedule, not of a budget.
- Intersection patterns. In the blocks of seeds 4 and 5, 473 of 505 and 324
  of 389 error bits lie where an inner codeword of five or more errors
  crosses an outer codeword of nine or more, and each of the last three
  halves removes only 14 to 86 bits.

No budget or candidate rule is involved, since none applies in this decode.
A rule that spends fewer Chien jobs can at best bring the budgeted count to
this reference.

7.8 Working range
-----------------

The highest raw bit error rate below the operating point at which the design
budgets leave fewer than 10 residual payload bit errors per 4 x 10^9 payload
bits was found in three steps:

- ``make ber-sweep MODEL_SWEEP=5.6:7.0:0.1 MODEL_SWEEP_BLOCKS=2000
  MODEL_THREADS=3 MODEL_BER_ARGS=--no-loads``, over blocks 0 to 1,999 of
  seed 1. The budgeted schedule left 80,741 errors at 3.52e-3, 6,543 at
  3.21e-3, 191 at 2.91e-3 and none from 2.64e-3 down to 7.73e-4.
- ``make ber MODEL_P=P MODEL_BLOCKS=4000 MODEL_P_HIGH= MODEL_THREADS=3
  MODEL_BER_ARGS="--no-loads --budgeted-only"`` in steps of 0.05 x 10^-3
  from 2.90e-3 to 2.40e-3, and at 2.30e-3 and 2.20e-3, over blocks 0 to
  3,999 of seed 1. It left 336, 185, 107, 82, 12 and 8 errors from 2.90e-3
  to 2.65e-3, and none from 2.60e-3 down.
- ``make ber MODEL_P=P MODEL_P_HIGH= MODEL_SEED=N MODEL_THREADS=3
  MODEL_BER_ARGS=--no-loads`` over whole seeds of 16,345 blocks, at
  2.65e-3, 2.60e-3, 2.55e-3 and 2.50e-3.

The next table gives the whole seeds.

.. table:: Residual payload bit errors below the operating point, design budgets

   ========  ==========  ======  ======  ======  ======  ======  ======  ===========
   Raw p     Eb/N0 per   Seed 1  Seed 2  Seed 3  Seed 4  Seed 5  Mean    Without
             line bit                                                    budgets
   ========  ==========  ======  ======  ======  ======  ======  ======  ===========
   2.65e-3   5.90 dB     38      24      37      46      76      44.2    0
   2.60e-3   5.92 dB     0       19      12      11      11      10.6    0
   2.55e-3   5.93 dB     0       0       16      6       0       4.4     0
   2.50e-3   5.95 dB     7       1       0       12      0       4.0     0
   ========  ==========  ======  ======  ======  ======  ======  ======  ===========

With the design budgets the budgeted schedule leaves fewer than 10 residual
payload bit errors per 4 x 10^9 payload bits up to a raw bit error rate of
2.55 x 10^-3 (Eb/N0 5.93 dB per line bit), 4.4 on average over five seeds of
``make ber MODEL_P=2.55e-3 MODEL_P_HIGH= MODEL_SEED=N MODEL_THREADS=3
MODEL_BER_ARGS=--no-loads``, against 10.6 at the next step of 2.60 x 10^-3.

A block that keeps errors keeps several bits (12 in the one such block of
seed 4 at 2.50e-3), so a single seed can reach 10 below that point. The
target is judged on the mean over seeds, and its operating point stays at
3.83 x 10^-3 (functional specification, section 7.6).
