# Zapalerin-FEC

Zapalerin-FEC is a six-iteration concatenated BCH forward error correction
subsystem for one OTU4 port, written in SystemVerilog for ASAP7 at 425 MHz. It
carries an inner BCH(996,956) code and an outer BCH(3920,3824) code in the 7%
FEC area and decodes in the syndrome domain, two blocks of eight rows at a
time. It is instantiated once per line port.

## Block diagram

```
 line rx ──► zf_rx_align ──┬──► zf_bufctl (2,652-word store, flip engines) ──► zf_rx_out ──► client rx
 (320 b)     FAS search,   │        ▲ flips                                      tags, counters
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
  a Chien budget of 16 outer searches per half, flip budgets per macro class
  for each half and each round of decodes, an inner correction cap and an
  update budget per codeword group, all applied as count rules in decode
  order, so timing inside a half never changes a result. A half that runs past
  its slot is evaluated when its last update lands.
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
synthesis at 425 MHz against the ASAP7 slow corner, macros excluded (`make
synth`). Slack is the synthesis estimate with an ideal clock, and beside it
the estimate that synthesis gives for the layout. The shares are those of the
third area plan, and the structure estimates are in section 14 of the
specification.

| Unit | Cells | Share | Slack, ideal clock (ps) | Slack, layout estimate (ps) |
|---|---|---|---|---|
| zf_rx_align | 16,572 | 17,000 | +889 | +569 |
| zf_rx_map | 66,009 | 45,000 | +296 | +241 |
| zf_sched | 120,240 | 94,000 | +76 | +70 |
| zf_inner | 46,929 | 47,000 | +11 | +27 |
| zf_outer | 172,409 | 135,000 | +74 | +108 |
| zf_xupd | 160,912 | 40,000 | -357 | +79 |
| zf_bufctl | 28,817 | 20,000 | +213 | +167 |
| zf_rx_out and zf_regs | 7,138 | 7,000 | +367 | +426 |
| zf_tx | 58,237 | 40,000 | +617 | +335 |
| Sum of units | 677,263 | 445,000 | | |
| Top level and wrappers | 27,781 | 4,000 | | |
| zf_top, full size | 705,044 | 450,000 | -480 | +88 |

The full-size design is synthesized with every unit kept in place. Its count
less the sum of the units synthesized alone is given as the top level and
wrappers. zf_top itself holds 14 cells, and most of the difference is
zf_outer, which maps to 194,492 cells in place (specification 14.2).

Storage is 67 single-port macros of 256 by 64 bits, 1,097,728 bits, against
the limit of 1.1 Mbit.

With the constraints that the layout uses, `make synth` gives zero or
positive slack with an ideal clock for zf_rx_align (+889 ps), zf_rx_map
(+296 ps), zf_inner (+11 ps), zf_tx (+617 ps), zf_rx_out (+367 ps) and
zf_regs (+611 ps).

The layout runs unit by unit. Each unit is synthesized alone and taken from
its netlist through the router under the stock OpenROAD flow, with the same
flow settings and constraints for every unit, at 425 MHz and at the slow
(WC) and fast (BC) corners (doc/layout.rst). All ten units ran, in the
order of the table: first the units that the lane rework leaves alone, then
zf_bufctl with its 52 macros, then zf_sched, zf_outer and zf_xupd. The next
table is the one that `make pnr` printed. Cells are the standard cells of the routed unit
without taps and fill. They include the buffers that the layout adds for
hold, long wires and the reset, so they exceed the synthesis counts above.
Slack is taken after routing, with parasitics extracted from the wires.

| Unit | Cells | Macros | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| zf_rx_out | 10,134 | 0 | 1,266 | +479 | +34 | +1429 | +19 | 0 | 0 | met |
| zf_regs | 1,223 | 0 | 131 | +700 | +71 | +921 | +22 | 0 | 0 | met |
| zf_rx_align | 20,428 | 0 | 2,912 | +1150 | +45 | +1493 | +18 | 0 | 0 | met |
| zf_inner | 52,788 | 0 | 6,700 | +537 | +62 | +1361 | +18 | 0 | 0 | met |
| zf_tx | 69,629 | 15 | 11,806 | +1040 | +52 | +1416 | +7 | 0 | 0 | met |
| zf_rx_map | 112,254 | 0 | 16,534 | +114 | +58 | +1025 | +20 | 0 | 0 | met |
| zf_bufctl | 45,476 | 52 | 5,891 | +242 | +51 | +695 | +15 | 0 | 0 | met |
| zf_sched | 292,970 | 0 | 37,991 | -19 | -506 | +889 | -265 | 0 | 0 | missed: setup WC, hold WC, hold BC |
| zf_outer | 229,320 | 0 | 31,692 | +237 | +45 | +1040 | +15 | 0 | 0 | met |
| zf_xupd | 189,256 | 0 | 24,815 | +104 | +45 | +989 | +17 | 0 | 0 | met |

Every unit met but zf_sched. The results of zf_bufctl, zf_sched, zf_outer
and zf_xupd are provisional, because those units are being changed. zf_sched
ran once and misses hold by 506 ps at the slow corner and 265 ps at the fast
one, and setup by 19 ps at the slow corner. Its 18,076 ports set a core of
12% utilization, where the clock reaches the bank registers about 640 ps
after the clock port at the slow corner, through their clock gates. The
minimum input delay covers 100 ps of that, and hold repair stops at the
flow's buffer limit.
zf_regs, zf_rx_map and zf_sched have larger cores than the others for the
same reason (doc/layout.rst, section 2).

The equivalence checker proved the routed netlists of zf_rx_out, zf_regs,
zf_rx_align, zf_inner, zf_tx, zf_rx_map, zf_bufctl and zf_outer equal to
their RTL from a reset, with the macros of zf_tx and zf_bufctl compared at
their pins (`make build/pnr/<unit>/eq.res`). The longest of these proofs, of
zf_outer, took 78 s.
The proofs of zf_xupd and zf_sched count as failed. The proof of zf_xupd
had found no answer after 34 minutes and was stopped, and without the reset
it ended with no answer after about 2 minutes. The proof of zf_sched, whose
layout misses timing, was stopped after a minute to keep within the
machine's memory.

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
without budgets. The round budgets of the flip rule defer no decode at the
operating point (seed 1 of `make ber`, budgeted count unchanged).

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`). The
requirements' 32 rows are the longest that a row may take through the decoder,
so the receive delay of 26 rows meets that target.

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 46 top-level scenarios in both simulators, seven
proofs, the mutants of the joined units, the equivalence proof of mutant m47,
the x-start check of the netlist and the coverage report. Every
top-level scenario starts from a random state of every flop and RAM model,
with assertions on, and the reset cases assert reset in mid-decode, mid-APB
transfer and mid-transmit block with an access in the first cycle after it
(doc/verification.rst). Tests that fail for a known cause are listed in
`dv/tests/known_failures.txt` and reported as XFAIL.

