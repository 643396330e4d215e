..
   ==========================================================================
   design_review.rst
   Faults found in the architecture and their cover
   ==========================================================================

###################################
Design review record
###################################

1. Scope
========

The architecture was reviewed twice before RTL design, by readers who had only
the requirements and the plan, and each later revision of the plan and of the
specification was reviewed in the same way. Each row below is a case that broke the plan,
the fix now in the specification, and the test or run that covers it. The
tests are named as in the Makefile (``make test``) and the model tests
(``make model-test``). A test that is listed in dv/tests/known_failures.txt
does not yet pass, and the README lists it among the known issues.

2. First review
===============

The findings of the first review are listed in the next table.

.. table:: First review

   ====  ========  ============================================================  ==============================================================  ===================================
   Id    Severity  Failing case                                                  Fix                                                             Test or run
   ====  ========  ============================================================  ==============================================================  ===================================
   R1    High      With three syndrome banks, a block that waits one slot for    The waiting block is loaded into the banks of its lane, whose   ``nonconverge_full_rate``,
                   its lane and the next block's first word need four banks,     block runs a last half that writes neither bank                 unit test ``zf_sched``
                   so one block in two loses its syndromes                       (specification 8.2, 8.5)
   R2    High      A ring of 26 rows restarted at relock lets a short row        A 2,652-word delay line on a free-running pointer               ``offsets``, ``bit_slip``
                   overwrite data not yet read                                   (specification 6.2)
   R3    High      A free-running slot grid is misaligned after a relock, and    Grid aligned to each admitted block, cut at half boundaries     ``lof_mid_block``, model test
                   restarting it truncates blocks at random points               (specification 8.2, 8.4)                                        ``relock_cut``
   R4    High      Flips concentrated on one macro stall the engines or land     Flip budgets per macro class for the half and the round, one    ``flip_class_adversarial``. Unit
                   after their word was read                                     flip engine per macro and flip stores sized by halves           tests ``tb_zf_xupd`` (STORE_FULL)
                                                                                 (specification 7.3, 9). The pending-flip assertion checks the   and ``tb_zf_bufctl`` (QUEUE_FULL,
                                                                                 deadline in simulation, and the events STORE_FULL, QUEUE_FULL   FLIP_LATE), whose event cases have
                                                                                 and FLIP_LATE report a breach in operation (specification       no run recorded here
                                                                                 9.4)
   R5    Medium    A deadline guard that stops blocks at once depends on queue   No timing-dependent guard, cuts only at half boundaries         ``lof_mid_block``. The FLIP_LATE
                   fill, which the model cannot reproduce                        on relock. No hold guard is built, and FLIP_LATE reports a      case of unit test ``tb_zf_bufctl``
                                                                                 late flip without stopping anything (specification 9.4)         has no run recorded here
   R6    High      An exact FAS match fails in 21% of frames at the operating    At most 3 of 48 FAS bits wrong counts as good in frame, MFAS    model test ``false_oof``,
                   point, so false OOF events ruin the residual error target     from a flywheel (specification 5.1, 5.3)                        unit test ``zf_rx_align``
   R7    Medium    A setting switched at a block boundary changes blocks in      Settings sampled with the block's last word and carried with    ``cfg_every_slot``
                   mid-decode                                                    it (specification 8.1, 12)
   R8    High      One lane's chain overruns its 272-cycle window at full rate   Four inner engines, Chien roots listed while the next round     ``worst_case_budget``
                   with three inner engines                                      searches, and a lane chain of at most 266 of its 272 cycles
                                                                                 (specification 1, 8.3)
   R9    High      The cell estimate exceeds the 450,000-cell limit              Per-unit shares and synthesis of each unit as it is built       ``make synth``
   R10   Medium    A bit flipped twice is counted twice by the correction        None within the storage limit, since an exact count needs a     ``counter_distance``, a known
                   counters                                                      flip parity plane of 851,968 bits (specification 11). The       failure, and ``awgn``
                                                                                 limitation is a known issue
   ====  ========  ============================================================  ==============================================================  ===================================

3. Second review
================

