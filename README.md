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

- DP-BPSK, DP-QPSK, DP-8-QAM (a 4 by 2 grid with Gray labels) and DP-16-QAM,
  chosen per context.
- AXI4-Stream ingress of `2P` T/2-spaced samples per polarization per beat,
  8-bit I and Q, with TDEST naming the context. TREADY is high out of reset.
- A calendar of 32 slots in eight groups of four. A context's share moves in
  steps of four slots, and commits apply at round boundaries without moving
  other contexts' slots. A context that gives up its share drains first.
- 2x2 butterfly FFE with `TAPS` T/2-spaced taps, decimating to T.
- CMA acquisition with the orthogonality constraint, then decision-directed
  or radius-directed LMS, chosen per context. DP-BPSK keeps the constraint in
  every mode. An update formed from block `n` applies exactly at block
  `n + D`, with `D` following the context's share.
- Feed-forward frequency estimate with an average that keeps its fraction
  bits. DP-BPSK squares the sum of both outputs' differential products, so
  it separates on an elliptical polarization state. DP-QPSK and DP-16-QAM
  take the fourth power, and DP-8-QAM the fourth power of its inner pairs
  only.
- Blind phase search with unwrap per polarization over the format's symmetry
  angle.
- Pilot frame hunt over every frame position, which finds the pilot pair in
  either order, polarization-swap detection and slip correction.
- Max-log soft demapper with per-context scale and 5-bit or 4-bit codes
  without a zero level.
- AXI4-Stream egress with per-destination ready and owned egress cycles, so
  a stalled sink never affects another context. The beat is chosen on the
  ready bits of the cycle before, and no output port depends on an input
  port in the same cycle.
- APB4 registers with shadowed per-context configuration, sticky status,
  counters and an interrupt. The C header is `sw/pf_regs.h`.

The interface is specified in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the review findings in `doc/design_review.rst` and the
verification in `doc/verification.rst`.

## Build and test

The test command is

```
make lint test elab
```

which `.ci/run` calls after installing what it needs. CI then runs the
coverage report, the planted faults and the formal proofs.

- `make lint` runs Verilator (`-Wall`) and slang on the default, min and max
  builds (`rtl/pf_build_*.f`) and on the default build with the ASAP7 macro
  models.
- `make test` runs the unit benches, the Python unit tests, the model
  self-test and the top-level tests listed in `dv/tests.mk` and
  `dv/*/tests.mk`, and prints `N passed, N failed`. Tests listed in
  `KNOWN_FAIL` run but do not fail the target.
- `make elab` runs the synthesis tool's lint for latches, combinational loops
  and undriven or multiply driven nets.
- Every test model is built with line and branch coverage. `make coverage`
  runs the tests and writes the RTL's figures to `build/coverage/summary.txt`.
  The compiler cache is used when ccache is installed.
- `make mutants` and `make formal` run the planted faults of
  `dv/mutants.rst` and the SymbiYosys proofs of `dv/formal`.
- Long runs are not part of `make test` and are run by name: `make accuracy`,
  `make accuracy_qpsk`, `make accuracy-model-nofoe`, `make channel-ranges`
  (both models) and `make channel-ranges-engine` (the same channels through
  the engine, bit-exact against the model).
- `make synth` synthesizes the default build for ASAP7 at the slow corner, and
  `make synth-unit UNIT=pf_foe` one unit alone with the same libraries and
  constraints.
- `make pnr` lays out the min build piece by piece for ASAP7 with
  OpenROAD-flow-scripts under the router, times each piece at the slow (WC)
  and fast (BC) corners, proves each routed netlist equal to its RTL
  (`make equiv`), and prints one row per piece (`make pnr-report`). A single
  piece is `make pnr-pf_sched` and `make equiv-pf_sched`. The flow settings
  are in `syn/config.mk` and the constraints in `syn/pf_engine.sdc`.
- `make gate-test` runs `share_4` of the top-level testbench against the
  model on the synthesized min build, and `make reset-check` starts that
  netlist from unknown values and fails if a control output
  (`s_axis_tready_o`, `m_axis_tvalid_o`, `m_axis_tdest_o`, `pready_o`,
  `pslverr_o`, `irq_o`) is still unknown after reset.
- None of the synthesis, layout and gate-level targets run in CI.

The commands of the team's synthesis, layout, simulation and equivalence
tools are kept in `tools/` (see `tools/README.rst`).

| build | P | CONTEXTS | TAPS | PHASES |
|---|---|---|---|---|
| default | 32 | 8 | 11 | 16 |
| min | 8 | 2 | 7 | 8 |
| max | 16 | 16 | 15 | 32 |

