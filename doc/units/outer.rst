..
   ==========================================================================
   outer.rst
   Microarchitecture of zf_outer
   ==========================================================================

###################################
zf_outer microarchitecture
###################################

1. Design
=========

zf_outer decodes the outer BCH(3920,3824) codewords of both lanes. One
key-equation solver (KES) takes ``KES_RATE`` = 4 codewords per cycle in a
lane's inner slot, so that a half is read in 16 cycles, and leaves its results
in that lane's buffer. Locators of degree 1 to 3 wait there for the lane's
commit, in the following slot, and are then solved in closed form one per
cycle. Locators of degree 4 to 8 become Chien jobs. Four Chien engines search
them in rounds of four jobs, and a round starts as soon as its jobs are stored
and the engines are free, before the commit if possible. The roots of each
finished round are listed in ascending order into a result store while the
next round searches. The accepted decodes leave on ``o_dec`` one per cycle,
closed-form decodes first and Chien decodes after, each group by codeword
index. ``o_done`` ends the half and carries the Chien deferrals of the lane.

The decode output can be held with ``i_dec_hold``. The top level ties it
low, so no hold guard exists in the built design, and a simulation assertion
checks that the input is never raised (section 10).

The KES of one lane runs while the other lane's half is delivered, so each
lane has its own buffer. A lane's buffer is cleared by the first read of its
next half or by a relock cut. The engines and the result store belong to one
lane at a time, from its first round until its half ends.

The unit is split into the modules listed in the next table.

.. table:: Modules

   ======================  ====================================================
   Module                  Content
   ======================  ====================================================
   zf_outer                Half state, output order, done and deferral count
   zf_outer_kes            Four solver paths of seven iteration steps each
   zf_outer_kes_step       One Berlekamp-Massey iteration in two stages
   zf_outer_buffer         Classification, per-lane locator store, Chien
                           budget and the closed-form scan
   zf_outer_closed         Closed-form solver for degrees 1 to 3
   zf_outer_closed_ge      Two pivots of the Gaussian elimination
   zf_gf12_log             Discrete logarithm in four stages
   zf_outer_chien          Lane ownership, rounds, root listing, result store
   zf_outer_chien_engine   One engine of 128 positions per cycle
   zf_outer_expand         Root records to an ordered position list
   zf_outer_pkg            Types, Karatsuba multiplier and linear field maps
   zf_outer_tables_pkg     Generated Chien rows and logarithm tables
                           (scripts/gen_outer_tables.py)
   zf_gf_pow_pkg           Shared generated field powers, with the step
                           ``a^(-128 j)`` of each Chien term
   zf_clock_gate           Clock gate wrapper of the held entries, the
                           stages that a decode hold stops and the output
                           registers
   ======================  ====================================================

2. Ports
========

All ports are synchronous to ``i_clk``. The ports are listed in the next
table.

.. table:: Ports of zf_outer

   ================  =====  =====  ============================================
   Port              Dir    Width  Description
   ================  =====  =====  ============================================
   i_kes_valid       in     1      Solver read valid
   i_kes_cw_valid    in     4      Codeword ``4q + c`` is not clean
   i_kes_lane        in     1      Lane of the read
   i_kes_index       in     4      Read index ``q``, codewords ``4q`` to ``4q + 3``
   i_kes_syn         in     4x96   Odd syndromes of the four codewords
   i_kes_first       in     1      First read of the lane's half
   i_kes_last        in     1      Last read of the lane's half
   i_commit_start    in     1      The lane's outer half begins
   i_commit_lane     in     1      Lane of the committed half
   i_discard_valid   in     1      Relock cut of a lane
   i_discard_lane    in     1      Lane that is cut
   i_dec_hold        in     1      Decode hold, tied low at the top level
   o_dec_valid       out    1      Accepted decode valid
   o_dec             out    107    Lane, codeword, count and degrees
   o_done            out    1      The committed half has delivered everything
   o_done_lane       out    1      Lane of the finished half
   o_chien_defer     out    6      Chien deferrals of the half, with ``o_done``
   ================  =====  =====  ============================================

