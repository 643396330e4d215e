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
   R2    High      A ring of 26 rows restarted at relock lets a short row        A 2,652-word delay line on a free-running pointer              ``offsets``, ``bit_slip``
                   overwrite data not yet read                                   (specification 6.2)
   R3    High      A free-running slot grid is misaligned after a relock, and    Grid aligned to each admitted block, cut at half boundaries     ``lof_mid_block``, model test
                   restarting it truncates blocks at random points               (specification 8.2, 8.4)                                        ``relock_cut``
   R4    High      Flips concentrated on one macro stall the engines or land     Flip budget per macro class and half, queues sized to the      ``flip_class_adversarial``
                   after their word was read                                     budgets, pending-flip assertion (specification 7.3, 9)
   R5    Medium    A deadline guard that stops blocks at once depends on queue   No timing-dependent guard, cuts only at half boundaries         ``lof_mid_block``
                   fill, which the model cannot reproduce                        on relock
   R6    High      An exact FAS match fails in 21% of frames at the operating    At most 3 of 48 FAS bits wrong counts as good in frame, MFAS    model test ``false_oof``,
                   point, so false OOF events ruin the residual error target     from a flywheel (specification 5.1, 5.3)                        unit test ``zf_rx_align``
   R7    Medium    A setting switched at a block boundary changes blocks in      Settings sampled with the block's last word and carried with   ``cfg_every_slot``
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
   S5    Medium    The storage total leaves out the transmit outer parity and    Outer parity is computed as rows leave the transmit store,     ``tx_loopback_clean``,
                   the receive tags                                              and receive tags are regenerated at the output                  ``los_relock``
   ====  ========  ============================================================  ==============================================================  ===================================

4. Area revision review
=======================

The area revision was reviewed in the same way. The next table gives each
finding, its fix and its cover.

.. table:: Area revision review

   ====  ========  ============================================================  ==============================================================  ===================================
   Id    Severity  Failing case                                                  Fix or reason for none                                          Test or run
   ====  ========  ============================================================  ==============================================================  ===================================
   R11   High      The next block's first word adds to all inner accumulators    All syndromes of a block move into its lane's banks in the      unit test ``zf_sched`` (handoff
                   one cycle after a block's last word, and group ports move     admission cycle. A last half writes neither bank, and the       case), ``nonconverge_full_rate``
                   too few codewords a cycle to empty them in time               inner count is taken after the last inner half
                                                                                 (specification 8.5)
   R15   High      A bank bit with a gated increment and a clear costs at        Banks rotate for reading and sit behind a clock gate per        ``make synth``
                   least three cells, so the banks alone nearly fill the share   codeword, so a bit is three cells with no read multiplexer.
                                                                                 zf_sched stays over its share (README)
   ====  ========  ============================================================  ==============================================================  ===================================