## Measured results

Each figure names the target that measured it. Nothing else is claimed.

| result | value | measured by |
|---|---|---|
| accuracy reference point: DP-16-QAM, 6.8 GBd (16 slots), 500 kHz linewidth, 50 ps DGD | Es/N0 14.2 dB, where the floating-point model gives BER 2.0e-2 | `make accuracy-model` |
| BER over 1,110,048 bits after acquisition, floating-point / bit-exact model | 2.009e-2 / 1.936e-2 (-3.6%, bound 10%) | `make accuracy-model` |
| output SNR, floating-point / bit-exact model | 13.19 dB / 13.24 dB (+0.05 dB, bound 0.2 dB) | `make accuracy-model` |
| the engine on the same vectors, bit-exact against the model | 5,500 beats, no mismatch; 28,684 bit errors in 1,303,744 bits counted from lock, before the model comparison's warm-up ends | `make accuracy` (`accuracy_16qam`) |
| same point with the frequency estimate off | BER 1.86e-2 / 2.07e-2 (+10.9%, fails), SNR 13.35 / 13.22 dB | `make accuracy-model-nofoe` |
| channel ranges: DP-QPSK and DP-16-QAM, 10 and 50 ps DGD, 10 and 100 kHz SOP, 4 and 32 slots | 13 of 16 channels pass | `make channel-ranges` |
| frame lock, DP-QPSK, pilot period 40 / 90 / 100 / 256 | 384 / 832 / 928 / 2,336 symbols | `make pilot_40 pilot_90 pilot_100 pilot_256` |
| slip correction, 90-degree steps, one on a pilot | DP-QPSK and DP-16-QAM: both steps corrected within two pilot periods, none left (the test then stops on DP-16-QAM errors before the first step) | `make slips_formats` |
| isolation, 8 contexts at 4 slots, one sink stalled 20,000 cycles | the other seven bit-identical to the model, DP-QPSK and mixed formats | `make multi_context_isolation multi_context_isolation_formats` |
| line and branch coverage of the RTL, as Verilator counts them, 54 of 60 tests | 97.0% / 94.1% | `make coverage` |
| formal proofs, min build | 4 properties: 2 proved, 2 bounded at depths 14 and 13 | `make formal` |
| planted faults, 30 rows | 29 killed, 1 waived as equivalent (m12) | `make mutants` |
| reacquisition after format commits mid pilot frame, 4-slot context beside seven others | 2,624 symbols (DP-QPSK to DP-16-QAM), 4,640 symbols (DP-16-QAM to DP-BPSK) | `make format_reconfig` |
| CI on this 8-core machine | lint, test and elab 407 s, mutants and formal 189 s | `.ci/run` |
| synthesis, default build, ASAP7 slow corner | 2,852,719 cells, 429,354 um2 | `make synth` |
| worst setup slack of the whole engine at 425 MHz before placement | -478 ps (not met), FFE output register to the first product of the frequency estimator | `make synth` |
| worst setup slack of each unit alone | table below | `make synth-unit UNIT=...` |

Synthesis of each unit alone, default build, with buffer trees on nets of four
or more register pins. The constraints put 40% of the period on every port
of the unit, so a path from a unit input is later than inside the engine.

| unit | worst setup slack | kind of worst path | cells | area (um2) |
|---|---|---|---|---|
| `pf_sched` | met | | 7,582 | 1,156 |
| `pf_regs` | met | | 9,056 | 1,475 |
| `pf_ingress` | met | | 7,560 | 4,839 |
| `pf_ctx_store` | met | | 88,393 | 17,913 |
| `pf_egress` | -58 ps | TREADY to TDATA, port to port | 44,810 | 9,407 |
| `pf_demap` | -51 ps | from a port | 81,780 | 11,646 |
| `pf_pilot` | -235 ps | from a port | 87,715 | 12,781 |
| `pf_adapt` | -114 ps | inside `pf_rotate` | 308,872 | 53,439 |
| `pf_foe` | -410 ps | CORDIC stage of two iterations | 299,639 | 43,517 |
| `pf_bps` | -579 ps | from a port | 950,045 | 123,329 |
| `pf_ffe` | -721 ps | from a port | 1,068,337 | 154,799 |

### Layout

The min build synthesizes to about 700,000 cells (`make gate-synth`), and
the default build to several times that. The flow's run time and memory
grow quickly with size and the machines are shared, so we lay out the min
build in pieces of at most about 40,000 synthesized cells. The seven units
below that size are laid out whole. The FFE, phase search, frequency
estimator and adaptation are larger, so their largest modules are laid out
alone, each with the parameters that its instances have in the elaborated
min build:

- `pf_ffe_lane`, one of the eight FFE lanes.
- `pf_bps_dist`, the test-phase distances of one polarization (two in the
  phase search), and `pf_bps_argmin`, its best-phase search.
- `pf_rotate` with its default parameters, the frequency estimator's
  derotator (16 instances). The phase search's 16 derotators are the same
  module with a constant phasor offset of 0 to 7 (`OFFSET`).
- `pf_cordic`, the frequency estimator's angle.
- `pf_adapt_cma`, the CMA ring error of one adapted symbol (eight in the
  adaptation).
- `pf_rotate_forward`, `pf_rotate` with `IN_W=15`, `OUT_W=12` and
  `FORWARD=1`, the adaptation's forward rotator (eight).
- `pf_foe_delay` and `pf_bps_delay`, `pf_delay_ram` as the frequency
  estimator's symbol delay (384 bits, lag 25, in register file macros) and
  as the phase search's (192 bits, lag 9, in flops, one per polarization).

Each piece is synthesized alone with the engine's SDC, so its ports carry
40% of the period on input and output as in synthesis. The reset release is
timed from the clock tree on, once the reset net is buffered. Slack is
taken with extracted parasitics after routing. Every routed netlist is
proved equal to its RTL by `make equiv-PIECE`.

| piece | cells | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted |
|---|---|---|---|---|---|---|---|
| `pf_sched` | 3,178 | 420 | 54% | 298 / 390 | 53 / 39 | 0 | 0 |
| `pf_regs` | 3,210 | 459 | 53% | 169 / 320 | 49 / 38 | 0 | 0 |
| `pf_ingress` | 20,407 | 2,891 | 50% | 131 / 308 | 31 / 35 | 0 | 0 |
| `pf_ctx_store` | 41,347 | 8,280 | 55% | 628 / 1,205 | 51 / 4 | 0 | 0 |
| `pf_demap` | 25,165 | 3,483 | 50% | 809 / 1,249 | 30 / 21 | 0 | 0 |
| `pf_egress` | 14,957 | 2,205 | 49% | 440 / 932 | 14 / 26 | 0 | 0 |
| `pf_pilot` | 30,275 | 4,538 | 51% | 978 / 1,222 | 38 / 16 | 0 | 0 |
| `pf_ffe_lane` | 23,797 | 3,221 | 49% | 161 / 811 | 56 / 24 | 0 | 0 |
| `pf_bps_dist` | 45,133 | 6,197 | 48% | 606 / 1,043 | 55 / 22 | 0 | 0 |
| `pf_bps_argmin` | 520 | 58 | 59% | 240 / 850 | 62 / 28 | 0 | 0 |
| `pf_rotate` | 2,714 | 350 | 49% | 558 / 1,003 | 31 / 30 | 0 | 0 |
| `pf_cordic` | 3,194 | 513 | 48% | 874 / 1,259 | 53 / 22 | 0 | 0 |
| `pf_adapt_cma` | 2,339 | 340 | 49% | 421 / 935 | 32 / 26 | 0 | 0 |
| `pf_rotate_forward` | 3,057 | 400 | 48% | 515 / 987 | 39 / 30 | 0 | 0 |
| `pf_foe_delay` | 1,711 | 1,049 | 51% | 1,019 / 1,098 | 8 / 36 | 0 | 0 |
| `pf_bps_delay` | 12,188 | 1,798 | 49% | 1,127 / 1,265 | 37 / 38 | 0 | 0 |

Every row is from `make pnr-PIECE` (run by `make pnr`), read by
`make pnr-report`. `pf_pilot` and `pf_adapt_cma` were laid out again after
the latest timing changes to their RTL. The cells are those of the routed
design without fill and tap cells, so they include the buffers of the clock
tree and of timing repair. `pf_ctx_store` also holds 27 register file macros
and `pf_foe_delay` nine. `make pnr` also prints each piece's synthesized
size. The largest are 41,196 (`pf_bps_dist`), 25,413 (`pf_pilot`) and
25,350 (`pf_ctx_store`). The flow's steps took at most 64 s per piece, in
under 1 GB, and the 16 pieces took about 17 minutes, one at a time, on a
loaded 8-core machine.

| result | value | measured by |
|---|---|---|
| synthesis of the min build, ASAP7 slow corner | 700,138 cells, 110,236 um2, met by 25 ps by the synthesis estimate | `make gate-synth` |
| `share_4` on the synthesized min build, against the model | pass, 600 beats checked | `make gate-test` |
| control outputs from an unknown start, synthesized min build | known in all 65 checks, in reset and over 64 cycles after it | `make reset-check` |
| routed netlists proved equal to the RTL | 16 of 16 pieces | `make equiv` (within `make pnr`), `make equiv-pf_pilot`, `make equiv-pf_adapt_cma` |