The widths of the solver feed follow ``KES_RATE`` and ``SCHED_KES_W``. The
reads of one half must arrive in increasing order, start with
``i_kes_first`` and end with ``i_kes_last``. Gaps between reads are allowed.
The degrees in ``o_dec.pos`` are in ascending order, and the entries past
``o_dec.count`` are zero.

3. Timing
=========

Cycle numbers in the next table count from the cycle in which
``i_commit_start`` is asserted (cycle 0) or in which a read is presented. The
bound on ``o_done`` holds whenever the lane's last read came at least
``OUTER_COMMIT_GAP`` cycles before its commit.

.. table:: Latencies

   ==================================================  ======  ========================
   Event                                               Cycles  Package name
   ==================================================  ======  ========================
   Read presented to its result stored                 14      ``OUTER_COMMIT_GAP``
   Last read of a lane to its commit, at least         14      ``OUTER_COMMIT_GAP``
   Commit to the first decode, at least                20      ``OUTER_FIRST_DEC``
   Read of the fourth Chien job to round 0, at least   15      ``OUTER_SEARCH_START``
   Search cycles of one round                          31      ``OUTER_ROUND_CYCLES``
   Last search cycle of a round to its first decode    6       ``OUTER_ROUND_DEC``
   Commit to the last decode and ``o_done``, at most   130     ``OUTER_DONE_LATENCY``
   ==================================================  ======  ========================

Closed-form decodes leave one per cycle from cycle 20 on, and a rejected
locator leaves a gap of one cycle. Chien decodes follow in job order. Job
``4r + e`` of round ``r`` is decoded at the earliest ``OUTER_ROUND_DEC + e``
cycles after the round's last search cycle, never before the closed-form
decodes of the half are out and never before cycle 20. A rejected job takes
one cycle without a decode. The last decode and ``o_done`` leave in the same
cycle. In a half without Chien jobs, ``o_done`` follows the last
closed-form decode by one cycle. ``o_done`` is given for every committed
half, also when it delivers nothing.

The latencies above count cycles without a hold. Each cycle in which
``i_dec_hold`` is high while a half runs, from the cycle after its commit to
the cycle in which its ``o_done`` is taken, delays every later decode of the
half and its ``o_done`` by exactly one cycle.

The latest ``o_done`` comes with 16 Chien jobs in codewords 48 to 63 and the
last read at cycle -14. Read 12, which holds the jobs of round 0, is then at
cycle -17, round 0 searches from cycle -2, round 3 ends at cycle 121 and its
fourth job leaves with ``o_done`` at cycle 130. Each cycle that read 12 comes
earlier moves this by one cycle, as long as the engines are free. They are,
because the other lane's half ended at least six cycles before the commit.

4. Lane bound and solver rate
=============================

The KES runs at ``KES_RATE`` = 4 codewords per cycle, one path for each
codeword of a read, so the solver read of a half takes 16 cycles. The rate is
set by the lane bound of the specification (section 8.3), which counts the
solver read, the commit gap and the outer half up to ``o_done`` one after the
other.

An outer half with 16 Chien jobs searches for 4 x 31 = 124 cycles, and its
last decode and ``o_done`` leave 9 cycles after the last search cycle. With
``S`` the first search cycle, ``o_done`` comes at ``S + 132``. Round 0 needs
the four lowest Chien jobs, which in the worst case are the codewords 48 to 51
(the R8 case of the design review). At a rate of ``R`` codewords per cycle
they come in read ``floor(51 / R)``, and round 0 starts
``OUTER_SEARCH_START`` = 15 cycles later. Counted from the first read of the
half, the commit comes at ``64 / R - 1 + OUTER_COMMIT_GAP`` at the earliest
and ``o_done`` at ``floor(51 / R) + 147``. The next table lists the figures
for the rates that divide 64, with the present solver latency.

.. table:: Solver rate against the lane chain

   ======================  ============  ==================  ==================
   Rate (codewords/cycle)  Read cycles   Commit to o_done    First read to
                                                             o_done
   ======================  ============  ==================  ==================
   1                       64            121                 198
   2                       32            127                 172
   4                       16            130                 159
   8                       8             132                 153
   ======================  ============  ==================  ==================

