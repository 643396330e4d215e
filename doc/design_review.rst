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
the requirements and the plan. Each row below is a case that broke the plan,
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
   R4    High      Flips concentrated on one macro stall the engines or land     Flip budget per macro class and half, queues sized to the       ``flip_class_adversarial``
                   after their word was read                                     budgets, pending-flip assertion (specification 7.3, 9)
   R5    Medium    A deadline guard that stops blocks at once depends on queue   No timing-dependent guard, cuts only at half boundaries         ``lof_mid_block``
                   fill, which the model cannot reproduce                        on relock
   R6    High      An exact FAS match fails in 21% of frames at the operating    At most 3 of 48 FAS bits wrong counts as good in frame, MFAS    model test ``false_oof``,
                   point, so false OOF events ruin the residual error target     from a flywheel (specification 5.1, 5.3)                        unit test ``zf_rx_align``
   R7    Medium    A setting switched at a block boundary changes blocks in      Settings sampled with the block's last word and carried with    ``cfg_every_slot``
                   mid-decode                                                    it (specification 8.1, 12)
   R8    High      One lane's chain overruns its 272-cycle window at full rate   Four inner engines, Chien roots mapped during the search, a     ``worst_case_budget``
                   with three inner engines                                      written budget of 248 cycles
   R9    High      The cell estimate exceeds the 450,000-cell limit              Per-unit shares and synthesis of each unit as it is built       ``make synth``
   R10   Medium    A bit flipped twice is counted twice by the correction        None within the storage limit. The Hamming check skips blocks   ``awgn``
                   counters                                                      with a repeated flip, and the limitation is a known issue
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
   S2    High      Flips of a block's last half, queued behind a full queue,     Flip storage depth and deadline derived from the count          unit test ``zf_bufctl``,
                   land after the word was read and corrupt a later word         rules, the offer timing and the service rate of a class,        ``worst_case_budget``,
                                                                                 with the earlier halves' and the other lane's flips counted     ``flip_class_adversarial``
                                                                                 ahead. The last flip of a block lands at most 68 cycles after
                                                                                 its last slot, before the read at 71 (specification 9.2)
   S3    High      A retiring block's accepted Chien decode clears the outer     Syndrome writes are dropped in a block's final outer half,      unit test ``zf_sched``,
                   syndromes of the waiting block that shares its bank           with solved flags kept for the outer count (specification       ``nonconverge_full_rate``
                                                                                 8.5)
   S4    Medium    Sixteen update ports per cycle cannot fit the cell limit      Eight update ports per bank, and a cap of 512 corrected bits    ``make synth``, unit test
                                                                                 per inner half (specification 7.3). The cell counts of          ``zf_xupd_model``
                                                                                 zf_xupd and zf_sched stay far over their shares (README).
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
       cycle. A last half writes neither bank, and the inner count is taken
       after the last inner half (specification 8.5).
     - Unit test ``zf_sched`` (handoff case), ``back_to_back``,
       ``nonconverge_full_rate``
   * - R12
     - High
     - With the Chien budget of 16, lowest index first, most Chien jobs of
       iterations 1 and 2 at the operating point go to codewords with more
       than eight errors, so the budgeted schedule leaves 840,206 payload
       bit errors in 4.0 x 10^9 against fewer than 10.
     - Budget and order unchanged. Skipping a failed codeword until an
       increment reaches it leaves 316,045 errors. A split test ahead of the
       budget leaves 8, but costs about 150,000 cells at the solver's rate.
       Neither is adopted, and the target is listed as missed (model
       description 7).
     - ``make ber`` with and without ``--skip-unchanged`` and
       ``--split-first``, model tests ``chien_unchanged_skip``,
       ``chien_split_first``
   * - R13
     - High
     - One power unit per group port drains one correction a cycle, so the
       corrections of the last decodes of a half on one group land long
       after the last decode and overrun the lane bound.
     - Group budgets of 16 crossings per outer group in an inner half and
       12 per inner group in an outer half, with the drain as a row of the
       worst case of each half (specification 8.3, 8.6). The two worst cases
       still do not fit one lane together, which is listed.
     - ``inner_tail_group``, ``chien_round_group``, ``inner_outer_group``,
       ``outer_inner_group``, proofs ``xupd_group_outer`` and
       ``xupd_group_inner``
   * - R14
     - High
     - The shares cannot hold the named structures, in particular the
       key-equation solver at the rate that the lane bound needs.
     - Each unit was estimated by structure before its rework
       (specification 14), and the solver keeps two codewords a cycle, which
       the lane bound needs at full rate (zf_outer description 4).
     - ``make synth``
   * - R15
     - High
     - A bank bit with a gated increment and a clear costs at least three
       cells, so the banks alone nearly fill the share, and the shares left
       nothing for the top level.
     - Banks rotate for reading and sit behind a clock gate per codeword, so
       a bit is three cells with no read multiplexer. ``make synth`` reports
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
     - Open. The budgets are the largest that the lane bound allows at one
       correction a cycle per group port. Sixteen groups a code would cut
       the count at 16 and 12 to about a third at the cost of eight more
       power units a bank (model description 7.6). The miss is listed.
     - ``make ber``, ``make ber MODEL_BER_ARGS="--group 64"``
   * - T2
     - High
     - When both halves of one iteration reach their worst cases, the inner
       half of the retiring block reads outer syndromes until slot cycle
       152, while a waiting block's syndromes move into the same lane's
       banks at cycle 135 (specification 8.3, 8.5).
     - Open. It needs the two worst cases in one lane, which do not fit the
       lane bound today (T7). The move must wait for the solver read, or the
       worst cases must fit.
     - ``wait_solver_read``
   * - T3
     - High
     - An outer half that follows an inner half held past its slot has no
       stated start, and waiting would carry 17 cycles of slip into every
       iteration, so the last half of a block could end after its first
       word is read (specification 8.3, 9.2).
     - Open, same cause as T2. The half bound assertions of zf_sched fire
       in that case.
     - ``wait_worst_halves``
   * - T4
     - High
     - The flip deadline assumes that every flip of a slot is offered to
       the receive store within 32 cycles of the slot end. Fixed port
       priority lets the next slot's flips to one class go first, so the
       last flips of a block can be offered after its first word is read
       (specification 9.1, 9.2).
     - Open. The pending-flip assertion at every output read catches a
       late flip in simulation.
     - ``retire_class_burst``
   * - T5
     - Medium
     - Whether an admitted block enters the free lane or waits depends on
       when the previous block's last half ends, which timing inside a
       half leaves free. With a relock in the next slot, the block is
       either cut after its first half or dropped (specification 8.2).
     - Open. Lane freedom must be decided from slot-level events only.
     - ``relock_lane_entry``
   * - T6
     - Medium
     - The drain of one lane's outer half can meet the first updates of the
       other lane's next outer half at one inner group port, and no
       priority is stated (specification 8.6).
     - Open. The ports must be stated per lane, or the priority and its
       cost in the drain rows.
     - ``outer_drain_meet``
   * - T7
     - Low
     - The stated condition for the two worst cases to fit one lane was
       wrong.
     - Fixed. With ``OUTER_DONE_LATENCY`` = 127 the condition is
       ``GROUP_BUDGET_IN`` + ``GROUP_BUDGET_OUT`` <= 19 (specification 8.3).
       The budgets sum to 28, which is listed.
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
     - Open. A dropped block counts only in ``BLK_CUT`` in the model and
       the RTL, and the specification does not yet say so.
     - ``relock_drop_wait``, with every counter against the model. It
       fails, because the RTL does not count the dropped block as cut.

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
     - The budget is 12 crossings per inner group in an outer half, written
       at one codeword a cycle, and the drain is a row of the worst case of
       the outer half. The next inner half reads the inner syndromes only
       after every update of the outer half has landed (specification 8.3,
       8.6).
     - ``chien_inner_group0``
   * - R17
     - High
     - Both lanes' halves of one slot reach their flip budgets on one macro,
       with the last decodes of a block's last half on it, so the flips of
       that half queue behind the other lane's and land late.
     - One flip store and one read-modify-write engine per macro class,
       flip budgets of 20 and 13 per class and half, and a deadline that
       counts the other lane's flips and the earlier halves' ahead of the
       last half's (specification 9.1, 9.2).
     - ``flip_budget_macro``
   * - R18
     - High
     - Four-error inner decodes on every engine while the flip queues are
       full leave more flips in flight than the flip storage holds, so a
       flip is lost or a store overflows.
     - The inner flip store holds 2 x ``INNER_CAP`` = 320 flips, a class
       ring holds 18, and a flip that is not taken is held by its requester
       until it is (specification 7.3, 9.1, 9.2).
     - ``flip_queue_hold``

