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

   ==========================  =============================================================
   Function                    Result
   ==========================  =============================================================
   ``zfm_inner_decode``        1 if accepted in the given iteration (four errors are refused
                               up to iteration 2), positions and count
   ``zfm_outer_decode``        1 if accepted, positions, count and locator length ``l``
   ``zfm_inner_syndromes``     Syndromes of up to 4 error degrees
   ``zfm_outer_syndromes``     Syndromes of up to 8 error degrees
   ``zfm_inner_increment``     Adds the syndrome terms of one degree in place
   ``zfm_outer_increment``     Adds the syndrome terms of one degree in place
   ``zfm_map_inner``           Row, row bit, crossing outer codeword and degree; 0 for inner
                               parity
   ``zfm_map_outer``           Row, row bit, crossing inner codeword and degree; 0 for outer
                               parity
   ``zfm_macro_class``         Class, with block word, piece and piece bit
   ``zfm_rx_reset``            Receive chain to its reset state, counters cleared
   ``zfm_rx_config``           Settings for the words pushed after the call
   ``zfm_rx_push``             One line word
   ``zfm_rx_pop``              1 and output word ``k`` once word ``k + 2652`` was pushed,
                               with FEC columns zero, ``sof`` and ``in_frame``
   ``zfm_rx_status``           IN_FRAME, OOF, LOF and MFAS_LOCK, also returned as STATUS[3:0]
   ``zfm_rx_snapshot``         Copies every live counter to its snapshot and clears it
   ``zfm_rx_counter``          Snapshot value of a counter (``CNT_*`` index)
   ``zfm_rx_blocks``           Number of block records
   ``zfm_rx_block_info``       One block record, 1 if it has stopped, 2 if it is still
                               decoding, 0 for an index out of range
   ``zfm_tx_reset``            Transmit chain to its reset state
   ``zfm_tx_config``           Scrambler and FEC area enables
   ``zfm_tx_push``             One client word and its start-of-frame flag
   ``zfm_tx_pop``              1 and the next line word, if any
   ==========================  =============================================================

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

``MODEL_BER_ARGS`` changes the budgets (``--chien``, ``--flip-in``,
``--flip-out``, ``--cap-in``, ``--group-in``, ``--group-out``, ``--group`` for
both group budgets, where 0 removes a budget). ``--skip-unchanged`` and
``--split-first`` turn on the Chien candidate rules of section 7.5, which the
receive chain and the DPI-C functions never use. ``--iterations`` (up to 64)
and ``--limited-iterations`` (the iterations in which the inner code accepts
at most three errors) change the decode for surveys. ``--budgeted-only``
drops the decode without budgets and ``--no-loads`` the load tables.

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

The next table gives the residual payload bit errors in 16,345 blocks
(4.0 x 10^9 payload bits) with six iterations, from ``make ber`` with the
budgets of the design: the Chien budget of 16, flip budgets of 20 (inner) and
13 (outer), the inner cap of 160 and group budgets of 16 (outer groups in an
inner half) and 12 (inner groups in an outer half). The second row of each
error rate gives the same run with group budgets of 64
(``make ber MODEL_BER_ARGS="--group 64"``), which defers nothing at the
operating point. The run times are for ``MODEL_THREADS=4`` on a shared
machine.

.. table:: Residual payload bit errors

   ===========  ===========  ==============  ============  ===========
   Raw p        Group        Budgeted        Blocks hit    Unbudgeted
   ===========  ===========  ==============  ============  ===========
   3.83e-3      16 and 12    2,975,321       16,279        8
   3.83e-3      64           840,206         4,933         8
   4.96e-3      16 and 12    14,545,678      16,345        13,850,989
   4.96e-3      64           14,550,460      16,345        13,850,989
   ===========  ===========  ==============  ============  ===========

The third column counts the blocks left with errors by the budgeted schedule.
The budgeted schedule misses the target of fewer than 10 errors at the
operating point. The unbudgeted decoder meets it in this run, with 8 errors in
one block, but not in general, as the next table shows for other seeds
(``make ber MODEL_P_HIGH= MODEL_SEED=N MODEL_BER_ARGS=--split-first``, whose
unbudgeted count does not depend on the budgets). The last column uses the
split test of section 7.5.

.. table:: Residual payload bit errors at 3.83e-3 by seed

   ======  ==========================  ==========================
   Seed    Unbudgeted (blocks)         Budgeted, split test
   ======  ==========================  ==========================
   1       8 (1)                       8
   2       19 (1)                      57
   3       75 (1)                      113
   4       462 (1)                     471
   5       350 (2)                     373
   ======  ==========================  ==========================