Four codewords a cycle shorten the solver read from 32 to 16 cycles, but the
read that holds round 0's jobs moves from six reads before the last one to
three, so ``OUTER_DONE_LATENCY`` grows from 127 to 130. The lane chain counts
the read, the commit gap and the commit to ``o_done``, 160 cycles at rate 4
against 173 at rate 2. The solver latency was also cut by two cycles (section
5), which shortens ``OUTER_COMMIT_GAP`` from 16 to 14 and
``OUTER_SEARCH_START`` from 17 to 15. Together the chain is 15 cycles shorter
than with the two-path solver and the old latency. Only
``OUTER_SEARCH_START`` counts in the chain, because a shorter commit gap
moves the commit and ``o_done`` of the worst case by the same cycles. A rate
of 8 would save 6 more cycles for four more paths, about 112,000 cells.

5. Key-equation solver
======================

Each solver path runs the simplified inversionless Berlekamp-Massey
algorithm for binary codes. Iteration ``r`` (0 to 7) uses the odd syndrome
``S(2r+1)`` and computes

- the discrepancy ``delta = sum lambda_i S(2r+1-i)``,
- the locator ``lambda' = gamma lambda + delta x B``,
- and, when ``delta`` is nonzero and the length ``L`` is at most ``r``,
  ``B' = x lambda``, ``gamma' = delta`` and ``L' = 2r + 1 - L``. Otherwise
  ``B' = x^2 B``.

Even syndromes are formed where they are used, as ``S(2j) = S(j)^2`` by a
fixed linear map. Iteration 0 needs no multiplier. Its locator
``1 + S1 x`` is formed at the input port without a register and feeds the
discrepancy stage of iteration 1, which then holds the single product
``S1 S1^2`` behind the input delay. Iterations 1 to 6 take two stages each,
the discrepancy and then the update, so that no stage holds two general
multipliers in a row. The locator before iteration ``r`` has degree at most
``2r - 1`` and ``B`` at most ``2r``, so coefficients past those bounds get
neither a multiplier nor a register.

Iteration 7 takes one stage. Its discrepancy is formed during iteration 6,
from ``delta7 = gamma6 A + delta6 C`` with ``A = sum lambda_i S(15-i)`` and
``C = sum B_(i-1) S(15-i)`` over the locator and ``B`` that enter iteration
6. ``A`` and ``C`` are summed beside ``delta6``, and the two products beside
the update of iteration 6, so the value is exactly the discrepancy that
iteration 7 would form and no stage holds two multipliers in a row. A path
then has 13 stages and 151 general multipliers, ten more than with two
stages in iteration 7, and the solver 604.

General products in the KES, the closed-form solver and the logarithm are
formed with two Karatsuba levels (12 = 2 x 6, 6 = 2 x 3) followed by the
reduction. In a synthesis of 16 registered multipliers this took 190 cells
a multiplier against 245 for the schoolbook product.

The result is the length ``L`` and a locator equal to the one of the
textbook algorithm up to a nonzero factor. Coefficients above ``x^8`` are
dropped, which changes nothing for a codeword that can be accepted, because
such a coefficient can only appear once ``L`` exceeds 8.

6. Buffer and Chien budget
==========================

A codeword result is classified as it leaves the solver. Let ``deg`` be the
index of the highest nonzero coefficient.

- ``1 <= L <= 3`` and ``deg = L``: closed form. ``lambda0`` to ``lambda3`` are
  stored in the slot of the codeword index and its pending bit is set.
- ``4 <= L <= 8`` and ``deg = L``: Chien candidate. The first 16 candidates
  of the half, by index, are appended to the job list. Every later one counts
  as a deferral.
- Anything else is not decoded and not counted.

Each lane has 64 closed-form slots of 50 bits, 16 job entries of 118 bits, a
64-bit pending mask, a job count and a deferral count. Every slot and job
entry is clocked through its own zf_clock_gate, which its write select opens,
so the held bits need no hold multiplexer. A slot takes data only from the
solver path of its own codeword. The candidates of a read take consecutive
entries in codeword order, so the budget keeps the lowest indices, and the
job entries are written from ``KES_RATE`` shared ports, one for each entry
index modulo ``KES_RATE``. At most one codeword of a read drives each port, and
no entry has a source select. At commit,
the pending mask of the lane is copied. Each cycle the scan takes the lowest
codeword left in the copy, clears it there, and reads its slot one cycle later
through a one-hot select.

