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
- Internal error detection in hardware: a write into a full flip store bank,
  a push into a full group FIFO or flip engine queue, and a flip still
  pending when its block's first word is read each set a sticky cause of
  INT_ERROR and the INTERNAL_ERROR interrupt.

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

## Release 1.0

Release 1.0 carries every unit of the specification and every feature above.
It corrects an OTU4 receive stream with the six-iteration concatenated BCH
code at a fixed delay and encodes the transmit stream, one instance per line
port. The next table gives the sign-off runs of the release, each on the RTL
of the commit given. The RTL that synthesis reads last changed at db25c58,
in zf_regs. Since then only assertions, which synthesis does not read, have
changed.

| Run | Result | Commit |
|---|---|---|
| `make ci` (`.ci/run`, fresh clone, empty HOME) | 198 passed, 0 failed, 5 known failures, 2,224 s | be43978 |
| `make synth`, units alone | every unit at zero or positive slack with an ideal clock | db25c58 |
| `make synth`, full size | 889,957 cells, -86.3 ps with an ideal clock, +4 ps by the layout estimate | db25c58 |
| `make synth`, reset fan-out of the full size | every unit's reset pin 185 ps past its quarter-period budget, every reset register reached with 277 ps to spare | db25c58 |
| `make pnr`, unit by unit | all ten units routed with DRC 0, setup and hold met at WC and BC | see the layout table |
| Equivalence of each routed netlist | all ten proved equal to their RTL | see the layout table |
| `make gate` (netlist of `make synth`, scenario `awgn` from x) | PASS, 15,640 output words bit exact | db25c58 |
| `make xstart` (netlist from x, status reads under traffic) | PASS, every control output known from the first edge after reset | db25c58 |

### Known issues of the release

No known issue corrupts data or hangs the block. Each issue is a line and a
reason.

- Area: 889,957 cells for the full-size design against fewer than 450,000
  (`make synth`), because the syndrome banks are flip-flops (storage is full)
  and the Chien and solver rates that the lane bound needs set a floor above
  the limit (specification 14).
- Residual errors: 2,974,680 payload bit errors per 4 x 10^9 bits at the
  operating point with the design budgets against fewer than 10, because the
  Chien budget of 16, lowest index first, spends its searches on codewords
  that do not converge, and the decoder without budgets itself leaves 183
  over five seeds (`make ber`).
- Counters: a payload bit that is flipped twice (a miscorrection restored
  later) is counted once in each of CORR_ONES and CORR_ZEROS, so both exceed
  the Hamming distance by the same amount (scenario `counter_distance`, a
  known failure), because an exact count needs a flip parity plane of
  851,968 bits beside the receive store, beyond the storage limit
  (specification 11).
- Flip path: the flip store bound and the flip deadline are not proved end
  to end, because the flip choice gives one macro the flip ports only every
  second cycle, so a bank head can wait longer than the store proofs assume
  (`formal.xupd_flip_take` and `unit.zf_xupd_heads`, known failures). No
  scenario overruns a store or lands a flip late, and INT_ERROR reports
  either in operation.
- Full-size timing: -86.3 ps with an ideal clock in the group ports of
  zf_xupd (+4 ps by the layout estimate, `make synth`), because the figure
  moves by up to about 300 ps between builds of nearly the same RTL. The
  best figure of the attempts was -13.7 ps.
- Unit borders: 17 sides of paths between units use more than the quarter
  period that the constraints give a unit port (worst -951 ps, zf_inner
  into the position maps of zf_xupd), because the decoder units take their inputs into logic before a
  register, and a register at each would add cycles to the lane chain
  (layout document, section 7). The units are laid out alone, so these paths
  are not timed in a layout.
- Reset fan-out: the inverters of zf_top reach every unit's reset pin
  185 ps after the quarter period that the unit layouts assume (`make
  synth`), because the block's reset port takes that whole quarter as its
  input delay and the fan-out gets no budget of its own. The whole path
  meets the clock with 277 ps to spare, so every unit leaves reset on the
  same edge by the full-size timing (layout document, section 7.3).
- Lane margin: both worst-case halves of a lane take 266 of its 272 cycles,
  6 to spare against the aim of 8, set by the fixed latencies of the solver
  read and the outer done latency (specification 8.3).
- CI time: `make ci` took 2,224 s in the last `.ci/run` against the aim of
  half an hour, because the proof xupd_store_outer_step took 1,625 s with
  every core busy and ended six minutes after every other check (formal
  verification document, section 5).