7. Review of the third revision's specification
===============================================

The specification of the third revision was reviewed by working cases at
full rate through it and the requirements only. The findings are listed in
the next table. The fix column is left open until the rebuild of
zf_sched, zf_xupd and zf_bufctl is merged. Scenarios that fail on the
present design are listed in dv/tests/known_failures.txt.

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
     - Open
     - ``make ber`` (both rates, 16,345 blocks, budgeted and unbudgeted)
   * - V2
     - High
     - Back-to-back blocks at full rate. An inner half 6 that starts late
       after a worst outer half and ends with 16 crossings on one outer
       group is still reading outer syndromes for the solver when the
       waiting block is admitted to its lane.
     - Open
     - ``wait_group0_read``, which fails (a_commit_lane_complete). The proof
       that the last solver read ends before the move is not written.
   * - V3
     - High
     - A waiting block whose iterations 5 and 6 both reach the worst case
       commits its last half late, so its last flips can land after the
       first word of the block is read.
     - Open
     - ``wait_last_iterations``, which fails (a_commit_lane_complete), with
       ``a_no_pending_at_read`` of zf_bufctl on in every test. The
       cycle-exact model run of the engines is not written.
   * - V4
     - High
     - Bursts of four-correction decodes that fill one outer group each
       stall the inner half at the four-entry group FIFOs, so the half runs
       past its bound.
     - Open
     - ``group_fifo_bursts``, which fails (a_commit_lane_complete), with the
       half bound assertions of zf_sched on. The zf_sched and zf_xupd unit
       scenario is not written.
   * - V5
     - High
     - The worst case of a half leaves out the hold after its last result
       while a flip engine's queue is full, so a half can end far past its
       bound.
     - Open
     - ``flip_engine_tail``, which passes. No proof that every half is
       evaluated within its bound is written.
   * - V6
     - High
     - The structure estimates add up to far more cells than the limit.
     - Open
     - ``make synth``, per unit and at full size
   * - V7
     - Medium
     - A lane iteration at its worst case takes more than the 272 cycles of
       two slots, and the lag passes to the other lane and the next block.
     - Open
     - Not written. No proof of a lag bound across lanes and blocks exists,
       and the model has no timing to log a lag.
   * - V8
     - Medium
     - A block that stops clean at an outer half with 16 Chien decodes is
       evaluated after the next block's last word, so the design makes that
       block wait while the model starts it. A relock in the next slot then
       cuts them differently.
     - Open
     - ``early_stop_relock``, which passes, so the present design takes the
       model's lane for the block in this case.
   * - V9
     - Medium
     - The storage total exceeds 1.1 Mbit, and the transmit delay is longer
       than the inner parity needs.
     - Open
     - ``make synth`` for the macro list. The transmit test at a shorter
       delay is not written.
   * - V10
     - Low
     - The unit structure differs from the requirements without a stated
       reason, and one example contradicts ``OUTER_DONE_LATENCY``.
     - Open
     - Unit test ``zf_outer`` (16 Chien jobs of degree 8 against the
       done bound)
   * - V11
     - Low
     - A bit that one decode miscorrects and a later decode restores adds 2
       to the corrected-bit counters, while the Hamming distance is 0. The
       stored inner syndromes also differ from those of the held data after
       a block's last half.
     - Open
     - ``miscorrect_restore``, which passes. The assertion of the syndrome
       invariant is not written.
   * - V12
     - Low
     - The transmitter never relocks, so a step in the client's frame phase
       leaves the output misframed until reset.
     - Open
     - Not written