7. Closed-form solver
=====================

The roots ``X = a^d`` of the reversed locator
``lambda0 X^3 + lambda1 X^2 + lambda2 X + lambda3`` are found through
``U = lambda0 X``, which makes the polynomial monic without an inverse. All
three degrees end in the same form ``d = log(U) - log(lambda0) mod 4095``.

- Degree 1: ``U = lambda1``.
- Degree 2: ``U^2 + lambda1 U = lambda0 lambda2``. The map
  ``U -> U^2 + lambda1 U`` is linear over GF(2) with kernel ``{0, lambda1}``,
  so the equation is a 12 by 12 binary system. It is solvable exactly when
  the right-hand side lies in the image, which is the trace test of the
  usual substitution. The roots are a solution ``U0`` and ``U0 + lambda1``.
  ``lambda1 = 0`` means a double root and is rejected.
- Degree 3: with ``U = Y + lambda1`` the cubic becomes ``Y^3 + pY + q`` with
  ``p = lambda1^2 + lambda0 lambda2`` and ``q = lambda0 lambda1 lambda2 +
  lambda0^2 lambda3``. Its roots together with 0 form the kernel of the
  linearized map ``Y -> Y^4 + pY^2 + qY``. Three distinct roots exist exactly
  when ``q`` is nonzero and the kernel has dimension 2. With kernel basis
  ``Y1``, ``Y2`` the roots are ``Y1``, ``Y2`` and ``Y1 + Y2``.

Both systems are solved by one Gaussian elimination on 13 rows. Row ``k``
holds the image of ``a^k`` with ``a^k`` as its tag, and the affine row holds
the right-hand side of degree 2 with an empty tag. Pivots run over the 12
image bits, two per stage. A pivot row clears its own bit too, which empties
it, because a row is never read again once it is a pivot. The second pivot
of a stage is chosen for both values that the first pivot can leave in the
second bit, and picked once the first pivot is known, so the two
eliminations of a stage run side by side. Rows that never become a pivot
have a zero image, and their tags span the kernel. The affine row is solved
when its image is zero at the end, and its tag is then ``U0``. Both
candidates for the second pivot are cleared of the first bit before the
first pivot is known, which takes the flip off the path through the
elimination.

Each logarithm is taken by parts. Because 4095 = 63 x 65, ``x^65`` lies in
GF(64) and gives ``log x mod 63``, and ``x^63`` is a 65th root of unity and
gives ``log x mod 65``. Four multipliers in three stages form both powers.
Each part is read from a small table indexed by a few bits of the power (6
bits for GF(64), 9 bits for the roots of unity, chosen by the generator so
that they tell every member apart), and the table entries are already
weighted for the Chinese remainder theorem, so the two parts are added
modulo 4095. A decode is accepted when the system is solved and every
degree is below 3,920. The degrees are ordered by ranks from three parallel
compares and leave in ascending order.

8. Chien search
===============

8.1 Rounds and ownership
------------------------

Engine ``e`` takes job ``4r + e`` in round ``r``, so a lane with 16 jobs has
four rounds. Round 0 of a lane starts as soon as the engines are free and the
lane's first four jobs are stored, or its solver results are complete. Every
later round starts in the cycle after the previous round's last search cycle,
or later once its four jobs are stored or the lane is complete. Rounds never
wait for the commit, because their results go to the result store, which is
read only after the commit. Jobs are stored in codeword order and never
rewritten within a half, so a search started early searches exactly the jobs
that a search started at the commit would search. A lane with no jobs is
never searched early.

The engines belong to one lane from its round 0 until its half ends. An early
search is dropped, and its stored results are cleared, when the lane is cut,
when the lane starts a new solver read without having been committed, or when
the other lane is committed. In the last case the committed lane's round 0
starts one cycle after its commit. Under zf_sched none of these happens to a
lane with jobs, because such a lane is always committed or cut at the next
slot boundary. A cut reaches the engines from a register one cycle late,
which keeps the cut inputs off the path that loads the engines. A search that
starts early in the cycle of its lane's cut is therefore dropped in the next
cycle.

