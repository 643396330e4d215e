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
| zf_inner | 46,929 | 47,000 | +11 | +27 |
| zf_outer | 231,471 | 135,000 | +57 | +71 |
| zf_xupd | 205,454 | 40,000 | -41 | +7 |
| zf_bufctl | 28,784 | 20,000 | +273 | +223 |
| zf_rx_out and zf_regs | 7,138 | 7,000 | +367 | +426 |
| zf_tx | 58,237 | 40,000 | +617 | +335 |
| Sum of units | 815,269 | 445,000 | | |
| Top level and wrappers | 33,588 | 4,000 | | |
| zf_top, full size | 848,857 | 450,000 | -238 | +7 |

The full-size design is synthesized with every unit kept in place. Its count
less the sum of the units synthesized alone is given as the top level and
wrappers. zf_top itself holds 14 cells, and most of the difference is
zf_outer, which maps to 257,534 cells in place (specification 14.2). The
full-size design's worst path with an ideal clock lies in a Chien engine of
zf_outer in place, which meets the clock with zf_outer synthesized alone.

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
zf_bufctl with its 52 macros, then zf_sched, zf_outer and zf_xupd. The last
four were laid out from their RTL before the lane rework (solver at four
codewords a cycle, group ports of two writes a cycle, admission by slots)
was merged, and have not been laid out since. The next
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
and zf_xupd are provisional, because they are those of the RTL before the
lane rework. zf_sched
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
operating point (seed 1 of `make ber`, budgeted count unchanged). These
figures were measured before admission was decided from slots, and `make
ber` was not run again after that change.

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`). The
requirements' 32 rows are the longest that a row may take through the decoder,
so the receive delay of 26 rows meets that target.

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 57 top-level scenarios in both simulators, ten
proofs, the mutants of the joined units, the equivalence proof of mutant m47,
the x-start check of the netlist and the coverage report. Every
top-level scenario starts from a random state of every flop and RAM model,
with assertions on, and the reset cases assert reset in mid-decode, mid-APB
transfer and mid-transmit block with an access in the first cycle after it
(doc/verification.rst). Tests that fail for a known cause are listed in
`dv/tests/known_failures.txt` and reported as XFAIL.

Every top-level scenario but `flip_engine_tail` passes in both simulators,
bit exact against the model on every output word and counter (`make test`).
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
`flip_engine_tail` is bit exact too, but its check that the pattern reached
its case fails, because the round budgets defer the flip tail that it
builds.
Over the passing Verilator runs of `make test`, `make coverage` reports 98.4%
of lines and 97.2% of branches of the RTL, every unit at 90% or more, and 88
of 88 cover bins.

`make formal` proves the group ports of zf_xupd with two sub-ports
unbounded at reduced budgets, the drain of the whole zf_xupd after results in
two cycles to 14 frames at 4 macro classes and one position a decode, with a
cover that reaches its settled state, its updates from free inputs to 9
frames and, with the group ports cut, to 10, the scheduler window unbounded
at reduced sizes and to 140 cycles at full size, and the lane chain at full
cycle counts unbounded, by induction with invariants that also run in
simulation (doc/formal.rst). No proof is listed as a known failure. The mutant table holds 44 rows, all of joined units. In the last `make
ci` 43 were killed, and m47 is proved equivalent by the equivalence checker
(`make build/proof/mutant.m47.res`).

The full-size netlist of `make synth` runs scenario `awgn` from x in every
flop and macro word, bit exact against the model (`make gate`, outside CI,
PASS).

The x-start check runs the netlist from x through `apb_first_cycle` with
status reads under traffic, and every control output is known from the first
edge after reset (`make xstart`, part of `make ci`, PASS, doc/verification.rst
section 6).

## Known issues

- The cell count is over the limit: 848,857 cells for the full-size design
  and 815,269 for the units against 450,000 (`make synth`). Only zf_rx_align
  and zf_inner are within their shares. The lane rework added about 59,000
  cells to zf_outer (four solver paths) and about 40,000 to zf_xupd (a second
  power unit in every group port), which the lane bound needs. The
  structures that set each miss are these (specification 14):
  - zf_sched (154,675 against 94,000): the lane banks of 32,768 syndrome bits
    at about four cells a bit, with the select between the two sub-ports of
    a group port.
  - zf_rx_map (66,009 against 45,000): the inner syndrome ring, whose bits
    each need a step select, an increment select and an exclusive-or.
  - zf_outer (231,471 against 135,000): four Chien engines of 128 positions
    and the four-path key-equation solver, which the lane bound needs at
    their rates.
  - zf_xupd (205,454 against 40,000): the flip stores of 320 inner and 128
    outer positions, the count rules of four decodes a cycle taken as two
    pairs, the group FIFOs and the 32 power units of two writes a port.
  - zf_bufctl (28,784 against 20,000): the stream path and the write path of
    each of the 52 single-port macros without a write mask.
  - zf_tx (58,237 against 40,000): the inner encoder states, whose bits
    change on every payload word.
  - The top level and wrappers (33,588 against 4,000): zf_outer maps to
    about 26,000 more cells in the full-size run than alone, for a reason not
    found.
- Timing in `make synth` misses in two places with an ideal clock. zf_xupd
  shows -41 ps (+7 ps by the layout estimate) from the power tables through
  the two products of a power unit and the join of two sub-ports into the
  port register. The full-size design shows -238 ps (+7 ps by the layout
  estimate) in a Chien engine of zf_outer, which has +57 ps when zf_outer is
  synthesized alone. Every other unit is at zero or positive slack.
- The layout (`make pnr`) of zf_sched misses hold by 506 ps at the slow
  corner and 265 ps at the fast one, and setup by 19 ps at the slow corner,
  from the clock insertion delay through the bank clock gates in a core that
  its 18,076 ports make sparse. zf_bufctl, zf_sched, zf_outer and zf_xupd
  were laid out from their RTL before the lane rework and not since. The
  equivalence proofs of the routed zf_xupd and zf_sched did not finish and
  count as failed. Hold across unit boundaries is budgeted by the minimum
  port delays and not checked at the top level.
- The flip path keeps the flip stores of zf_xupd. A narrow buffer per flip
  engine that no stream within the count rules can fill needs 205 to 231
  entries with up to 24 pushes a cycle, about 284,000 cells by structure
  (specification 9.2), so it was not built. The stores have no proved bound,
  and the flip deadline of specification 9.3 (B+198 against the first read
  at B+206) covers the engine queues only. The deadline of the RTL therefore
  rests on `a_no_pending_at_read` and on the store's `a_no_overwrite`, which
  have not fired in any scenario, the worst-case and stress runs included.
  The proofs that no flip is pending at a block's first read and that no
  buffer overflows are not built.
- Both worst-case halves of a lane take 266 of the lane's 272 cycles, 6 to
  spare against the 8 that the target of 264 would leave (specification
  8.3). The group budgets stay at 16 and 12.
- The whole-unit update proofs see no increment with the group ports in
  place: the first comes in frame 10, and the whole unit to 10 frames was
  not decided in 1,500 s. The increment bound rests on the crossings handed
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
- The scenario `flip_engine_tail` fails its case check (see above).
- The corrected-bit counters count payload bits only, and count a bit that is
  flipped twice (a miscorrection restored by a later decode) two times. An
  exact count needs a second bit plane of about 0.8 Mbit that the storage
  limit does not allow.
