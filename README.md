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
  order, so timing inside a half never changes a result. The key-equation
  solver takes four outer codewords a cycle and every update group port two
  crossings a cycle, so both worst-case halves of a lane fit its two slots.
- Admission decided from slots alone, so the lane that a block takes never
  depends on timing inside a half.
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
| zf_sched | 154,675 | 94,000 | +80 | +41 |
| zf_inner | 47,496 | 47,000 | +267 | +2 |
| zf_outer | 232,821 | 135,000 | +146 | +61 |
| zf_xupd | 216,877 | 40,000 | +130 | +10 |
| zf_bufctl | 47,914 | 20,000 | +635 | +484 |
| zf_rx_out and zf_regs | 7,123 | 7,000 | +412 | +450 |
| zf_tx | 58,237 | 40,000 | +617 | +335 |
| Sum of units | 847,724 | 445,000 | | |
| Top level and wrappers | 31,419 | 4,000 | | |
| zf_top, full size | 879,143 | 450,000 | -94 | +7 |

The full-size design is synthesized with every unit kept in place. Its count
less the sum of the units synthesized alone is given as the top level and
wrappers. zf_top itself holds 16 cells, and most of the difference is
zf_outer, which maps to 257,931 cells in place (specification 14.2). The
full-size design's worst paths with an ideal clock are in zf_rx_out (-94 ps,
from a live counter into `o_saturated`, against +412 ps alone) and zf_inner
(-35 ps, into a look-ahead register of the solver's first stage, against
+267 ps alone). Every other path is at +10 ps or more. The synthesis figure
with an ideal clock is taken before any repair and trades spare time for
area against its own layout estimate, so it moves by up to about 300 ps
between builds of nearly the same RTL. Every figure in this table comes
from one run of `make synth` on the present RTL.

Storage is 67 single-port macros of 256 by 64 bits, 1,097,728 bits, against
the limit of 1.1 Mbit.

With the constraints that the layout uses, `make synth` gives zero or
positive slack with an ideal clock for every unit alone, and the full-size
design meets the clock by the layout estimate (+7 ps) but not with an ideal
clock (-94 ps).

The layout runs unit by unit. Each unit is synthesized alone and taken from
its netlist through the router under the stock OpenROAD flow, with the same
flow settings and constraints for every unit, at 425 MHz and at the slow
(WC) and fast (BC) corners (doc/layout.rst). Section 5 of doc/layout.rst
gives the commit of each unit's layout. All ten units were laid out from
their present RTL. The next table is the one that `make pnr` printed, with the
zf_bufctl row from its own later run (`make build/pnr/zf_bufctl/pnr.res`). Cells are the
standard cells of the routed unit without taps and fill. They include the
buffers that the layout adds for hold, long wires and the reset, so they
exceed the synthesis counts above. Slack is taken after routing, with
parasitics extracted from the wires.

| Unit | Cells | Macros | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| zf_rx_out | 9,920 | 0 | 1,287 | +941 | +43 | +1402 | +20 | 0 | 0 | met |
| zf_regs | 1,223 | 0 | 131 | +700 | +39 | +921 | +21 | 0 | 0 | met |
| zf_rx_align | 19,617 | 0 | 2,842 | +1150 | +40 | +1503 | +18 | 0 | 0 | met |
| zf_inner | 51,767 | 0 | 6,751 | +707 | +31 | +1404 | +18 | 0 | 0 | met |
| zf_tx | 66,485 | 15 | 11,497 | +1061 | +19 | +1421 | +8 | 0 | 0 | met |
| zf_rx_map | 106,569 | 0 | 15,944 | +484 | +21 | +1127 | +18 | 0 | 0 | met |
| zf_bufctl | 64,065 | 52 | 8,630 | +544 | +17 | +849 | +13 | 0 | 0 | met |
| zf_sched | 252,473 | 0 | 35,051 | +227 | +45 | +867 | +15 | 0 | 0 | met |
| zf_outer | 285,046 | 0 | 39,462 | +317 | +16 | +1110 | +8 | 0 | 0 | met |
| zf_xupd | 239,077 | 0 | 31,758 | +548 | +22 | +1191 | +18 | 0 | 0 | met |

Every unit met in the runs of the table. The minimum input delays are referred to the clock at one
of the unit's own registers, because the neighbouring register hangs on the
same clock tree (doc/layout.rst, section 3). Referred to the clock port, as
they were before, they left zf_sched short of hold by 506 ps at the slow
corner. Its 18,076 ports set a core of 12% utilization, where the clock
reaches the registers about 600 ps after the port. zf_regs, zf_rx_map and
zf_sched have larger cores than the others for the same reason
(doc/layout.rst, section 2).