The commit inputs arrive late in the cycle, so they are kept off the job
selects as well. The first load of a round is formed from registers twice,
for a cycle with a commit and for one without, and the commit only picks one
of the two. Each engine then picks between two jobs that are already
selected: job ``e`` of the first lane for round 0, and job ``4(r + 1) + e`` of
the owning lane for the next round ``r + 1``.

8.2 Position network
--------------------

In search cycle ``c`` (0 to 30) an engine tests the degrees ``128c + k``,
``k`` = 0 to 127, by evaluating ``L(a^-d)``. Term register ``j`` holds
``lambda_j a^(-128cj)`` and is multiplied by the constant ``a^(-128j)`` each
cycle. Degrees 3,920 to 3,967 of the last cycle are masked.

The value at position ``k`` is ``lambda0`` plus a fixed GF(2)-linear function
of the 96 term bits. The term bits are cut into 16 groups of 6, and every
XOR combination of a group is built once, from the combinations of its two
halves of three bits. The half combinations are registered beside the
terms, from the terms' next value, so that their wide fan-out starts at a
register. Each of the 1,536 value bits is the XOR of one combination per
group and ``lambda0``, picked by the generated table ``CHIEN_ROW``. Groups of
six gave 19,852 cells an engine, groups of eight 20,334 and groups of four
21,602 (each engine synthesized alone), because the synthesis forms the
value bits from three-input XORs.

8.3 Root records and listing
----------------------------

The hits of a search cycle are registered, then grouped by eight positions and
ranked, and the ranks are registered ahead of the record update, which does
not fit behind them in one cycle. Each group that has a hit takes the next of
eight records (cycle, group, mask, hit count). A ninth such group marks an
overflow, which can only mean more roots than any accepted degree. The first
record update of a round clocks all eight records and clears every record that
no group takes. The records past the record count then hold zero, and the hits
below each record are summed from the records alone, without a compare against
the count. One cycle after a round's last record update, each engine takes its
records, the hit count below each record and the overflow into its result
register.

zf_outer_expand then lists the roots of one engine per cycle, in job order,
while the next round searches. The listing of a round ends at its last engine
with a job. A job is accepted when it did not overflow and its hit count
equals ``L``. The listed result (accept, codeword, count and eight degrees,
107 bits) is written into the store entry of its job. The store has one entry
per job, 16 in all, and is emptied when a lane's round 0 loads and when a
search is dropped. Each store entry, each engine record and each engine's
round result and job fields are clocked through a zf_clock_gate of their own,
opened by their write select.

9. Output order, done and relock cut
====================================

Chien results are delivered only after the closed-form scan and its pipeline
are empty, and never earlier than ``OUTER_FIRST_DEC`` cycles after the
commit. A head pointer reads the store in job order. A result that is being
listed for the head job is passed on in the cycle in which it is written. A
rejected job takes a cycle without a decode.

``i_discard_valid`` clears the buffer of a lane that is not delivering,
removes that lane's reads that are still in the solver, and marks the lane as
complete, so a later commit of it delivers nothing. A discard of the lane
whose half is being delivered, or of the lane committed in the same cycle, is
ignored, because a relock cut ends a block only at the end of the half that
it runs. A half can only be committed while no half is running and after its
last read has been stored.

``o_chien_defer`` is 6 bits wide, because a half can defer up to 48
codewords.

10. Decode hold
===============

The correction path takes every decode as it leaves, so the top level ties
``i_dec_hold`` low and no hold guard exists in the built design. In
simulation the assertion ``a_hold_guard_never_raised`` fails if the input is
ever raised. The parameter
``HOLD_GUARD`` (default 1) enables that assertion. Only the unit testbench
clears it, because it raises the hold on purpose to check the mechanism
below.

In a cycle in which the hold is high, the decode output is not taken:
``o_dec_valid``, ``o_dec``, ``o_done``, ``o_done_lane`` and ``o_chien_defer``
keep their values in the next cycle, and they are taken in the first cycle in
which the hold is low. A hold also stops a running half that shows no decode
at that moment. While no half runs, a hold only keeps a shown ``o_done``.