Every top-level scenario but `flip_engine_tail` passes in both simulators,
bit exact against the model on every output word and counter. That includes
the directed full-rate scenarios of the review findings (doc/design_review.rst):
a waiting block during an open solver read, worst-case halves of a waiting
block, relocks at lane entry and of a waiting block, outer drains meeting at
a group port, Chien corrections on inner group 0, flip budgets on one macro
and full flip queues. `flip_engine_tail` is bit exact too, but its check that
the pattern reached its case fails, because the round budgets defer the flip
tail that it builds. Over the passing Verilator runs, `make coverage` reports
98.4% of lines and 97.7% of branches of the RTL, every unit at 90% or more,
and 88 of 88 cover bins. `make formal` proves the group ports of zf_xupd
unbounded at reduced budgets, the drain of the whole zf_xupd to 20 cycles at
4 macro classes and its updates from free inputs to 10 cycles, the scheduler window unbounded at reduced sizes and to 140
cycles at full size, and the evaluation of a half that runs past its slot
(doc/formal.rst). The mutant table holds 48 rows, all of joined units. 47 are
killed, and m47 is proved equivalent by the equivalence checker (`make
build/proof/mutant.m47.res`).

The full-size netlist of `make synth` runs scenario `awgn` from x in every
flop and macro word, bit exact against the model (`make gate`, outside CI,
PASS).

The x-start check runs the netlist from x through `apb_first_cycle` with
status reads under traffic, and every control output is known from the first
edge after reset (`make xstart`, part of `make ci`, PASS, doc/verification.rst
section 6).

## Known issues