The second review worked five cases through the revised plan. The next table
gives each case, its status and its cover.

.. table:: Second review

   ====  ========  ============================================================  ==============================================================  ===================================
   Id    Severity  Failing case                                                  Fix or reason for none                                          Test or run
   ====  ========  ============================================================  ==============================================================  ===================================
   S1    High      One errored MFAS byte at lock loads a wrong multiframe count  The count is loaded only from two consistent received values    model test ``mfas_error_at_lock``,
                   and every later block straddles two real blocks               and reloaded after three consistent mismatches                  unit test ``zf_rx_align``
                                                                                 (specification 5.3)
   S2    High      Flips of a block's last half, queued behind a full queue,     Flip storage and deadline derived from the count rules, the     Unit test ``tb_zf_bufctl``,
                   land after the word was read and corrupt a later word         offer timing and the service rate of one engine per macro,      ``worst_case_budget``,
                                                                                 with the earlier halves' and the other lane's flips counted     ``flip_class_adversarial``. The
                                                                                 ahead. In the engine queues the last flip of a block lands at   FLIP_LATE case of ``tb_zf_bufctl``
                                                                                 most 60 cycles after its last slot, before the read at 71       has no run recorded here
                                                                                 (specification 9.3). The flip stores are not in that bound,
                                                                                 and FLIP_LATE reports a flip still pending at the read
                                                                                 (specification 9.4)
   S3    High      A retiring block's accepted Chien decode clears the outer     Syndrome writes are dropped in a block's final outer half,      unit test ``zf_sched``,
                   syndromes of the waiting block that shares its bank           with solved flags kept for the outer count (specification       ``nonconverge_full_rate``
                                                                                 8.5)
   S4    Medium    Sixteen update ports per cycle cannot fit the cell limit      Eight group ports per bank of two sub-ports each, group         ``make synth``, unit test
                                                                                 budgets of 16 and 12 crossings, and a cap of 160 corrected      ``zf_xupd_model``
                                                                                 bits per inner half (specification 7.3, 8.6). The cell counts
                                                                                 of zf_xupd and zf_sched stay far over their shares (README).
   S5    Medium    The storage total leaves out the transmit outer parity and    Outer parity is computed as rows leave the transmit store,      ``tx_loopback_clean``,
                   the receive tags                                              and receive tags are regenerated at the output                  ``los_relock``
   ====  ========  ============================================================  ==============================================================  ===================================

4. Area revision review
=======================

The area revision of the plan was reviewed in the same way. The next table
gives each finding, its fix and its cover.

.. list-table:: Area revision review
   :header-rows: 1
   :widths: 4 8 34 34 20

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - R11
     - High
     - The next block's first word adds to all inner accumulators one cycle
       after a block's last word, and group ports move too few codewords a
       cycle to empty them in time.
     - All syndromes of a block move into its lane's banks in the admission
       cycle. The outer half of the last iteration writes neither bank,
       and the inner count is taken after the last inner half
       (specification 8.5).
     - Unit test ``zf_sched`` (handoff case), ``back_to_back``,
       ``nonconverge_full_rate``
   * - R12
     - High
     - With the Chien budget of 16, lowest index first, most Chien jobs of
       iterations 1 and 2 at the operating point go to codewords with more
       than eight errors, so the budgeted schedule leaves 840,206 payload
       bit errors in 4.0 x 10^9 against fewer than 10.
     - Budget and order unchanged. Over five seeds of 4 x 10^9 bits with
       group budgets of 64, the budgeted count is 1,143,089 per 4 x 10^9
       bits, 393,812 with skip-unchanged and the outer limit 2:8, and 517
       with skip-unchanged and 32 split tests a half without the inner cap,
       against 183 without budgets, which itself misses the target. No rule
       comes within the spread of the count without budgets, so none is
       adopted, and the target is listed as missed (model description 7).
     - ``make ber`` with ``MODEL_OUTER_LIMIT``, ``MODEL_SKIP_UNCHANGED`` and
       ``MODEL_SPLIT_TESTS`` over five seeds, model tests
       ``chien_unchanged_skip``, ``chien_split_first``,
       ``chien_outer_limit``, ``chien_split_tests``
   * - R13
     - High
     - One power unit per group port drains one correction a cycle, so the
       corrections of the last decodes of a half on one group land long
       after the last decode and overrun the lane bound.
     - Group budgets of 16 crossings per outer group in an inner half and
       12 per inner group in an outer half, with the drain as a row of the
       worst case of each half (specification 8.3, 8.6). With two writes a
       group port cycle both worst cases fit one lane, in 266 of its 272
       cycles.
     - ``inner_tail_group``, ``chien_round_group``, ``inner_outer_group``,
       ``outer_inner_group``, proofs ``xupd_group_outer`` and
       ``xupd_group_inner``
   * - R14
     - High
     - The shares cannot hold the named structures, in particular the
       key-equation solver at the rate that the lane bound needs.
     - Each unit was estimated by structure before its rework
       (specification 14), and the solver takes four codewords a cycle,
       which the lane bound needs at full rate (zf_outer microarchitecture,
       section 4).
     - ``make synth``
   * - R15
     - High
     - A bank bit with a gated increment and a clear costs at least three
       cells, so the banks alone nearly fill the share, and the shares left
       nothing for the top level.
     - Banks rotate for reading and sit behind a clock gate per codeword, so
       a bit is three cells with no read multiplexer, and four with the
       select between the two sub-ports of a group port (zf_sched
       microarchitecture, section 8). ``make synth`` reports
       the full-size design beside the sum of the units.
     - ``make synth``

