# Zapalerin-FEC

Zapalerin-FEC is a six-iteration concatenated BCH forward error correction
subsystem for one OTU4 port, written in SystemVerilog for ASAP7 at 425 MHz. It
carries an inner BCH(996,956) code and an outer BCH(3920,3824) code in the 7%
FEC area and decodes in the syndrome domain, two blocks of eight rows at a
time. It is instantiated once per line port.

## Block diagram

```
 line rx ──► zf_rx_align ──┬──► zf_bufctl (2,652-word store, flip rings) ──► zf_rx_out ──► client rx
 (320 b)     FAS search,   │        ▲ flips                                    tags, counters
             descrambler   │        │
                           └──► zf_rx_map ──► zf_sched ──► zf_inner (4 engines) ──┐
                                syndromes     lane     ──► zf_outer (KES, Chien) ─┤
                                              banks    ◄── zf_xupd ◄──────────────┘
                                                           group ports, flips

 client tx ──► zf_tx (FAS/MFAS, inner encoder, row store, outer encoder, scrambler) ──► line tx

 APB ──► zf_regs (configuration, status, interrupts, counter snapshots)
```

## Features

- Frame search at any of 320 bit offsets, OOF and LOF hysteresis, multiframe
  flywheel, frame-synchronous scrambler and descrambler.
- Inner BCH(996,956) t = 4 and outer BCH(3920,3824) t = 8 over an eight-row
  block interleave, with the bit map given as formulas in the specification.
- Syndrome-domain decoding of two blocks at once in alternating halves, up to
  six iterations, early stop, limited inner corrections in iterations 1 and 2,
  a Chien budget of 16 outer searches per half, a flip budget per macro class,
  an inner correction cap and an update budget per codeword group, all applied
  as count rules in decode order, so timing inside a half never changes a
  result.
- Fixed receive delay of 2,652 words (26 rows) and transmit delay of 816 words.
- Correction, uncorrectable, deferral and block counters read through a
  snapshot, and level interrupts.

The design is specified in [doc/specification.rst](doc/specification.rst) and
its ports and registers in [doc/interface.rst](doc/interface.rst). Software
uses [sw/zf_regs.h](sw/zf_regs.h).

## Building and testing

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It runs lint, synthesis lint, the model tests, every unit testbench and
top-level scenario in both simulators, the proofs of `make formal`, the
mutants of the joined units and `make coverage`. Other targets are `synth`,
`ber` and `model-test`. The tools that run each step and their versions are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it. Cell counts are from
synthesis at 425 MHz against the ASAP7 slow corner, macros excluded, and slack
is the synthesis estimate with an ideal clock (`make synth`). The shares are
those of the area plan, and the structure estimates are in section 14 of the
specification.

| Unit | Cells | Share | Worst slack (ps) |
|---|---|---|---|
| zf_rx_align | 16,572 | 17,000 | +889 |
| zf_rx_map | 66,646 | 40,000 | +758 |
| zf_sched | 120,240 | 105,000 | +76 |
| zf_inner | 46,929 | 48,000 | +11 |
| zf_outer | 175,959 | 130,000 | +106 |
| zf_xupd | 176,103 | 28,000 | -126 |
| zf_bufctl | 65,872 | 20,000 | +484 |
| zf_rx_out and zf_regs | 7,138 | 7,000 | +367 |
| zf_tx | 67,095 | 40,000 | +555 |
| Sum of units | 742,554 | 444,000 | |
| zf_top, full size | 782,333 | 450,000 | -305 |

Storage is 67 single-port macros of 256 by 64 bits, 1,097,728 bits, against
the limit of 1.1 Mbit.

The operating point is a raw bit error rate of 3.83 x 10^-3 (specification
7.6). The next table gives the residual payload bit errors of the model with
six iterations per 4 x 10^9 payload bits, as the mean over seeds of 16,345
blocks, beside the count without budgets over the same seeds (`make ber`
with `MODEL_SEED`, per-seed figures and commands in doc/model.rst, section
7). The target is fewer than 10 with the budgeted schedule.

| Budgeted schedule | Seeds | Budgeted | Unbudgeted | Target |
|---|---|---|---|---|
| Design budgets (group budgets 16/12) | 3 | 2,974,680 | 34 | fewer than 10 |
| Group budgets 64/64 | 5 | 1,143,089 | 183 | fewer than 10 |
| 64/64, skip-unchanged and outer limit 2:8 | 5 | 393,812 | 183 | fewer than 10 |
| 64/64 without inner cap, skip-unchanged and 32 split tests | 5 | 517 | 183 | fewer than 10 |

