# Zapalerin-FEC

Zapalerin-FEC is a six-iteration concatenated BCH forward error correction
subsystem for one OTU4 port, written in SystemVerilog for ASAP7 at 425 MHz. It
carries an inner BCH(996,956) code and an outer BCH(3920,3824) code in the 7%
FEC area and decodes in the syndrome domain, two blocks of eight rows at a
time. It is instantiated once per line port.

## Block diagram

```
 line rx ──► zf_rx_align ──┬──► zf_bufctl (2,652-word store, flip queues) ──► zf_rx_out ──► client rx
 (320 b)     FAS search,   │        ▲ flips                                     tags, counters
             descrambler   │        │
                           └──► zf_rx_map ──► zf_sched ──► zf_inner (4 engines) ──┐
                                syndromes     banks,   ──► zf_outer (KES, Chien) ─┤
                                              lanes    ◄── zf_xupd ◄──────────────┘
                                                           crossings, increments, flips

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
  a Chien budget of 16 outer searches per half and a flip budget per macro.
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

It runs `lint`, `test` and `elab`. Other targets are `synth`, `ber` and
`model-test`. The tools that run each step and their versions are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it. Cell counts are from
synthesis of each unit alone at 425 MHz against the ASAP7 slow corner, macros
excluded, and slack is the synthesis estimate with an ideal clock.

| Unit | Cells (`make synth`) | Share | Worst slack (ps) |
|---|---|---|---|
| zf_rx_align | 16,572 | 20,000 | +889 |
| zf_rx_map | 80,719 | 40,000 | +678 |
| zf_sched | 240,468 | 90,000 | +303 |
| zf_inner | 51,921 | 55,000 | -127 |
| zf_outer | 225,160 | 150,000 | +54 |
| zf_xupd | 167,616 | 25,000 | +1 |
| zf_bufctl | 145,190 | 20,000 | +836 |
| zf_rx_out and zf_regs | 7,138 | 15,000 | +367 |
| zf_tx | 98,872 | 35,000 | +387 |
| Sum of units | 1,033,656 | 450,000 | |

Storage is 67 single-port macros of 256 by 64 bits, 1,097,728 bits, against
the limit of 1.1 Mbit.

The residual payload bit errors of the model in 16,345 blocks (4.0 x 10^9
payload bits) with six iterations are given in the next table (`make ber` at
5.5 dB, other points with `MODEL_EBN0`). The target is fewer than 10 at
5.5 dB.

| Eb/N0 | Budgeted schedule | Unbudgeted |
|---|---|---|
| 5.5 dB | 14,514,956 | 13,800,505 |
| 5.8 dB | 596,907 | 0 |
| 5.9 dB | 2,428 | 0 |
| 6.0 dB | 0 | 0 |

The receive delay is 2,652 words (26 rows) plus 13 cycles, and the transmit
delay 816 words plus 4 cycles (`make test`, scenario `tx_loopback_clean`).

## Verification status

`make ci` runs lint, synthesis lint, the model tests, the galois cross-check,
every unit testbench and 19 top-level scenarios in both simulators, and the
mutants of the units whose own tests pass. Tests that fail for a known cause
are listed in `dv/tests/known_failures.txt` and reported as XFAIL. The line
path (alignment at any offset, store, output, transmit loopback, decode
disabled, reset under traffic, APB) is bit exact against the model. The
decode path is bit exact in the scenarios `awgn`, `burst`,
`intersect_t_t1`, `shortened_miscorrect`, `same_cycle_outer`,
`chien_budget`, `cfg_every_slot`, `nonconverge_full_rate`,
`flip_class_adversarial`, `worst_case_budget`, `bit_slip`, `lof_mid_block`
and `los_relock`. `make formal` proves the scheduler window at
reduced sizes and bounded at full size (doc/formal.rst).

## Known issues

- An outer half may still end up to 135 cycles after its commit in the worst
  case, so the full-rate R8 case of the zf_sched unit test overruns the slot.
  The first Chien round now starts before the commit when the engines are
  free, which brought the last decode in awgn from about cycle 134 to about
  106. Mapping the roots during the search, as the architecture intends,
  would bound the tail.
- The residual error target is missed. At Eb/N0 5.5 dB the model leaves
  14,514,956 payload bit errors in 4.0 x 10^9 with the budgeted schedule and
  13,800,505 without budgets, against fewer than 10 (`make ber`). The
  unbudgeted decoder reaches the target between 5.7 and 5.8 dB, and the
  budgeted one at 6.0 dB. The Chien budget of 16 costs about 0.2 dB.
- The cell count is far over the limit: 1,033,656 cells for the units against
  450,000 (`make synth`). Only zf_rx_align, zf_inner and zf_rx_out with
  zf_regs are within their shares. The flip queues of zf_bufctl, the update
  queues of zf_xupd, the syndrome banks of zf_sched and the held parity of
  zf_tx are held in flip-flops.
- zf_inner shows -127 ps and zf_xupd +1 ps of slack with an ideal clock at the
  slow corner (`make synth`). Layout has not been run (`make pnr` is not set
  up), nor the equivalence check and the gate-level top-level test.
- The flip storage of zf_bufctl is sized by the bound of the specification
  (section 9.2), which assumes that the flip requester takes every flip of a
  slot within 32 cycles after the slot and in slot order per macro class.
  zf_xupd does not guarantee either yet. The zf_bufctl test measures the last
  flip of a worst slot landing 55 cycles after the slot, against 71.
  zf_bufctl takes 65,924 cells with the flip budgets 20 and 13
  (`make build/synth/zf_bufctl/synth.log`), far over its share, because the
  storage grows with the budgets.
- The formal proof that zf_xupd loses and duplicates no update reaches only
  10 cycles, too short for a decode to drain, so its balance half runs only in
  simulation. The outer-contract proof of zf_sched fails on the slot overrun
  above. `make formal` ends with 3 passed, 1 failed, and is not yet part of
  CI. Coverage is not set up.
- The two transmit encoder reset mutants (m06, m14) are waived as equivalent
  by reasoning. No eqy or mcy proof was run.
- The corrected-bit counters count a bit that is flipped twice (a
  miscorrection restored by a later decode) two times. An exact count needs a
  second bit plane of about 0.8 Mbit that the storage limit does not allow.
- The receive delay is 26 rows against the target of 32 rows, because the
  transmit store and the 1.1 Mbit storage limit leave room for at most 27
  receive rows.