- The cell count is over the limit: 705,044 cells for the full-size design
  and 677,263 for the units against 450,000 (`make synth`). Only zf_rx_align
  and zf_inner are within their shares, and this was the last planned area
  attempt. The structures that set each miss are these (specification 14):
  - zf_sched (120,240 against 94,000): the lane banks of 32,768 syndrome bits
    at about three cells a bit. The rework to two cells a bit was not done.
  - zf_rx_map (66,009 against 45,000): the inner syndrome ring, whose bits
    each need a step select, an increment select and an exclusive-or.
  - zf_outer (172,409 against 135,000): four Chien engines of 128 positions
    and the two-path key-equation solver, which the half bound needs at
    their rates.
  - zf_xupd (160,912 against 40,000): the flip stores of 320 inner and 128
    outer positions, which stay until the hold at acceptance is built, the
    count rules of four decodes a cycle and the group FIFOs.
  - zf_bufctl (28,817 against 20,000): the stream path and the write path of
    each of the 52 single-port macros without a write mask.
  - zf_tx (58,237 against 40,000): the inner encoder states, whose bits
    change on every payload word.
  - The top level and wrappers (27,781 against 4,000): zf_outer maps to
    about 22,000 more cells in the full-size run than alone, for a reason not
    found.
- zf_xupd shows -357 ps with an ideal clock (+79 ps by the layout estimate)
  in its count chain of four decodes, and the full-size design -480 ps
  (`make synth`). Layout has not been run (`make pnr` is not set up), nor the
  equivalence check of a netlist.
- The residual error target is missed (`make ber`, doc/model.rst, section
  7). At the operating point the model leaves 2,974,680 payload bit errors
  per 4 x 10^9 bits with the design budgets and 1,143,089 with group budgets
  of 64, against fewer than 10. The decoder without budgets leaves 183 over
  five seeds (8 to 462 a seed), so no Chien candidate rule can meet the
  target. Its blocks are held by slow convergence after inner
  miscorrections and by intersection patterns, within six iterations. No
  candidate rule comes within the spread of that count, so none is adopted
  in the RTL. The skip-unchanged rule with the outer limit 2:8 costs about
  900 cells and leaves 393,812. The nearest rule (skip-unchanged with 32
  split tests, 517) needs group budgets of 64, no inner cap and about
  210,000 to 320,000 cells of split test pipelines. With group budgets of
  64 the inner cap of 160 defers about 60 decodes a block. The group budgets
  of 16 and 12 are the largest that the lane bound allows at one correction
  a cycle per group port.
- The two worst cases of a lane's halves do not fit the lane's 272 cycles
  together: from commit to commit they need 297 cycles, against a target of
  272 with 8 to spare (specification 8.3). zf_sched evaluates a late half when
  it lands and takes the lane's next step then, so no half is left
  unevaluated, but in that case the lane falls 25 cycles behind the grid per
  iteration, and after about five such iterations in a row the assertion
  `a_late_in_slot` fires. With the lag of several worst iterations, the last
  flips of a block could meet the read of its first word (review finding
  V3). The drains do not overlap the next half's reads (per-group
  readiness), and a port writes one codeword a cycle.
- The hold at acceptance of specification 9.2 is not built: zf_outer has its
  decode hold, which is tied low, but zf_inner and the inner issue of
  zf_sched have none. zf_xupd therefore keeps flip stores ahead of its flip
  ports, the flip deadline of specification 9.3 does not cover them, and the
  deadline of the RTL rests on the pending-flip assertion at every output
  read, which has not fired in any scenario. The half bounds of
  specification 8.3 do not yet count a hold (review findings V4 and V5).
- A block admitted while the due lane runs a non-final outer half that has
  not been evaluated finds that lane busy, where the model frees it if the
  half ends clean (review findings T5 and V8, assertion
  `a_admit_lane_settled`). A waiting block whose other lane's solver read is
  still open at its admission is refused and counted as cut, where the model
  decodes it (T2 and V2, assertion `a_admit_has_lane`). Neither assertion
  has fired in any scenario.
- The scenario `flip_engine_tail` fails its case check (see above).
- The corrected-bit counters count payload bits only, and count a bit that is
  flipped twice (a miscorrection restored by a later decode) two times. An
  exact count needs a second bit plane of about 0.8 Mbit that the storage
  limit does not allow.