5. Review of the revised specification
======================================

The specification of the decode-path rebuild (update groups and their
budgets, elastic timing inside a half, the handoff at the block boundary,
the flip deadline and the operating point) was given, with the requirements
and the interface specification only, to one reviewer who had no part in it.
Its findings are listed in the next table. Open findings stand in the
README's known issues.

.. list-table:: Review of the revised specification
   :header-rows: 1
   :widths: 4 8 40 30 18

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - T1
     - High
     - The residual-error target is missed at the operating point. The
       group budgets of 16 and 12 raise the budgeted count from 840,206 to
       2,975,321 payload bit errors in 4.0 x 10^9, and even without group
       budgets the Chien budget of 16 leaves 840,206 (specification 7.6,
       8.6).
     - Open. The budgets stay at 16 and 12, with which both worst-case
       halves take 266 of the lane's 272 cycles (specification 8.3).
       Sixteen groups a code would cut the count at 16 and 12 to about a
       third at the cost of eight more group ports a bank (model
       description 7.6). The miss is listed.
     - ``make ber``, ``make ber MODEL_BER_ARGS="--group 64"``
   * - T2
     - High
     - When both halves of one iteration reach their worst cases, the inner
       half of the retiring block reads outer syndromes until slot cycle
       152, while a waiting block's syndromes move into the same lane's
       banks at cycle 135 (specification 8.3, 8.5).
     - Fixed in part. The outer commit waits until the lane's last solver
       read is ``OUTER_COMMIT_GAP`` cycles old, and a waiting block's
       syndromes move only once the other lane's solver read is over
       (specification 8.3, 8.5). Specification 8.5 now ends that read by
       cycle 116 of the slot, so a waiting block never meets it, and
       ``a_admit_has_lane`` is an assertion of that.
     - ``wait_solver_read`` and ``admit_read_open``, in which every half is
       at its worst case, pass in both simulators
   * - T3
     - High
     - An outer half that follows an inner half held past its slot has no
       stated start, and waiting would carry 17 cycles of slip into every
       iteration, so the last half of a block could end after its first
       word is read (specification 8.3, 9.2).
     - Fixed. A half that is open at its slot end is evaluated when it
       lands, and the lane takes its step then. Both worst halves fit the
       lane's 272 cycles (266), so the lane never falls behind the grid
       (specification 8.3).
     - ``wait_worst_halves``, which passes in both simulators
   * - T4
     - High
     - The flip deadline assumes that every flip of a slot is offered to
       the receive store within 32 cycles of the slot end. Fixed port
       priority lets the next slot's flips to one class go first, so the
       last flips of a block can be offered after its first word is read
       (specification 9.1, 9.2).
     - Fixed in the specification. The engine of each macro applies its
       flips in queue order, and the deadline of specification 9.3 is
       derived from the half and round budgets and the queue depth, with no
       assumption about offer order. zf_xupd still keeps flip stores ahead
       of its ports, which the derivation does not cover, so the deadline
       of the RTL rests on the pending-flip assertion in simulation. Listed.
       In operation a flip still pending at its block's first read raises
       FLIP_LATE (specification 9.4).
     - ``retire_class_burst``, which passes in both simulators. The
       FLIP_LATE case of the unit test ``tb_zf_bufctl`` has no run
       recorded here
   * - T5
     - Medium
     - Whether an admitted block enters the free lane or waits depends on
       when the previous block's last half ends, which timing inside a
       half leaves free. With a relock in the next slot, the block is
       either cut after its first half or dropped (specification 8.2).
     - Fixed in the specification and the model. Admission is decided from
       slots alone (specification 8.1, 8.2). A block that stops early at its
       half of the admission slot keeps its lane busy for that admission,
       whenever the half is evaluated, so the new block waits one slot.
     - ``relock_lane_entry``, ``admit_unsettled_clean``,
       ``early_stop_relock``, ``admit_nine_chien_relock`` and model test
       ``admission_slots``, which pass. The RTL decides admission by slots
       too
   * - T6
     - Medium
     - The drain of one lane's outer half can meet the first updates of the
       other lane's next outer half at one inner group port, and no
       priority is stated (specification 8.6).
     - Fixed. An outer half commits only after the outer decoder has
       delivered the other lane's outer half, and its first decode comes
       ``OUTER_FIRST_DEC`` = 20 cycles after the commit, later than the 11
       cycles of the other lane's drain, so two outer drains never meet at a
       port (specification 8.6).
     - ``outer_drain_meet``, which passes in both simulators
   * - T7
     - Low
     - The stated condition for the two worst cases to fit one lane was
       wrong.
     - Fixed. Specification 8.3 derives both worst cases from the rates,
       latencies and budgets. With two writes a group port cycle they take
       122 + 144 = 266 of the lane's 272 cycles.
     - Arithmetic of specification 8.3
   * - T8
     - Low
     - A block's last half clears no syndromes and adds no increments, so
       the stored syndromes differ from those of the held data after it.
     - The banks of a block are never read again after its last half
       begins, so the invariant holds for every syndrome that is read.
       Specification 8.5 states the exception.
     - Model tests ``uncorrectable_counts``, ``parity_corrections``
   * - T9
     - Low
     - The counters of a waiting block that a relock drops were not stated.
     - Fixed. A dropped waiting block is counted as cut, with zero
       uncorrectable counts and in no other counter (specification 8.4).
     - ``relock_drop_wait``, with every counter against the model, which
       passes in both simulators