## Known issues

- 425 MHz is not met. Each unit's worst path is in the table above. Inside
  the units the remaining register-to-register failures are the frequency
  estimator's CORDIC (two iterations per stage, about -390 ps) and its
  squaring products (about -190 ps), and the phasor-to-product stage of the
  shared `pf_rotate` (about -50 to -200 ps). The FFE, phase search, pilot and
  demapper figures come from unit input ports. In the whole engine the worst
  path (-478 ps) runs from the FFE output register into the frequency
  estimator's first product and its format-dependent rounding, which share
  one stage. The whole-engine figure was measured before the hunt table got
  its reset, which adds flops but no logic depth. Timing after routing has
  been run only on the pieces of the min build (see Layout).
- Top-level tests that fail and stay in the suite as known failures, all
  bit-exact against the model, so the engine matches the specification and
  the misses are in the algorithm or its settings:
  - `formats_shares`, `formats_shares_min`, `formats_shares_max`: DP-16-QAM
    contexts keep bit errors after lock on the testbench's channel (2, 589
    and 2,097 errors).
  - `slips_formats`: DP-16-QAM has bit errors between lock and the first
    injected step. The steps themselves are corrected in DP-QPSK and
    DP-16-QAM. DP-BPSK and DP-8-QAM are not reached.
  - `update_delay_corner`: DP-16-QAM in radius-directed mode loses its lock.
    The radius-directed error is as large as the CMA error, and `mu_dd` set
    for decision-directed mode is then too large a step. The floating-point
    model shows the same.
  - `format_reconfig`: after the second commit DP-BPSK keeps 2 bit errors
    after lock, and the test stops there, so the commit to DP-8-QAM is not
    reached. The first two relocks are within 2^16 symbols.
- `make channel-ranges`: DP-16-QAM at 4 slots cannot follow 100 kHz SOP
  rotation in either model, and at 32 slots and 50 ps DGD the bit-exact
  model loses lock at 100 kHz where the floating-point model holds. These
  runs are in the bit-exact and floating-point models only, not through the
  engine.
- The accuracy target is met with the frequency estimate on. With it off,
  the bit-exact BER is 10.9% above the floating-point BER, past the 10%
  bound, because of more cycle slips. The 4-bit code is not measured
  against the bound.
- In the floating-point model, DP-BPSK on an elliptical polarization state
  with the frequency estimate on does not separate (BER 0.5), because a mixed
  CMA output has no second-power tone. `bpsk_elliptical` passes through the
  engine on its channel.
- The phase search builds its symbol delay from flops (about 27,000
  registers), because one delay line across the block put unbuffered address
  nets on all 34 RAM macros.
- Layout covers the min build only, and not all of it. Outside the modules
  laid out alone, the logic of four units has not been laid out: most of
  `pf_adapt` (about 148,000 of its 183,000 synthesized cells, all in the
  module itself), the frequency estimator's squaring, averages and angle
  steps, the phase search's windows, unwrap and decisions, and the FFE's
  descriptor line. This logic sits in the
  units' own modules and cannot be cut further without changing the RTL.
  `pf_bps_decide` is a module of its own but has no clock, so it stays with
  its unit. No piece is timed in the engine's context, so paths between
  units are timed only against the 40% port budgets.
- At the fast corner, the platform's fast library has timing groups from A
  to Y of the XOR2 and XNOR2 cells (x1 and x2) that the slow library, to
  which the layout is linked, lacks. The timer drops them, so the fast
  corner's hold figures do not cover those groups.
- The register file macros have a single library, so the fast corner times
  them with the same figures as the slow corner.
- No cover points are declared, so the coverage report's cover-point figure
  is 0 of 0.
- The formal proofs of the context store and of egress order are bounded
  (depths 14 and 13), because induction does not close without invariants on
  the internal queues.
- Review case V1 (a commit lowering `foe_alpha`) is fixed by restarting on
  that change, but no directed test covers it yet.
- When a restart puts the pilot pair across the frame counter's wrap
  (positions N-1 and 0), the hunt can lock on the second pilot first. Frame
  verification then fails and the hunt restarts, which costs about one more
  hunt.
- No shipped build leaves a TDEST value unused, so the bad-TDEST path is
  tested on a six-context build list of the testbench only.
- The testbench's test program compiles into one very large C++ function
  per build list, which sets the floor of the build time.