- Update proofs: the whole-unit update proofs see no increment within the
  9 frames they decide, because the first comes in frame 10, so the
  increment bound rests on the crossings handed to the ports and the group
  port proofs (formal verification document, section 5).

## Measured results

Each figure names the make target that measured it. Cell counts are from
synthesis at 425 MHz against the ASAP7 slow corner, macros excluded (`make
synth`). Slack is the synthesis estimate with an ideal clock, and beside it
the estimate that synthesis gives for the layout. The shares are those of the
third area plan, and the structure estimates are in section 14 of the
specification. Every figure in the next table comes from one run of `make
synth` on the RTL of commit db25c58.

| Unit | Cells | Share | Slack, ideal clock (ps) | Slack, layout estimate (ps) |
|---|---|---|---|---|
| zf_rx_align | 16,572 | 17,000 | +889 | +569 |
| zf_rx_map | 66,009 | 45,000 | +296 | +241 |
| zf_sched | 154,675 | 94,000 | +80 | +41 |
| zf_inner | 47,714 | 47,000 | +161 | +8 |
| zf_outer | 232,821 | 135,000 | +146 | +61 |
| zf_xupd | 222,543 | 40,000 | +12 | +9 |
| zf_bufctl | 52,171 | 20,000 | +407 | +371 |
| zf_rx_out and zf_regs | 6,981 | 7,000 | +627 | +565 |
| zf_tx | 58,237 | 40,000 | +617 | +335 |
| Sum of units | 857,723 | 445,000 | | |
| Top level and wrappers | 32,234 | 4,000 | | |
| zf_top, full size | 889,957 | 450,000 | -86.3 | +4 |

The full-size design is synthesized with every unit kept in place. Its count
less the sum of the units synthesized alone is given as the top level and
wrappers. zf_top itself holds 14 cells, and most of the difference is
zf_outer, which maps to 257,878 cells in place. The full-size design's worst
paths with an ideal clock run from the front-end registers of zf_xupd into
the entries of its group ports (-86.3 ps at worst). The figure with an
ideal clock is taken before any repair, so it moves by up to about 300 ps
between builds of nearly the same RTL. The full-size run also times the
reset, whose fan-out is given in section 7.3 of the layout document.

Storage is 67 single-port macros of 256 by 64 bits, 1,097,728 bits, against
the limit of 1.1 Mbit.