At 4.96 x 10^-3 (Eb/N0 5.5 dB per payload bit) neither schedule converges:
seed 1 leaves 14,545,678 errors with the design budgets and 13,850,989
without budgets.

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`). The
requirements' 32 rows are the longest that a row may take through the decoder,
so the receive delay of 26 rows meets that target.

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 31 top-level scenarios in both simulators, seven
proofs, the mutants of the joined units and the coverage report. Every
top-level scenario starts from a random state of every flop and RAM model,
with assertions on, and the reset cases assert reset in mid-decode, mid-APB
transfer and mid-transmit block with an access in the first cycle after it
(doc/verification.rst). Tests that fail for a known cause are listed in
`dv/tests/known_failures.txt` and reported as XFAIL.

Every top-level scenario is bit exact against the model
on every output word and counter, in both simulators, including the
full-rate scenarios of the update groups, the flip classes, back-to-back
blocks and Chien jobs of degree 8. `make coverage` reports 98.1% of lines and
97.5% of branches of the RTL over the passing Verilator runs, every unit at
90% or more, and every cover group bin hit. `make formal` proves the group
ports of zf_xupd unbounded at reduced budgets, the scheduler window
unbounded at reduced sizes and to 140 cycles at full size, and the
evaluation of an outer half that runs past its slot to 290 cycles
(doc/formal.rst).
The mutant table holds 38 rows, of which the 34 of joined units are killed
or, in one case, waived as equivalent.

## Known issues

- The cell count is far over the limit: 782,333 cells for the full-size
  design and 742,554 for the units against 450,000 (`make synth`). Only
  zf_rx_align and zf_inner are within their shares. The syndrome state of
  zf_sched and zf_rx_map, the Chien engines and the key-equation solver of
  zf_outer and the flip storage of zf_xupd and zf_bufctl set the floor
  (specification 14). zf_xupd grew in its rebuild: its flip stores, count
  rules and group FIFO writes take 176,103 cells against a share of 28,000.
  Every unit over its share has now been through two reductions. zf_xupd had
  its lowest count, 167,616 cells, before the rebuild that removed its
  count-rule faults.
- zf_xupd shows -126 ps with an ideal clock (+2 ps by the layout estimate) in
  its group FIFO writes, and the full-size design -305 ps (`make synth`).
  Layout has not been run (`make pnr` is not set up), nor the equivalence
  check and the gate-level top-level test.
- The residual error target is missed (`make ber`, doc/model.rst, section
  7). At the operating point the model leaves 2,974,680 payload bit errors
  per 4 x 10^9 bits with the design budgets and 1,143,089 with group budgets
  of 64, against fewer than 10. The decoder without budgets leaves 183 over
  five seeds (8 to 462 a seed), so no Chien candidate rule can meet the
  target. Its blocks are held by slow convergence after inner
  miscorrections and by intersection patterns, within six iterations. No
  candidate rule comes within the spread of that count. The skip-unchanged
  rule with the outer limit 2:8 costs about 900 cells and leaves
  393,812. The nearest rule (skip-unchanged with 32 split tests, 517)
  needs group budgets of 64, no inner cap and about 210,000 to 320,000 cells
  of split test pipelines, so none is adopted. With group budgets of 64 the
  inner cap of 160 defers about 60 decodes a block. The group budgets
  of 16 and 12 are the largest that the lane bound allows at one correction
  a cycle per group port.
- The two worst cases of a lane's halves do not fit the lane's 272 cycles
  together: from commit to commit they need 297 cycles, against a target of
  272 with 8 to spare (specification 8.3). zf_sched evaluates a late half when
  it lands and takes the lane's next step then, so no half is left
  unevaluated, but in that case the lane falls 25 cycles behind the grid per
  iteration, and after about five such iterations in a row the assertion
  `a_late_in_slot` fires. The drains do not yet overlap the next half's reads
  (per-group readiness), and a port writes one codeword a cycle.
- A block admitted while the due lane runs a non-final outer half that has
  not been evaluated finds that lane busy, where the model frees it if the
  half ends clean (review finding T5, assertion `a_admit_lane_settled`). A
  waiting block whose other lane's solver read is still open is refused and
  counted as cut (T2). No directed test of either is written yet.
- The flip deadline assumes that zf_xupd offers every flip of a slot within
  32 cycles after the slot and in slot order per macro class (specification
  9.2). zf_xupd serves outer flips first and its flip banks by bank number, so
  neither is guaranteed, and a case was worked through on paper in which a
  flip is offered 56 cycles after its slot (review finding T4). The
  pending-flip assertion at every output read has not fired in any scenario.
- The bounded drain proof of the whole zf_xupd (`xupd_drain`) does not finish
  within its time limit, so the balance of clears, increments and flips is
  checked in simulation only.
- The corrected-bit counters count payload bits only, and count a bit that is
  flipped twice (a miscorrection restored by a later decode) two times. An
  exact count needs a second bit plane of about 0.8 Mbit that the storage
  limit does not allow.
