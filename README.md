# Pontefract-DSP

Pontefract-DSP is a shared receive equalizer and carrier-recovery engine for
digital-subcarrier coherent optics. Up to eight subcarriers (contexts) share
one engine, one time-multiplexed block per cycle, at up to 32 symbols per
clock. Each context's output depends only on its own input stream and its own
configuration.

```
 s_axis --> pf_ingress --> pf_sched --> pf_ctx_store --> pf_ffe --> pf_foe --> pf_bps --> pf_pilot --> pf_demap --> pf_egress --> m_axis
            (FIFO RAM)     (calendar)        ^              |          |          |
                                             |              +----------+----------+--> pf_adapt
                                             +---------------------------------------------+
 APB <--> pf_regs (shadow and active configuration, commit, status, counters, interrupt)
```

## Features

- AXI4-Stream ingress of `2P` T/2-spaced samples per polarization per beat,
  8-bit I and Q, with TDEST naming the context. TREADY is high out of reset.
- A calendar of 32 slots in eight groups of four. A context's share moves in
  steps of four slots, and commits apply at round boundaries without moving
  other contexts' slots. A context that gives up its share drains first.
- 2x2 butterfly FFE with `TAPS` T/2-spaced taps, decimating to T.
- CMA acquisition with the orthogonality constraint, then decision-directed
  LMS. An update formed from block `n` applies exactly at block `n + D`, with
  `D` following the context's share.
- Feed-forward fourth-power frequency estimate, blind phase search and unwrap
  per polarization.
- Pilot frame hunt over every frame position, polarization-swap detection and
  90-degree slip correction.
- Max-log soft demapper with per-context scale and 5-bit or 4-bit codes
  without a zero level. DP-QPSK is built. DP-BPSK, DP-8-QAM and DP-16-QAM are
  specified but not built yet, and a commit selecting them is rejected.
- AXI4-Stream egress with per-destination ready and owned egress cycles, so
  a stalled sink never affects another context.
- APB4 registers with shadowed per-context configuration, sticky status,
  counters and an interrupt. The C header is `sw/pf_regs.h`.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst` and the review findings in `doc/design_review.rst`.

## Build and test

The test command is

```
make lint test elab
```

which `.ci/run` calls after installing what it needs. `make lint` runs
Verilator (`-Wall`) and slang on the default, min and max builds
(`rtl/pf_build_*.f`). `make test` runs the unit benches and the top-level
tests listed in `dv/tests.mk` and prints `N passed, N failed`. `make elab`
runs the synthesis tool's lint for latches, combinational loops and undriven
or multiply driven nets. `make synth` synthesizes the default build for
ASAP7. The commands of the team's synthesis, layout, simulation and
equivalence tools are kept in `tools/` (see `tools/README.rst`).

| build | P | CONTEXTS | TAPS | PHASES |
|---|---|---|---|---|
| default | 32 | 8 | 11 | 16 |
| min | 8 | 2 | 7 | 8 |
| max | 16 | 16 | 15 | 32 |

## Measured results

Each figure names the target that measured it. Nothing else is claimed.

| result | value | measured by |
|---|---|---|
| top-level tests, bit-exact against the model | see the `N passed, N failed` line of the last run | `make test` |
| frame lock, DP-QPSK, pilot period 40 / 90 / 100 / 256 | 384 / 832 / 928 / 2,336 symbols | `make pilot_40 pilot_90 pilot_100 pilot_256` |
| slip correction, period 40 | both injected steps corrected 80 symbols after they reach the output, none left | `make slips` |
| isolation, 8 contexts at 4 slots, one sink stalled 20,000 cycles | 40,703 beats bit-identical to the model | `make multi_context_isolation` |
| DP-QPSK, 12 dB Es/N0, 100 kHz linewidth, 50 MHz offset, 10 ps DGD | 58 bit errors in about 1.02 million bits after lock | `make accuracy` |
| same channel, floating-point model | 40 bit errors in 754,896 bits after 1,792 warm-up blocks | `dv/py/pf_ber.py` |
| formal proofs, min build | 4 properties: 2 proved, 2 bounded at depths 14 and 13 | `make formal` |
| planted faults, every unit but the pilot unit | 24 killed, 2 equivalent rows waived | `make mutants` |
| planted faults in the pilot unit (not in CI) | 3 killed, 1 survivor | `make mutants MUTANT_UNITS=pf_pilot` |
| synthesis, default build, ASAP7 slow corner | 2,472,803 cells, 381,219 um2 | `make synth` |
| worst setup slack at 425 MHz, before placement | -4,127 ps (not met) | `make synth` |

The accuracy rows are DP-QPSK. The customer's accuracy target is stated for
DP-16-QAM, which is not built yet, so that target is not measured.

## Known issues

- Formats other than DP-QPSK are not built. The demapper has the metrics of
  all four formats, but the phase search decisions, the half-turn symmetry of
  DP-BPSK and DP-8-QAM, and the DP-BPSK rule that keeps the orthogonality
  constraint in decision-directed mode are missing. A commit selecting those
  formats is rejected.
- The accuracy target (DP-16-QAM at 6.8 GBd, 500 kHz linewidth, 50 ps DGD,
  BER within 10% of the floating-point model, output SNR within 0.2 dB) is not
  measured, because DP-16-QAM is not built. The floating-point model shows
  that the fourth-power statistic clips DP-16-QAM corner points at the
  specified widths.
- 425 MHz is not met after synthesis (-4,127 ps). The worst paths start in
  the pending-update tags of `pf_ctx_store`, where the context select fans
  out unbuffered. No timing has been run after placement.
- Layout (`make pnr`), the equivalence check of routed netlists and the
  gate-level reset check from unknown state are not built.
- Line and branch coverage (`make coverage`) has not been measured against
  its 90% target and is not in CI.
- The pilot unit's mutant rows are not in CI. Row m31 (`>=` turned into `>`
  in the hunt count) survives. It looks equivalent, because both branches
  give the period when the sum equals it, but the equivalence check ran out
  of its 600 s budget and both waivers are used by rows m11 and m12.
- The 100 kHz polarization-tracking run on a 4-slot and a 32-slot context
  is not in the suite.
- The formal proofs of the context store and of egress order are bounded
  (depths 14 and 13), because induction does not close without invariants on
  the internal queues.
- When a restart puts the pilot pair across the frame counter's wrap
  (positions N-1 and 0), the hunt can lock on the second pilot first. Frame
  verification then fails and the hunt restarts, which costs about one more
  hunt.
- No shipped build leaves a TDEST value unused, so the bad-TDEST path is
  tested on a six-context build list of the testbench only.