6. Third revision review
========================

The third revision of the plan (lane margin, flip path, Chien candidates and
a third area attempt) was reviewed in the same way. The findings that have
a top-level scenario are listed in the next table. The fix column gives what
the specification now states, which the rebuild of zf_sched, zf_xupd and
zf_bufctl may change.

.. list-table:: Third revision review
   :header-rows: 1
   :widths: 4 8 34 34 20

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - R16
     - High
     - The second Chien round commits a full group budget of corrections on
       inner group 0, which the next inner half of the lane reads first. At
       one write a cycle per group the read of group 0 starts late, and the
       lane chain overruns the slot.
     - Fixed. The budget is 12 crossings per inner group in an outer half,
       and each group port writes two codewords a cycle, so the drain after
       the last result is 11 cycles, a row of the worst case of the outer
       half (specification 8.3, 8.6). Both worst cases together take 266 of
       the lane's 272 cycles. A late outer half is evaluated when it lands
       and delays the lane's next half. Per-group readiness is not built.
     - ``chien_inner_group0``, which passes in both simulators
   * - R17
     - High
     - Both lanes' halves of one slot reach their flip budgets on one macro,
       with the last decodes of a block's last half on it, so the flips of
       that half queue behind the other lane's and land late.
     - One read-modify-write engine per macro that serves both lanes in
       queue order, round budgets of 8 flips per class for 32 inner
       codewords or four Chien decodes beside the half budgets of 20 and 13,
       and a deadline of B+195 against the read at B+206 that counts the
       other lane's flips and the earlier halves' (specification 7.3, 9.1,
       9.3). The deadline covers the engine queues. A push into a full
       engine queue raises QUEUE_FULL, and a flip still pending at its
       block's first read raises FLIP_LATE (specification 9.4).
     - ``flip_budget_macro``, which passes in both simulators. The
       QUEUE_FULL and FLIP_LATE cases of the unit test ``tb_zf_bufctl``
       have no run recorded here
   * - R18
     - High
     - Four-error inner decodes on every engine while the flip queues are
       full leave more flips in flight than the flip storage holds, so a
       flip is lost or a store overflows.
     - Open in proof. No producer is held. zf_bufctl has one flip engine
       per macro, so a port's flip is taken whenever its macro's queue has
       room, and zf_xupd's flip stores hold two inner halves (320
       positions) and one outer half (272). The store bound is not proved
       (specification 9.2). Listed. A write into a full store bank raises
       STORE_FULL (specification 9.4).
     - ``flip_queue_hold``, which passes in both simulators.
       ``flip_engine_flood``, ``flip_engine_gaps`` and
       ``stress_flip_engine``, which load the seven macros of one set
       m mod 8 = e from both lanes in every half, overflowed the inner flip
       store with the eight shared engines and pass in both simulators with
       one engine per macro, as does ``flip_inner_store_short``, the
       shortest such stream found. The flip store proofs of the formal
       proofs document (section 4). The STORE_FULL case of the unit test
       ``tb_zf_xupd`` has no run recorded here
   * - R19
     - Medium
     - With skip-unchanged, a retiring block's last Chien decodes set
       failure flags on codewords that already belong to the next block in
       that lane, so the RTL denies a Chien job that the model gives.
     - Not adopted, so nothing is built. The model's rule sets no flag in a
       block's last half and clears a lane's flags when a block's outer
       syndromes are loaded (model description 7.5).
     - Model test ``chien_unchanged_handoff``, at block level and through
       the receive chain
   * - R20
     - Medium
     - A split test of about 18 stages ahead of the first Chien round does
       not fit the inner slot.
     - Not adopted. The model runs it only on the candidates after the
       first round, at most N a half. With one test a cycle, round 1 would
       start N + 18 cycles after round 0 against 31 available, and two to
       three test pipelines of about 105,000 cells each would be needed
       (model description 7.5).
     - ``make ber`` with ``MODEL_SPLIT_TESTS`` = 16, 24 and 32 over five
       seeds, and model test ``chien_split_tests``