While a half runs, the hold stops the clock of the delivery stages through
one zf_clock_gate: the first-decode counter, the closed-form scan and solver,
the Chien round control, engines, root listing and result store, and the
head pointer. The output registers sit behind a second gate, which also keeps
the last decode and ``o_done`` while they are held after the half has ended.
The stages behind the output therefore keep every decode in flight, and the
half continues in the same state after the hold, with nothing lost or
repeated. The solver and the writes into the per-lane buffers do not stop,
because the solver feed has no hold. They belong to the other lane, whose
half is not running.

A held half releases the Chien engines later. The other lane's early search
can then start later than without the hold, and its ``o_done`` bound of
``OUTER_DONE_LATENCY`` assumes that the engines were free six cycles before
its commit (section 3).

The following assertions of zf_outer check the hold.

.. table:: Hold assertions

   ==========================  ================================================
   Assertion                   Property
   ==========================  ================================================
   a_hold_guard_never_raised   ``i_dec_hold`` is never high (with
                               ``HOLD_GUARD`` set)
   a_hold_keeps_output         A held decode or ``o_done`` is unchanged in the
                               next cycle
   a_hold_stalls_half          A held half stays running, and its first-decode
                               counter, scan, closed-form output and Chien head
                               are unchanged in the next cycle
   a_half_bound                ``o_done`` comes at most ``OUTER_DONE_LATENCY``
                               cycles after the commit, held cycles not counted
   ==========================  ================================================

11. Area
========

11.1 Structure estimates
------------------------

The share of zf_outer is 135,000 cells. About 5,000 of it were set aside for
a Chien candidate rule, which the specification does not adopt, so the
present function has 130,000. Each structure was estimated from the bits it
holds and the cost of a part synthesized alone, as in the specification's
area table, before the solver went from two paths to four. The estimates are
listed in the next table.

.. table:: Structure estimates

   ============================================  ==============  ==========  ==========
   Structure                                     Size            Two paths   Four paths
   ============================================  ==============  ==========  ==========
   Four Chien engines of 128 positions           6,144 value     76,800      76,800
                                                 bits
   Key-equation solver                           282 and 604     53,900      113,600
                                                 products
   Locator stores of both lanes, one flop a      10,176 bits     15,200      16,500
   bit behind entry gates, and their reads
   Closed-form solver                            1 decode a      17,600      17,600
                                                 cycle
   Result store, root listing, control and       1,712 bits      8,900       8,900
   hold gates
   Sum                                                           172,400     233,400
   ============================================  ==============  ==========  ==========

A solver path was taken as half of the synthesized two-path solver, 26,950
cells. The unregistered iteration 0 saves about 130 flops a path (the
syndromes, ``gamma``, one locator coefficient and the length). The single
stage of iteration 7 adds ten products a path, about 1,900 cells, and drops
the registers of one discrepancy stage, about 330 flops. Four paths then
come to 113,600. The paths are unfolded, because a read brings four codewords
every cycle. The four job ports of the buffer each pick one of four
codewords, about three cells a bit for 118 bits, against one two-way select a
port before, and the classification and slot count of two more paths add
about 150 cells. The stores themselves do not change, since every slot and
job entry is written from exactly one port.

The Chien engines and the KES are set by the half bound and the lane chain.
Sixteen jobs of 3,920 positions in four rounds of 31 cycles need 512
positions a cycle, and the solver rate is set by the lane chain of the
specification (section 4). Together they take about 190,400 cells, well over
the whole share.

11.2 Synthesis results
----------------------

The unit was synthesized at the slow corner for 2,353 ps (syn/zf.sdc), each
changed module as its own top and then the whole unit
(``make SYNTH_THREADS=2 build/synth/<module>/synth.log``). The results are
listed in the next table. Slack is by ideal clocks, before any repair.
zf_outer_expand is unchanged since its figures were taken, and
zf_outer_buffer since the figures of the four-path solver with two stages in
iteration 7. A module synthesized as its own top sees every input at a
quarter of the period, also where the unit drives it from a register.