The layout runs unit by unit. Each unit is synthesized alone and taken from
its netlist through the router under the stock OpenROAD flow, with the same
flow settings and constraints for every unit, at 425 MHz and at the slow
(WC) and fast (BC) corners (layout document, section 5). Every unit was laid
out from the RTL that synthesis reads today, and the next table gives each unit's run (`make
build/pnr/<unit>/pnr.res`) with its commit. Cells are the standard cells of
the routed unit without taps and fill, with the buffers that the layout adds
for hold, long wires and the reset. Slack is taken after routing, with
parasitics extracted from the wires.

| Unit | Commit | Cells | Macros | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Unrouted | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| zf_rx_out | 1c7412f | 9,920 | 0 | 1,287 | +941 | +43 | +1402 | +20 | 0 | 0 | met |
| zf_regs | db25c58 | 1,223 | 0 | 133 | +737 | +40 | +937 | +22 | 0 | 0 | met |
| zf_rx_align | bc33574 | 19,617 | 0 | 2,842 | +1150 | +40 | +1503 | +18 | 0 | 0 | met |
| zf_inner | 1c7412f | 51,767 | 0 | 6,751 | +707 | +31 | +1404 | +18 | 0 | 0 | met |
| zf_tx | bc33574 | 66,485 | 15 | 11,497 | +1061 | +19 | +1421 | +8 | 0 | 0 | met |
| zf_rx_map | bc33574 | 106,569 | 0 | 15,944 | +484 | +21 | +1127 | +18 | 0 | 0 | met |
| zf_bufctl | aad7478 | 64,065 | 52 | 8,630 | +544 | +17 | +849 | +13 | 0 | 0 | met |
| zf_sched | bc33574 | 252,473 | 0 | 35,051 | +227 | +45 | +867 | +15 | 0 | 0 | met |
| zf_outer | bc33574 | 285,046 | 0 | 39,462 | +317 | +16 | +1110 | +8 | 0 | 0 | met |
| zf_xupd | 676b67c | 245,859 | 0 | 32,684 | +562 | +8 | +1170 | +15 | 0 | 0 | met |

The minimum input delays are referred to the clock at one of the unit's own
registers, because the neighbouring register hangs on the same clock tree
(layout document, section 3). The equivalence checker proved the routed
netlist of every unit equal to the RTL it was laid out from, from a reset,
with the macros of zf_tx and zf_bufctl compared at their pins (`make
build/pnr/<unit>/eq.res`).

The operating point is a raw bit error rate of 3.83 x 10^-3 (specification
7.6). The next table gives the residual payload bit errors of the model with
six iterations per 4 x 10^9 payload bits, as the mean over seeds of 16,345
blocks, beside the count without budgets over the same seeds (`make ber`
with `MODEL_SEED`, on the present model, per-seed figures and commands in
the reference model datasheet, section 7). The target is fewer than 10 with
the budgeted schedule.

| Budgeted schedule | Seeds | Budgeted | Unbudgeted | Target |
|---|---|---|---|---|
| Design budgets (group budgets 16/12) | 3 | 2,974,680 | 34 | fewer than 10 |
| Group budgets 64/64 | 5 | 1,143,089 | 183 | fewer than 10 |
| 64/64, skip-unchanged and outer limit 2:8 | 5 | 393,812 | 183 | fewer than 10 |
| 64/64 without inner cap, skip-unchanged and 32 split tests | 5 | 517 | 183 | fewer than 10 |

With the design budgets, the model leaves fewer than 10 residual payload bit
errors per 4 x 10^9 payload bits up to a raw bit error rate of 2.55 x 10^-3:
4.4 on average over five seeds, against 10.6 at 2.60 x 10^-3 (`make ber
MODEL_P=2.55e-3 MODEL_P_HIGH= MODEL_SEED=N`, reference model datasheet,
section 7.8). The target and its operating point are unchanged. At 4.96 x
10^-3 neither schedule converges: the design budgets leave 14,542,202 and
the decoder without budgets 13,847,391 over seeds 1 to 3.

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`).
The requirements' 32 rows are the longest that a row may take through the
decoder, so the receive delay of 26 rows meets that target.

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 73 top-level scenarios in both simulators, the
proofs, the mutants of the joined units, the equivalence proof of mutant m47,
the x-start check of the netlist and the coverage report. Every top-level
scenario starts from a random state of every flop and RAM model, with
assertions on, is compared with the model on every output word and counter,
and reads INT_ERROR at its end, which must hold no cause. The reset cases
assert reset in mid-decode, mid-APB transfer and mid-transmit block, and
for single cycles at six points of decoding, with an access in the first
cycle after it (verification plan). A test that fails
for a known cause is listed in `dv/tests/known_failures.txt` with the check
that it fails, and counts as XFAIL only when that check is its one failure.

In the last `.ci/run` (be43978, eight cores, 2,224 s) 198 tests passed,
none failed and 5 were known failures. The known failures are
`formal.xupd_flip_take` and `unit.zf_xupd_heads` in both simulators, which
show the bank head wait of the flip path, and `counter_distance` in both
simulators, which shows the count of a bit flipped twice (known issues).
Every other top-level scenario passed in both simulators, among them
`reset_edge_read`, `reset_pulse_decode`, the directed full-rate
scenarios of the design review findings, the stress scenarios at raw error
rates of 5 x 10^-3 and 10^-2, and the flip path scenarios, which now reach
the loads they aim at. `make coverage` reported 98.5% of lines and 97.3% of
branches of the RTL, every unit at 90% or more, and 91 of 91 cover bins, and
fails below 90% in any unit or on any unhit bin of the plan. The unit
testbenches of zf_xupd and zf_bufctl set every internal error cause from the
units' own inputs, but for the full flip engine queue, which the queue room
rule keeps out of reach and which the testbench forces.

`make formal` proves the scheduler window and the lane chain, the group
ports, the drain and the updates of zf_xupd, the flip stores under a stated
bank head service (the outer store at 16 rows a bank), and the queue wait
and port wait of the flip engines, each with its depth in the formal
verification document (section 5). The mutant table holds 40 rows of
deliberate test bugs. In that run 39 were killed, each by a test check or
an assertion, and m47 is proved equivalent by the
equivalence checker (`make build/proof/mutant.m47.res`).