7. Review of the third revision's specification
===============================================

The specification of the third revision was reviewed by working cases at
full rate through it and the requirements only. The findings are listed in
the next table. Open findings stand in the README's known issues, and
scenarios that fail are listed in dv/tests/known_failures.txt.

.. list-table:: Review of the third revision's specification
   :header-rows: 1
   :widths: 4 8 36 12 40

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - V1
     - High
     - The chosen budgets leave far more residual errors than target 2
       allows at the operating point, and the miss is not listed.
     - Open. No Chien candidate rule brings the budgeted count within the
       spread of the count without budgets, which itself misses the target
       (183 per 4 x 10^9 bits over five seeds, model description 7). Listed.
     - ``make ber`` (both rates, 16,345 blocks, budgeted and unbudgeted)
   * - V2
     - High
     - Back-to-back blocks at full rate. An inner half 6 that starts late
       after a worst outer half and ends with 16 crossings on one outer
       group is still reading outer syndromes for the solver when the
       waiting block is admitted to its lane.
     - Fixed in part. The commit of outer half 6 waits for the commit gap,
       so the late solver read no longer meets it. A waiting block whose
       other lane's solver read is still open at admission is refused and
       counted as cut (specification 8.5, ``a_admit_has_lane``), and the
       staging of the arriving block's outer syndromes is not built.
       Specification 8.5 now bounds the read to cycle 116 of the slot, which
       the lane bound of 8.3 gives.
     - ``wait_group0_read`` and ``admit_read_open``, which pass in both
       simulators. The unbounded lane-bound proof at full cycle counts,
       which covers the move, is undecided (known failure).
   * - V3
     - High
     - A waiting block whose iterations 5 and 6 both reach the worst case
       commits its last half late, so its last flips can land after the
       first word of the block is read.
     - Fixed for the lane. Both worst cases of one iteration take 266 of
       the lane's 272 cycles, so every commit comes in its boundary cycle
       (specification 8.3). The flip stores of zf_xupd have no proved bound,
       so the deadline of the RTL still rests on the pending-flip assertion
       (listed). In operation a flip still pending at the block's first read
       raises FLIP_LATE (specification 9.4).
     - ``wait_last_iterations``, which passes in both simulators, with
       ``a_no_pending_at_read`` of zf_bufctl on in every test. The
       cycle-exact model of one engine (``make flip-model``) queues the tail
       of the deadline on one macro (specification 9.3). The FLIP_LATE case
       of the unit test ``tb_zf_bufctl`` has no run recorded here.
   * - V4
     - High
     - Bursts of four-correction decodes that fill one outer group each
       stall the inner half at the four-entry group FIFOs, so the half runs
       past its bound.
     - Fixed. The group FIFOs are as deep as their budgets and write two
       codewords a cycle, and no hold at acceptance is built, so nothing
       stalls the inner half (R21, R22). A push into a full group FIFO
       raises GROUP_FULL (specification 9.4).
     - ``group_fifo_bursts``, which passes in both simulators, with the
       half bound assertions of zf_sched on. The zf_sched and zf_xupd unit
       scenario is not written. The GROUP_FULL case of the unit test
       ``tb_zf_xupd`` has no run recorded here.
   * - V5
     - High
     - The worst case of a half leaves out the hold after its last result
       while a flip engine's queue is full, so a half can end far past its
       bound.
     - Fixed by leaving the hold out (R21). No half waits for a flip
       queue, so the worst case of section 8.3 has no hold row. The round
       budgets defer the tail that the scenario builds. A flip waits at its
       port while the queue of its macro is full, and a push into a full
       queue raises QUEUE_FULL (specification 9.1, 9.4).
     - ``flip_engine_tail``, with the tail that the round budget allows
       (8 flips of one class in the last inner result). No proof that every
       half is evaluated within its bound is written. The QUEUE_FULL case
       of the unit test ``tb_zf_bufctl`` has no run recorded here.
   * - V6
     - High
     - The structure estimates add up to far more cells than the limit.
     - Open. ``make synth`` gives 889,957 cells for the full-size design
       with the units kept in place, against 450,000, after the lane
       rework added the four-path solver and the second power unit of
       every group port, and the flip path rework one flip engine per macro
       and the outer flip store of 272 positions. Each unit over its share
       is listed with the structure that sets it.
     - ``make synth``, per unit and at full size
   * - V7
     - Medium
     - A lane iteration at its worst case takes more than the 272 cycles of
       two slots, and the lag passes to the other lane and the next block.
     - Fixed. The lane needs 266 cycles from commit to commit with both
       worst cases, so no lag arises (specification 8.3).
     - The zf_sched unit test ``zf_sched_bound`` and the stress runs, which
       print the latest lane step after its boundary. The unbounded proof
       at full cycle counts is undecided (known failure).
   * - V8
     - Medium
     - A block that stops clean at an outer half with 16 Chien decodes is
       evaluated after the next block's last word, so the design makes that
       block wait while the model starts it. A relock in the next slot then
       cuts them differently.
     - Fixed in the specification, the model and the RTL, by the rule of
       T5. A block that stops early at its half of the admission slot keeps
       the lane busy for that admission (specification 8.2).
     - ``admit_unsettled_clean`` (16 Chien jobs in every early stop, no
       relock) and ``early_stop_relock``, which pass.
   * - V9
     - Medium
     - The storage total exceeds 1.1 Mbit, and the transmit delay is longer
       than the inner parity needs.
     - No fault. The transmit store is 15 macros of 256 by 64 bits, since
       the outer parity is computed as a row leaves it, so the 67 macros
       hold 1,097,728 bits, under 1.1 Mbit (specification 6.2). A shorter
       transmit delay would save one macro and is not taken.
     - ``make synth`` for the macro list. The transmit test at a shorter
       delay is not written.
   * - V10
     - Low
     - The unit structure differs from the requirements without a stated
       reason, and one example contradicts ``OUTER_DONE_LATENCY``.
     - Fixed in the specification. Section 1 states the two departures
       from the requirements' unit list with their reasons and that
       crossings of one codeword that meet in a cycle are merged, and the
       drain example of section 8.6 is given at the outer done bound.
     - Unit test ``zf_outer`` (16 Chien jobs of degree 8 against the
       done bound)
   * - V11
     - Low
     - A bit that one decode miscorrects and a later decode restores adds 1
       to each corrected-bit counter, while the Hamming distance is 0. The
       stored inner syndromes also differ from those of the held data after
       a block's last half.
     - No fix. The double count stands in the known issues (R10), and
       specification 8.5 states that the outer half of the last iteration
       leaves its banks unchanged, because no decode reads them again.
     - ``miscorrect_restore``, which passes in both simulators. The assertion of the syndrome
       invariant is not written.
   * - V12
     - Low
     - The transmitter never relocks, so a step in the client's frame phase
       leaves the output misframed until reset.
     - No change. A start-of-frame that disagrees with the transmitter's
       frame counter is reported and ignored (specification 10). Only the
       block's reset re-frames the transmitter, and it also takes the
       receive direction out of frame, refills the receive store and returns
       every register to its reset value.
     - Not written