.. table:: Synthesis results

   ======================  ========  =========  ===========  ==========
   Module                  Cells     Registers  Clock gates  Slack (ps)
   ======================  ========  =========  ===========  ==========
   zf_outer_kes             112,241     12,132            0        +340
   zf_outer_chien            84,642      6,037           60        +168
   zf_outer_chien_engine     19,152        983           11         +26
   zf_outer_closed           17,842      2,642            0        +221
   zf_outer_buffer           19,653     10,517          160        +191
   zf_outer_expand            2,571        468            0        +863
   zf_outer                 232,821     31,451          222        +146
   ======================  ========  =========  ===========  ==========

The unit grew by 59,062 cells against the estimate of 61,000. The solver
took 58,353 of it and the buffer 815. A first build of the four-path unit
missed the clock by 51 ps in the first elimination stage of the closed-form
solver and, once that was mended, by 29 ps from the cut inputs through the
early Chien start into the term registers, on paths that the solver change
does not touch. The
elimination stages now clear both candidates for the second pivot before the
flip is known (section 7), for 207 cells, and a cut reaches the engines from
a register (section 8.1).

The worst paths then ran from the commit input through the start of an early
Chien round and the job selects into the term registers, at +57 ps, and a
later build of the same function missed by 13 ps there. The commit now only
picks between two loads formed from registers (section 8.1), for about 1,000
cells by structure (two two-way selects of 118 bits in each of the four
engines). Clearing the unused root records (section 8.3) takes the record
count off the hit sums for a few cells. The unit grew by 1,350 cells, and
its worst path by ideal clocks now runs inside the closed-form solver, from
the logarithm into the degree check, at +146 ps. By the layout estimate of
the synthesis, the unit meets the clock with 61 ps to spare.
zf_outer_chien_engine alone has the least slack of the modules, from the
valid input of its record stage through the group ranks. In the unit that
input comes from a register, and the same path has 458 ps to spare.

11.3 Miss against the share
---------------------------

zf_outer is 97,821 cells over its share of 135,000, and 102,821 over the
130,000 that the present function may use. This is listed as a miss. The
structures that set it are the four Chien engines and the four KES paths,
about 190,400 cells. Two solver paths would save about 56,000 cells but add
13 cycles to the lane chain (section 4), and fewer positions a cycle would end
the fourth round past ``OUTER_DONE_LATENCY``.

One further lever was estimated and not built. The positions of one cycle can
be taken from cosets of the subgroup of order 63. The multipliers of a term
are then elements of GF(64), which act on each half of a GF(2^12) element
separately, so a value bit reads 48 term bits instead of 96. Two engines of
five cosets (315 positions a cycle, 13 cycles a round, eight rounds of two
jobs) would search 16 jobs in 104 cycles, for about 58,000 cells against
76,800. It changes ``OUTER_ROUND_CYCLES`` and the job order of the rounds,
which the scheduler's timing uses, and needs the roots of each job sorted
before they are listed and the positions past 3,919 masked in every cycle.
Even with it the unit would stay far over its share.

11.4 In the full-size design
----------------------------