In 81,725 blocks (2.0 x 10^10 payload bits) the unbudgeted decoder leaves 914
errors in 6 blocks, about 180 per 4 x 10^9 bits. These blocks are not
stalled. They need more than six iterations: with 20 iterations and no budget,
seed 4 leaves no error (``make ber MODEL_P_HIGH= MODEL_SEED=4
MODEL_BER_ARGS="--iterations 20 --chien 0 --flip-in 0 --flip-out 0 --cap-in 0
--group 0 --budgeted-only"``), and its slowest block ends after 21 halves.
The limit of three inner errors in iterations 1 and 2 is not what holds them
back: without it the unbudgeted counts of seeds 4 and 5 are 396 and 275
(``make ber MODEL_P_HIGH= MODEL_SEED=N MODEL_BER_ARGS="--limited-iterations
0"``).
No decode was deferred for a flip, cap or group budget at 3.83e-3 with
seed 1. At 4.96e-3 neither schedule converges, and an outer codeword holds
about 19 errors on average.

7.2 Chien budget
----------------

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

Two rules that keep hopeless codewords from taking Chien jobs are available
to the error-rate run only:

- ``--skip-unchanged``: an outer codeword whose decode failed is not a Chien
  candidate until an increment reaches it. A failed decode sets a flag per
  outer codeword, and an inner correction on the codeword clears it.
- ``--split-first``: a locator that does not divide ``x^4096 - x`` is rejected
  before it takes a job.

Both rules remove only decodes that would fail, so they change no
unbudgeted count. The next table gives the budgeted counts with each rule
(``make ber MODEL_BER_ARGS=...``).

.. table:: Residual payload bit errors with the Chien candidate rules

   ===================================  ==========  ===============  ============
   MODEL_BER_ARGS                       3.83e-3     Chien deferrals  4.96e-3
   ===================================  ==========  ===============  ============
   (none)                               840,206     2,918,099        14,550,460
   ``--skip-unchanged``                 316,045     2,507,887        14,126,103
   ``--split-first``                    8           260,534          13,851,126
   ``--skip-unchanged --split-first``   8           260,534          13,851,126
   ===================================  ==========  ===============  ============

The split test brings the budgeted count to that of the unbudgeted decoder,
8 errors in this run and 1,022 against 914 over the five seeds of section
7.1, and the skip adds nothing to it. It gets no closer to the target than
the decoder without budgets. In iterations 1 and 2 it rejects up to 63
locators of an outer half. With the split test the largest loads grow
to 70 per outer group in an inner half and 13 flips per class in an outer
half, so the current budgets defer 10 decodes in 16,345 blocks, with no
change in the count. The skip alone recovers a factor of 2.7. Neither rule is
part of the specification, and the receive chain and the DPI-C functions do
not use them.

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
   Split test          8 / 8 / 1                     3,268,064 / 843,961 / 14,762
   No Chien budget     25 / 8 / 1                    3,525,066 / 791,709 / 14,648
   ==================  ============================  ================================

With 16/12 the decoder leaves errors in at least nine blocks in ten under
every schedule, and nearly every block runs all twelve halves (a mean of 12.00
halves, against 11.55 with 64/64 under the Chien budget). The largest group
load of every half equals its budget, while without budgets the loads go up to
68 per outer group and 80 per inner group. The split test and the removal of the
Chien budget, which bring the count to that of the unbudgeted decoder with
budgets of 64, still leave about 800,000 errors with 16/12. The unbudgeted
count (8 errors in one block) does not depend on the group budgets. A run
takes between 2.5 and 4 minutes on two threads.

The tables of sections 7.2 to 7.5 were measured with group budgets of 64.
``--group 64`` reproduces them whatever values ``zf_map.h`` holds.

More update groups cut the cost at the same budgets. Copies of the model with
16 groups a code (outer group ``cw mod 16``, inner group ``cw div 16``) were
run over 4,000 blocks at 3.83e-3 with the Chien budget of 16
(``zf_ber --p 3.83e-3 --blocks 4000 --group-in 16 --group-out 12
--budgeted-only``). They left 271,759 residual errors, against 728,414 with
eight groups and 209,063 without group budgets in the same blocks. Sixteen
outer groups with eight inner groups left 404,988, and eight outer groups with
sixteen inner groups 593,106. Sixteen groups a code need sixteen power units a
bank, about 27,000 more cells in zf_xupd, and the design keeps eight.