8. Fourth revision review
=========================

The fourth revision of the plan (the lane bound by construction, flips off
the lane chain and admission decided from slots) was reviewed in the same
way. Its findings are listed in the next table with the results of the
build that has the solver at four codewords a cycle, group ports of two
writes a cycle and admission by slots. Every scenario named in the table
passes in both simulators, bit exact against the model with every assertion
on, and prints the latest lane step after its boundary, which was 0 cycles
in each (``make test``). Of the flip engine scenarios, which were added
later, those that miss their own load or case checks are listed as known
failures.

.. list-table:: Fourth revision review
   :header-rows: 1
   :widths: 4 8 34 30 24

   * - Id
     - Severity
     - Failing case
     - Fix or reason for none
     - Test or run
   * - R21
     - High
     - With a hold at acceptance, inner round 6 (codewords 192 to 223) and
       codewords 248 to 251 each put 8 flips on one macro, within the half
       and round budgets. About four flips are still queued when 248 to 251
       arrive, so the front waits for eight landings and codewords 252 to
       255 reach the crossings late. Chien results 13 to 16 do the same in
       an outer half, and the lane chain reaches about 301 cycles in every
       iteration.
     - No hold at acceptance is built, so crossings leave at acceptance and
       no legal stream stalls a decoder. The narrow flip buffer per engine
       was sized from the class and round budgets at 205 to 231 entries with
       up to 24 pushes a cycle, about 284,000 cells (zf_xupd
       microarchitecture, section 3.6), so the flip stores of zf_xupd stay
       in its place, with one flip engine per macro in zf_bufctl. Their
       bound is not proved, which is listed as a known issue, and a write
       into a full store bank raises STORE_FULL (specification 9.4). The
       decode hold input of zf_outer is tied low at the top level, so no
       hold guard is built, and an assertion checks in simulation that the
       hold is never raised.
     - ``flip_round_macro``: every inner half accepts one issue group of
       round 6 and one of round 7 with 8 flips each on one macro
       (codewords 248 to 251 in inner half 5), and every outer half two
       decodes of its last Chien round with 8 flips on that macro.
       ``flip_engine_flood`` and ``flip_engine_gaps`` load all seven
       macros of one set in every half of both lanes, and
       ``flip_cluster_inner`` and ``flip_cluster_both`` order the flips
       macro by macro. All pass bit exact with every assertion silent and
       reach their own load checks. The STORE_FULL case of the unit test
       ``tb_zf_xupd`` has no run recorded here.
   * - R22
     - High
     - Group FIFOs of four entries serialize the ports. Codewords 224 to 255
       with three errors each, the 12 errors of each run of four codewords
       on one outer group, groups 0 to 7 in consecutive result cycles, hold
       the front 8 cycles a burst while one port drains. The last burst
       enters 56 cycles late and the chain reaches about 311 cycles.
     - Each group FIFO is as deep as its group budget, takes a whole
       cycle's crossings and writes two codewords a cycle, any two of its
       group, with crossings of one codeword joined into one write
       (specification 8.6). A push into a full group FIFO raises
       GROUP_FULL (specification 9.4).
     - ``group_burst_runs``: that pattern in inner half 1 and a last Chien
       round of four eight-error decodes on inner groups 0 to 3 in outer
       half 1 of every block. The group port proofs (unbounded at reduced
       budgets) and the zf_xupd unit test, which measures drains of 13 and
       11 cycles. The GROUP_FULL case of the unit test ``tb_zf_xupd`` has
       no run recorded here.
   * - R23
     - High
     - The flip deadline assumes that a block's last half commits at its
       boundary. With the group bursts of R22 in the block's last inner
       half, the commit waits about 48 cycles for that half's drain, and the
       last flips land after the first read of the block.
     - Both worst-case halves fit the lane's 272 cycles (266, specification
       8.3), so every commit comes in its boundary cycle and lambda_max is
       0. The deadline of specification 9.3 is taken from that commit. It
       covers the engine queues, not the flip stores of R21. A flip of the
       block still pending at its first read raises FLIP_LATE
       (specification 9.4).
     - ``last_inner_bursts``: codewords 224 to 255 with three errors each,
       groups 0 to 7 in consecutive result cycles, deferred by the group
       budget until inner half 6 of every block, with
       ``a_no_pending_at_read`` on. The proof that no flip is pending at a
       block's first read is not built. ``flip_tail_read_first`` puts the
       last half's flips for block words 0 to 10 behind closed-form flips
       on their engine, with the other lane's inner half on the same
       engine. With the eight shared engines the outer flip store overflowed
       before the first read. With one engine per macro and the outer store
       of 272 positions every output word matches the model and
       ``a_no_pending_at_read`` is silent, and the scenario passes with its
       load check. ``flip_outer_store_short``, the
       shortest overflowing stream found before, passes. The FLIP_LATE
       case of the unit test ``tb_zf_bufctl`` has no run recorded here.
   * - R24
     - Medium
     - Smaller groups and per-group readiness shorten no worst-case drain,
       because the inner read follows index order and the last Chien round
       can load inner group 0. Group budgets of 48 to 64 would need 5 to 7
       power units a port.
     - Drains are stated in power units a port, two a port, not tied to
       codewords. Readiness is left out of the bound, and the budgets stay
       at 16 and 12. With the solver at four codewords a cycle both worst
       halves take 266 of the lane's 272 cycles.
     - The worst-case table of specification 8.3, the zf_sched unit test
       with both worst halves back to back at the latencies of the table
       (``zf_sched_bound``), ``worst_halves_lane`` (12 blocks) and
       ``stress_worst`` (24 blocks in ``make stress``), and the cells of
       ``make synth`` (README).
   * - R25
     - Medium
     - An admission in the last cycle of a slot can meet the due lane's
       non-final outer half before its evaluation, since a third Chien
       round ends after the slot. If that half ends clean, the design and
       the model choose different lanes, and a relock in the next slot
       then cuts the block in one of them only.
     - Admission is decided from slots alone in the specification, the
       model and the RTL (specification 8.1, 8.2). A block that stops early
       at its half of the admission slot frees its lane from the next
       admission on.
     - ``admit_nine_chien_relock`` (nine Chien jobs), ``early_stop_relock``
       (16), ``admit_unsettled_clean``, ``admit_read_open``, the model test
       ``admission_slots`` and the admission cases of the zf_sched unit
       test.