The full-size run of ``make synth`` keeps every unit as a module of its own,
and zf_outer then maps to 257,931 cells against 232,821 alone (257,323 in
the run of the specification's table, section 14.2). The cause is
the kept module itself. Runs by hand outside make synthesized a wrapper that
held only zf_outer, under the unit constraints. They are listed in the next
table.

.. table:: zf_outer in a wrapper of its own

   ======================================  ====================  ========
   Unit in the wrapper                     Sources               Cells
   ======================================  ====================  ========
   Kept in place, ``i_dec_hold`` tied low  Before section 11.2   257,595
   Kept in place, ``i_dec_hold`` a port    Before section 11.2   257,384
   Kept and built apart, tied low          After section 11.2    257,656
   Flattened into the wrapper, tied low    After section 11.2    233,235
   ======================================  ====================  ========

The ports that zf_top ties or drives, its parameters and its other units
therefore play no part. In the kept unit the three-input XOR terms of the
Chien engines and of the solver are built from two-input XOR cells where the
unit alone uses full-adder cells. This adds about 18,100 cells to the engines
and 6,300 to the solver.

The full-size log of ``make synth`` gives the worst endpoint inside each
kept unit. In place, the worst path of zf_outer by ideal clocks has 83 ps to
spare, from the logarithm of the closed-form solver into its degree check.
The figures below were read by hand from the full-size netlists before and
after the changes of section 11.2, with the same constraints and ideal
clocks. The worst path into a Chien engine went from +80 ps to +410 ps. The
path from the record count of an engine into its result register, which
synthesis named as the latest by its layout estimate before the changes, had
+722 ps by ideal clocks and +7 ps by the estimate, which builds that sum as a
slow chain of adders where it finds the time. It now starts at the records
and has +982 ps.

12. Verification
================

The unit testbench (dv/unit/zf_outer) runs two passes of 42 halves back to
back, lanes alternating, with the solver fed ``KES_RATE`` codewords a cycle
from cycle 107 of each slot, so that its last read comes ``OUTER_COMMIT_GAP``
cycles before the commit at the next slot boundary. The expected decodes and
deferrals of each half come from the reference model: its syndromes, its
decoder, and its own Berlekamp-Massey step for the length and degree that the
budget counts. The testbench compares every decode, the done lane and the
deferral count, and checks the done cycle against ``OUTER_DONE_LATENCY``. The
halves are of these kinds:

- random, 0 to 10 errors per codeword,
- Chien budget exhausted, 17 to 47 candidates with 4 to 8 errors,
- worst case, 1 to 3 errors in codewords 0 to 47 and 4 to 8 in 48 to 63,
- closed form only, 1 to 3 errors in every codeword,
- shortened range, one error position at degree 3,920 or above,
- clean,
- relock cut after the solver feed, in the middle of it, and during the
  delivery of the lane's half,
- every codeword a Chien candidate, which defers 48,
- full rate with 16 degree-8 Chien jobs, six halves in a row with 8 errors
  in each of the codewords 48 to 63 and 0 to 3 in the others.

The second pass runs the same schedule of half kinds with new random contents
under random decode holds. A burst of 1 to 6 held cycles starts in 12% of the
cycles without one, from the first commit of the pass on. The slot grid of the
testbench stands still for one cycle after each held cycle, as an elastic
scheduler would. It stops one cycle after the hold, so commits, solver reads
and cuts also fall on held cycles. A decode and ``o_done`` are taken only in a
cycle without a hold, every taken decode is compared with the model in order,
and the done cycle is checked against ``OUTER_DONE_LATENCY`` with the held
cycles after the commit left out. The pass fails if no decode was ever held.

The unit testbench clears ``HOLD_GUARD``, because it raises the hold. The unit
test ``dv/unit/zf_outer_model`` ties the hold low with the guard on. It feeds
96 slots of random profiles, with random feed starts, gaps and cuts, and
compares every decode with the reference model.

Both testbenches pass in the event-driven simulator and in Verilator
(``make build/test/results/unit.zf_outer.sim.res`` and the ``.verilator.res``
targets of both), and in the event-driven simulator also from a two-state
random start of zf_outer, which covers the enable latches of the clock gates.
The figures of the runs are given in the next table.

.. table:: Unit test results

   ==========================================  ===========  ===========
   Figure                                      Simulator    Verilator
   ==========================================  ===========  ===========
   Latest ``o_done`` of tb_zf_outer, cycles    130          130
   after the commit
   Latest last root of the degree-8 halves     130          130
   Earliest decode of tb_zf_outer              20           20
   Held cycles and held decodes, hold pass     2,772, 644   2,711, 629
   Latest ``o_done`` of the hold pass,         128          130
   held cycles not counted
   Latest ``o_done`` of tb_zf_outer_model      123          116
   Earliest decode of tb_zf_outer_model        20           20
   ==========================================  ===========  ===========

The worst-case and full-rate degree-8 halves end at ``OUTER_DONE_LATENCY``,
with the last root listed in the same cycle.

The mutant ``m47`` (``>`` for ``>=`` in the record count of
zf_outer_chien_engine) changes nothing, because both conditions select
``RECORDS`` when the sum equals it. It is proved equivalent by the
equivalence checker (``make build/proof/mutant.m47.res``, tools/README.rst).