The equivalence checker proved the routed netlist of every unit in the
table equal to the RTL it was laid out from, from a reset, with the macros of zf_tx and zf_bufctl compared at their
pins (`make build/pnr/<unit>/eq.res`). The longest proofs were those of
zf_outer (438 s), zf_xupd (108 s) and zf_sched (97 s).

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
operating point (seed 1 of `make ber`, budgeted count unchanged). These
figures were measured before admission was decided from slots, and `make
ber` was not run again after that change.

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`). The
requirements' 32 rows are the longest that a row may take through the decoder,
so the receive delay of 26 rows meets that target.

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 70 top-level scenarios in both simulators, the
proofs, the mutants of the joined units, the equivalence proof of mutant m47,
the x-start check of the netlist and the coverage report. Every
top-level scenario starts from a random state of every flop and RAM model,
with assertions on, and the reset cases assert reset in mid-decode, mid-APB
transfer and mid-transmit block with an access in the first cycle after it
(doc/verification.rst). Tests that fail for a known cause are listed in
`dv/tests/known_failures.txt` and reported as XFAIL.

Every top-level scenario passes in both simulators, bit exact against the
model on every output word and counter (`make test`), and each reads
INT_ERROR at its end and finds no internal error.
That includes the directed full-rate scenarios of the review findings
(doc/design_review.rst): both worst-case halves of a lane in every
iteration, eight flips a round on one macro in every half, group bursts in
the last inner half of a block, admissions that meet an early stop with nine
or sixteen Chien jobs and a relock in the next slot, and waiting blocks
while the other lane runs its last inner half. The stress scenarios (random
data in frame, raw error rates of 5 x 10^-3 and 10^-2, and both worst
halves of a lane in every iteration of every block) run 8 errored blocks in
`make test` and 24 in `make stress`. Every run prints the latest lane step
after its slot boundary, which was 0 cycles in each (doc/units/sched.rst).
`flip_engine_tail` builds the flip tail that the round budget allows, 8
flips of one class in the last inner result (doc/verification.rst).
The flip engine scenarios load the seven macros m with m mod 8 = e
from both lanes in every half, within every count rule. They overflowed the
flip stores of zf_xupd while eight flip engines were shared by those macros,
and with one engine per macro `flip_engine_flood`, `flip_engine_gaps`,
`stress_flip_engine`, `flip_inner_store_short`, `flip_outer_store_short` and
`flip_engine_relock` pass, and so does `flip_tail_read_first`.
`flip_cluster_inner` and `flip_cluster_both` put the flips of a half on one
macro after another, and `flip_port_share`, `flip_port_share_gaps` and
`flip_share_short` load the ports of both stores from one outer half. All
pass, with paced inner loads in the cluster scenarios and the even blocks of
`flip_tail_read_first`, so that the last inner half keeps its load.
Over the passing Verilator runs of `make test`, `make coverage` reports 98.4%
of lines and 97.2% of branches of the RTL, every unit at 90% or more, and 88
of 88 cover bins. That report predates the five cover bins of internal
errors, which only a design fault can hit, and it has not been made since.

`make formal` proves the group ports of zf_xupd with two sub-ports
unbounded at reduced budgets, the drain of the whole zf_xupd after results in
two cycles to 14 frames at 4 macro classes and one position a decode, with a
cover that reaches its settled state, its updates from free inputs to 9
frames and, with the group ports cut, to 10, the scheduler window unbounded
at reduced sizes and to 140 cycles at full size, and the lane chain at full
cycle counts unbounded, by induction with invariants that also run in
simulation. The flip path proofs show that a flip store never overwrites
under a stated bank head service (inner unbounded at reduced size, outer
from reset to 150 cycles) and bound the queue wait and port wait of the
per-macro flip engines unbounded. The outer store's slot step is undecided
and listed as a known failure (doc/formal.rst). The mutant table holds 40
rows, all of joined units. In the last `make ci`, with 41 rows, 40 were
killed, and m47 is proved equivalent by the equivalence checker (`make
build/proof/mutant.m47.res`). Row m39 left the table when its line, the
saturation compare of zf_rx_out, was rewritten, and the seven rows of
zf_rx_out and zf_inner were killed again on the new RTL.

The full-size netlist of `make synth` runs scenario `awgn` from x in every
flop and macro word, bit exact against the model (`make gate`, outside CI,
PASS on the netlist after the zf_inner timing rework and before the flip path
rework, not run since).

The x-start check runs the netlist from x through `apb_first_cycle` with
status reads under traffic, and every control output is known from the first
edge after reset (`make xstart`, part of `make ci`, PASS with reads of STATUS
and IRQ_STATUS, doc/verification.rst section 7). The status reads now include
INT_ERROR, and that run has not been made.

## Known issues

- The cell count is over the limit: 879,143 cells for the full-size design
  and 847,724 for the units against 450,000 (`make synth`). Only zf_rx_align
  is within its share, and zf_inner is 496 cells over its share of 47,000
  after its timing rework. The lane rework added about 59,000 cells to
  zf_outer (four solver paths) and about 40,000 to zf_xupd (a second power
  unit in every group port), which the lane bound needs, and the flip path
  rework about 19,000 to zf_bufctl and 12,000 to zf_xupd. The structures
  that set each miss are these (specification 14):
  - zf_sched (154,675 against 94,000): the lane banks of 32,768 syndrome bits
    at about four cells a bit, with the select between the two sub-ports of
    a group port.
  - zf_rx_map (66,009 against 45,000): the inner syndrome ring, whose bits
    each need a step select, an increment select and an exclusive-or.
  - zf_outer (232,821 against 135,000): four Chien engines of 128 positions
    and the four-path key-equation solver, which the lane bound needs at
    their rates.
  - zf_xupd (216,877 against 40,000): the flip stores of 320 inner and 272
    outer positions, the count rules of four decodes a cycle taken as two
    pairs, the group FIFOs and the 32 power units of two writes a port.
  - zf_bufctl (47,914 against 20,000): the 52 flip engines, one per macro,
    the stream path and the write path of each of the 52 single-port macros
    without a write mask.
  - zf_tx (58,237 against 40,000): the inner encoder states, whose bits
    change on every payload word.
  - The top level and wrappers (31,419 against 4,000): zf_outer maps to
    about 25,000 more cells in the full-size run than alone, because
    synthesis builds the XOR terms of its Chien engines and solver from
    two-input cells whenever the unit is kept as a module of its own (zf_outer
    microarchitecture, section 11.4).
- The full-size design misses the clock with an ideal clock in `make synth`:
  -94 ps in zf_rx_out (a live counter into `o_saturated`) and -35 ps in
  zf_inner, where both units alone have +412 ps and +267 ps. It meets the
  clock by the synthesis layout estimate (+7 ps). Two attempts closed every
  unit alone and took the full size from -238 ps to -72 ps at best; the
  figure then moved with unrelated changes, because synthesis trades the
  spare time of each build for area. The full size is not laid out.
- Each unit is laid out against its own clock tree. Setup and hold across
  unit boundaries are budgeted by the port delays and not checked at the top
  level, and the maximum port delays take no account of the insertion delay
  (doc/layout.rst, section 6). The minimum input delays are referred to the
  first register that the timer lists, and the skew between leaves (up to
  28 ps in zf_sched) is covered only by the hold uncertainty of 20 ps.
- The flip stores of zf_xupd have no proved bound. With one engine per
  macro the engines keep up with every stream within the count rules, but a
  bank of a store offers its flips in decode order. A cycle model of the
  flip path (`make flip-model`) gives largest fills of 155 of 320 inner and
  137 of 272 outer positions and a last landing at B+162, against the first
  read at B+206, over its patterns and not as a bound (specification 9.2 and
  9.3). The closed-form deadline (B+195) covers the engine queues only. The
  proofs cover the store given a bank head service of 6 (inner) and 4
  (outer) cycles, and the ports and queues of zf_bufctl with a port wait of
  11 cycles. The flip choice of zf_xupd does not give that service: one
  macro passes the flip ports at most every second cycle, so three outer
  flips of one macro make the third head wait past 4 cycles even with every
  port ready, under a stream that keeps the count rules (doc/formal.rst,
  section 4.1). The deadline and the store sizes therefore rest on
  `a_no_pending_at_read` and `a_no_overwrite` in simulation. Neither fires
  in any scenario, the thirteen flip path scenarios that load one engine's
  macros, cluster the flips by macro or share the ports between the stores
  included.
- Both worst-case halves of a lane take 266 of the lane's 272 cycles, 6 to
  spare against the 8 that the target of 264 would leave (specification
  8.3). The group budgets stay at 16 and 12.
- The slot step of the outer flip store proof (`xupd_store_outer_step`)
  passes only with 16 rows a bank, which bounds the owed rows of a full
  bank of 34 as well, and takes 2,228 s of wall time on a loaded machine.
  Its limit of 4,500 s exceeds the half hour that `make ci` aims at
  (doc/formal.rst, section 5).
- The whole-unit update proofs check the increments to 9 frames only, which
  hold none: the first comes in frame 10, and the whole unit to 10 frames
  with the increment properties was not decided in 1,500 s. The increment bound rests on the crossings handed
  to the ports (to 10 frames) and the unbounded group port proofs. The
  drain proof keeps one position a decode and checks no increment balance
  (doc/formal.rst).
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
  64 the inner cap of 160 defers about 60 decodes a block.
- The corrected-bit counters count payload bits only, and count a bit that is
  flipped twice (a miscorrection restored by a later decode) two times. An
  exact count needs a second bit plane of about 0.8 Mbit that the storage
  limit does not allow.
