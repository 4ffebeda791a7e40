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
  `n + D`, with `D` following the context's share. Each step is `2^-mu` or
  `1.5 * 2^-mu`, and the CMA and radius-directed error is 16 bits wide.
  The mode is decided once per update period, and the CMA time counts only
  the updates formed while adaptation is on.
- Feed-forward frequency estimate with an average that keeps its fraction
  bits and rounds its shift. DP-BPSK squares the sum of both outputs'
  differential products, so it separates on an elliptical polarization
  state. DP-QPSK takes the fourth power, DP-8-QAM the fourth power of its
  inner pairs only, and DP-16-QAM that of pairs on its inner and outer rings
  only (QPSK partitioning by `|y|^2` against bounds from `sym_level`).
  Once the frame is locked, every format leaves the pilot pairs out of the
  statistic, with the frame state carried to the estimator by the tap
  updates.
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
  models, and fails on any RTL file that `verible-verilog-format --verify`
  finds unformatted (`make lint-format`).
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
  constraints. `make ffe-groups` then checks in the netlist of
  `make synth-unit UNIT=pf_ffe` that each FFE lane group has its own input
  registers.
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
| accuracy reference point: DP-16-QAM, 6.8 GBd (16 slots), 500 kHz linewidth, 50 ps DGD | Es/N0 14.2 dB, where the floating-point model gives BER 1.84e-2 | `make accuracy-model` |
| BER over 1,110,048 bits after acquisition, floating-point / bit-exact model | 1.841e-2 / 2.018e-2 (+9.6%, bound 10%) | `make accuracy-model` |
| output SNR, floating-point / bit-exact model | 13.31 dB / 13.20 dB (-0.11 dB, bound 0.2 dB) | `make accuracy-model` |
| the engine on the same vectors | every one of 5,500 beats bit-exact against the model, lock at symbol 8,352 as in both models | `make accuracy` |
| the same point with the frequency estimate off | not run on this version | `make accuracy-model-nofoe` |
| channel ranges: DP-QPSK and DP-16-QAM, 10 and 50 ps DGD, 10 and 100 kHz SOP, 4 and 32 slots, frequency estimate on | 13 of 16 channels lock within 65,536 symbols and pass in both models; DP-16-QAM on 4 slots at 100 kHz (10 and 50 ps) and on 32 slots at 50 ps and 10 kHz fail (known issues). Through the engine, the higher-SNR run of each of the 16 channels locks within 65,536 symbols (608 to 33,312) and is bit-exact against the model on every beat | `make channel-ranges`, `make channel-ranges-engine` |
| frame lock, DP-QPSK, pilot period 40 / 256 | 384 / 2,336 symbols | `make pilot_40 pilot_256` |
| frame lock with the pilot pair at positions N-1 and 0 after a restart | 368 symbols at period 40, 424 at period 47 | `make pilot_pair_wrap` |
| slip correction, 90-degree steps, one on a pilot | every step in all four formats corrected within two pilot periods; no bit error between lock and the first step in any format | `make slips_formats` |
| DP-BPSK on an elliptical polarization state, frequency estimate on | floating-point BER 2.8e-4; the engine locks after 2,408 symbols with no bit error after lock | `make py_float_model bpsk_elliptical` |
| format tests, every format and share, default, min and max builds | no bit error after lock on any context | `make formats_shares formats_shares_min formats_shares_max` |
| reacquisition after format commits mid pilot frame, 4-slot context beside seven others | 2,464 (DP-QPSK to DP-16-QAM), 2,496 (to DP-BPSK) and 2,496 (to DP-8-QAM) symbols, no bit error after relock, the other seven bit-identical to a recorded pass | `make format_reconfig` |
| commit lowering `foe_alpha` from 9 to 1 | relock after 384 symbols | `make foe_alpha_commit` |
| isolation, 8 contexts at 4 slots, one sink stalled 20,000 cycles | the other seven bit-identical to the model, DP-QPSK and mixed formats | `make multi_context_isolation multi_context_isolation_formats` |
| adaptation set on a context after 12 update periods without it, and commits of `cma_periods` and `rde` ten blocks into a period, 8 contexts | CMA first (LIVE bit 3 clear until 8 updates are formed), each commit taking effect at the next period, no relock and no bit error after lock; every beat bit-exact | `make adapt_resume mode_commit` |
| one DP-16-QAM context held in CMA 6 dB low beside seven others, half steps on three | the held context never leaves CMA; the seven lock after 384 to 1,888 symbols with no bit error after lock; every beat bit-exact | `make cma_hold` |
| CI on this 8-core machine with a cold compiler cache, with the min build's synthesis and gate-level runs, layouts, unit syntheses and the engine's channel-range runs beside it | lint, test and elab 1,331 s, coverage report 1 s, mutants and formal 801 s: 2,133 s for the six targets, against an aim of half an hour (missed under that load, known issues) | `.ci/run` |
| synthesis of the whole engine, default build, ASAP7 slow corner | 3,515,423 cells, 535,911 um2, worst setup slack -98 ps (missed, total -7,285 ps); the worst path joins two adaptation filters' window registers, and 19 of the 20 worst start at the pilot unit's forward flag; best figure on this version -14 ps (known issues) | `make synth` |
| worst setup slack of each unit alone | table below | `make synth-unit UNIT=...` |

Synthesis of each unit alone, default build, ASAP7 slow corner, with buffer
trees on nets of four or more register pins. The constraints put 40% of the
period on every port of the unit, so a path from a unit input is later than
inside the engine. The slack is the timing report's. Every row is of this
version. `pf_pilot` and `pf_demap` were run on their final RTL, after
their lane positions and slot select were registered a stage earlier, and
`pf_adapt` after the step factor's registers.
The other units' RTL did not change after their run.

| unit | worst setup slack | kind of worst path | cells | area (um2) |
|---|---|---|---|---|
| `pf_sched` | +151 ps | `level_i` to `underrun_o`, port to port | 8,014 | 1,227 |
| `pf_regs` | +122 ps | `pwrite_i` to `req_o`, port to port | 9,275 | 1,485 |
| `pf_ingress` | +78 ps | `s_axis_tvalid_i` to `drop_count_o`, port to port | 7,560 | 4,839 |
| `pf_ctx_store` | +32 ps | merge of the update into the stored taps | 94,198 | 22,492 |
| `pf_ffe` | +672 ps | final add of the accumulator (stage 4) | 1,319,657 | 196,678 |
| `pf_foe` | +135 ps | alpha shift select to the average's read register | 427,391 | 63,103 |
| `pf_bps` | +64 ps | rotator phasor register to its product | 988,942 | 135,670 |
| `pf_pilot` | +151 ps | forwarded lock state to the stored state | 94,712 | 15,278 |
| `pf_demap` | +280 ps | LLR scale to the scaled metric register | 85,666 | 12,285 |
| `pf_adapt` | +92 ps | gradient sum to the step factor's `3G` register | 421,364 | 70,966 |
| `pf_egress` | +224 ps | read pointer to `m_axis_tuser_o` | 44,106 | 9,125 |

### Layout

The min build synthesizes to about 830,000 cells (`make gate-synth`), and
the default build to about 3,515,000 (`make synth`). The flow's run time and memory
grow quickly with size and the machines are shared, so we lay out the min
build in pieces of at most about 40,000 synthesized cells. The seven units
below that size are laid out whole. The FFE, phase search, frequency
estimator and adaptation are larger, so their largest modules are laid out
alone, each with the parameters that its instances have in the elaborated
min build:

- `pf_ffe_input`, the FFE's input registers with the Booth digits and taps
  of its two lane groups, `pf_ffe_lane`, one of the eight FFE lanes, and
  `pf_ffe_desc_line`, `pf_desc_line` with `DEPTH=6` (`LAT_FFE`), the FFE's
  descriptor line. `pf_ffe` holds no logic of its own, so these three cover
  the FFE.
- `pf_bps_dist`, the test-phase distances of one polarization (two in the
  phase search), `pf_bps_argmin`, its best-phase search, `pf_bps_window`,
  the window tails and sums, `pf_bps_unwrap`, the steps, unwrap and phase
  index, `pf_bps_theta`, the phase of the adapted symbols, and `pf_bps_feed`,
  the decisions (`pf_bps_decide`) and output registers.
- `pf_bps_desc_line`, `pf_desc_line` with `DEPTH=16`, the phase search's
  descriptor line, with every field of every stage kept.
- `pf_rotate` with its default parameters, the frequency estimator's
  derotator (16 instances), which is also the phase search's derotator with
  phasor offset 0. `pf_bps_rotate_1` to `pf_bps_rotate_7` are `pf_rotate`
  with `OFFSET=1` to `7`, the phase search's other derotators (two of each).
- `pf_cordic`, the frequency estimator's angle.
- The frequency estimator's other modules: `pf_foe_input` (input registers
  and last symbols), `pf_foe_rings` (the DP-16-QAM ring flags of a block),
  `pf_foe_mask` (the lanes left out of the statistic once the frame is
  locked), `pf_foe_lane` (the statistic terms of one symbol, eight in the estimator),
  `pf_foe_average` (block statistic, average and mean) and `pf_foe_ramp`
  (frequency, phase ramp and accumulator), and `pf_foe_desc_line`, its
  descriptor line (`pf_desc_line` with `DEPTH=31`, `LAT_FOE`). `pf_foe`
  itself holds no logic: it only connects these, its delay and derotators.
- `pf_adapt_cma`, the CMA ring error of one adapted symbol (eight in the
  adaptation).
- `pf_adapt_radii`, the ring radii formed ahead of the adaptation, and
  `pf_adapt_ctrl`, the adaptation's descriptor line, period end, period
  count and mode, CMA radius, error choice flags, step size and update
  header.
- `pf_rotate_forward`, `pf_rotate` with `IN_W=15`, `OUT_W=12` and
  `FORWARD=1`, the adaptation's forward rotator (eight).
- `pf_adapt_delay`, the adaptation's two delay lines (18 register file
  macros), `pf_adapt_dd`, its decision-directed errors with their eight
  rotators, `pf_adapt_grad`, the error choice, products and lane sums of
  one filter (four in the adaptation), `pf_adapt_bank`, the gradient bank,
  and `pf_adapt_step`, the step-size rounding, saturation and orthogonality
  constraint. `pf_adapt` holds no logic of its own, only these instances
  and simulation checks, so with these pieces the whole adaptation is laid
  out.
- `pf_foe_delay`, `pf_delay_ram` as the frequency estimator's symbol delay
  (384 bits, lag 25, in register file macros), and `pf_bps_delay`, the phase
  search's input register and its two delay lines (192 bits, lag 9, in
  flops).
- `pf_reset_sync`, the engine's reset synchronizer. Outside it, `pf_engine`
  only connects the units.

`pf_bps` only connects its modules and holds no logic of its own, and
`pf_bps_decide` has no clock and is laid out inside `pf_bps_feed`, so the
whole phase search is laid out in these pieces. `pf_bps_feed` and
`pf_bps_desc_line` have more ports than the edge of the die holds with a
pin on every second track, so their pins take every track.

Each piece is synthesized alone with the engine's SDC, so its ports carry
40% of the period on input and output as in synthesis. The reset release is
timed from the clock tree on, once the reset net is buffered. Slack is
taken with extracted parasitics after routing. Every routed netlist is
proved equal to its RTL by `make equiv-PIECE`.

| piece | cells | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted |
|---|---|---|---|---|---|---|---|
| `pf_sched` | 3,264 | 434 | 54% | 298 / 390 | 52 / 38 | 0 | 0 |
| `pf_regs` | 3,270 | 461 | 53% | 170 / 324 | 48 / 38 | 0 | 0 |
| `pf_ingress` | 20,407 | 2,891 | 50% | 131 / 307 | 30 / 34 | 0 | 0 |
| `pf_ctx_store` | 44,917 | 8,572 | 56% | 563 / 1,192 | 41 / 12 | 0 | 0 |
| `pf_demap` | 25,744 | 3,555 | 50% | 727 / 1,243 | 35 / 18 | 0 | 0 |
| `pf_egress` | 15,027 | 2,218 | 49% | 508 / 952 | 12 / 21 | 0 | 0 |
| `pf_pilot` | 31,205 | 4,639 | 50% | 868 / 1,159 | 44 / 17 | 0 | 0 |
| `pf_ffe_input` | 11,628 | 1,387 | 43% | 1,157 / 1,271 | 20 / 47 | 0 | 0 |
| `pf_ffe_lane` | 27,457 | 3,963 | 47% | 603 / 1,030 | 54 / 22 | 0 | 0 |
| `pf_ffe_desc_line` | 2,901 | 385 | 59% | 416 / 445 | 15 / 19 | 0 | 0 |
| `pf_bps_dist` | 45,133 | 6,197 | 48% | 605 / 1,042 | 54 / 21 | 0 | 0 |
| `pf_bps_argmin` | 520 | 58 | 59% | 240 / 850 | 62 / 28 | 0 | 0 |
| `pf_rotate` | 2,714 | 350 | 49% | 557 / 1,002 | 31 / 29 | 0 | 0 |
| `pf_cordic` | 3,194 | 513 | 48% | 874 / 1,258 | 53 / 22 | 0 | 0 |
| `pf_adapt_cma` | 2,376 | 344 | 49% | 416 / 939 | 53 / 25 | 0 | 0 |
| `pf_rotate_forward` | 3,057 | 400 | 48% | 515 / 987 | 39 / 30 | 0 | 0 |
| `pf_foe_delay` | 1,711 | 1,049 | 51% | 1,019 / 1,098 | 7 / 35 | 0 | 0 |
| `pf_bps_delay` | 26,117 | 3,794 | 50% | 1,102 / 1,247 | 48 / 34 | 0 | 0 |
| `pf_bps_desc_line` | 7,407 | 994 | 59% | 415 / 445 | 32 / 18 | 0 | 0 |
| `pf_bps_window` | 3,206 | 469 | 52% | 586 / 1,003 | 48 / 43 | 0 | 0 |
| `pf_bps_unwrap` | 150 | 25 | 53% | 972 / 1,204 | 77 / 37 | 0 | 0 |
| `pf_bps_theta` | 2,622 | 427 | 49% | 941 / 1,188 | 26 / 20 | 0 | 0 |
| `pf_bps_feed` | 3,900 | 474 | 60% | 756 / 1,096 | 31 / 64 | 0 | 0 |
| `pf_bps_rotate_1` | 2,906 | 374 | 49% | 526 / 984 | 47 / 30 | 0 | 0 |
| `pf_bps_rotate_2` | 2,886 | 374 | 49% | 512 / 980 | 31 / 29 | 0 | 0 |
| `pf_bps_rotate_3` | 2,926 | 381 | 49% | 529 / 990 | 56 / 29 | 0 | 0 |
| `pf_bps_rotate_4` | 2,872 | 373 | 49% | 501 / 977 | 55 / 31 | 0 | 0 |
| `pf_bps_rotate_5` | 2,910 | 380 | 49% | 529 / 989 | 41 / 30 | 0 | 0 |
| `pf_bps_rotate_6` | 2,898 | 379 | 48% | 485 / 965 | 38 / 29 | 0 | 0 |
| `pf_bps_rotate_7` | 2,918 | 378 | 48% | 533 / 987 | 54 / 31 | 0 | 0 |
| `pf_adapt_delay` | 6,246 | 4,772 | 50% | 973 / 1,071 | 34 / 40 | 0 | 0 |
| `pf_adapt_dd` | 25,277 | 3,345 | 48% | 584 / 1,070 | 47 / 20 | 0 | 0 |
| `pf_adapt_grad` | 43,638 | 5,968 | 50% | 100 / 762 | 38 / 53 | 0 | 0 |
| `pf_adapt_bank` | 39,652 | 5,436 | 56% | 270 / 1,112 | 43 / 29 | 0 | 0 |
| `pf_adapt_step` | 59,135 | 7,089 | 59% | 60 / 768 | 51 / 28 | 0 | 0 |
| `pf_adapt_radii` | 826 | 125 | 50% | 1,171 / 1,313 | 46 / 25 | 0 | 0 |
| `pf_adapt_ctrl` | 2,232 | 359 | 51% | 942 / 1,188 | 30 / 21 | 0 | 0 |
| `pf_foe_input` | 4,780 | 634 | 56% | 738 / 1,089 | 20 / 29 | 0 | 0 |
| `pf_foe_rings` | 9,286 | 1,294 | 48% | 323 / 891 | 47 / 19 | 0 | 0 |
| `pf_foe_mask` | 199 | 28 | 56% | 760 / 1,101 | 94 / 50 | 0 | 0 |
| `pf_foe_lane` | 7,918 | 1,063 | 47% | 405 / 930 | 60 / 33 | 0 | 0 |
| `pf_foe_average` | 3,308 | 470 | 51% | 256 / 859 | 59 / 26 | 0 | 0 |
| `pf_foe_ramp` | 1,922 | 293 | 51% | 431 / 937 | 54 / 23 | 0 | 0 |
| `pf_foe_desc_line` | 9,659 | 1,585 | 49% | 1,143 / 1,270 | 41 / 15 | 0 | 0 |
| `pf_reset_sync` | 10 | 3 | 5% | 1,265 / 1,344 | 67 / 31 | 0 | 0 |

Every row is from `make pnr-PIECE` and `make equiv-PIECE`, run for all 45
pieces on this version and read by `make pnr-report`. `pf_adapt_step` was
laid out again after its step factor's registers were added, and
`pf_adapt_grad` after a keep attribute was added to its operand registers
and dropped again. `pf_ffe_input` has about
4,000 ports on 1,000 um2 of cells, so it is floorplanned at 30% utilization
with a pin on every track (`syn/config.mk`). `pf_foe_desc_line` holds the
estimator's 31-stage descriptor line, and its ports are only the fields of
the stages that the estimator reads and the last stage (281 pins).
`pf_reset_sync` takes a fixed die of 12 by 12 um, because its two flops are
far smaller than the pitch of the power grid. `pf_foe_mask`, laid out for
the first time, fits the default floorplan.

The cells are those of the routed design without fill and tap cells, so
they include the buffers of the clock tree and of timing repair.
`pf_ctx_store` also holds 27 register file macros and `pf_foe_delay` nine.

`make pnr` also prints each piece's synthesized size. The largest are
41,196 (`pf_bps_dist`), 39,062 (`pf_adapt_step`) and 37,275
(`pf_adapt_grad`). No step of the flow took more than 54 s or 0.9 GB. With
synthesis and the equivalence proof, a piece took 1 to 8 minutes, and the
last runs of the 45 pieces took about 71 minutes together, mostly one at a
time, on an 8-core machine that was running simulations and syntheses
beside them.

| result | value | measured by |
|---|---|---|
| synthesis of the min build, ASAP7 slow corner | 832,000 cells, 131,269 um2, worst setup slack +12 ps (met), the adaptation's gradient bank | `make gate-synth` |
| `share_4` on the synthesized min build, against the model | pass, 600 beats checked | `make gate-test` |
| control outputs from an unknown start, synthesized min build | known in all 65 checks, in reset and over 64 cycles after it | `make reset-check` |
| routed netlists proved equal to the RTL | 45 of 45 pieces | `make equiv-PIECE` after each `make pnr-PIECE` |

## Release status

We do not call this block released. The checks below were run on the
version in this repository unless the row says otherwise, and the known
issues that follow keep it from release: the whole engine misses 425 MHz in
synthesis of the default build, three DP-16-QAM channels of the channel
ranges miss their target, and DP-16-QAM does not relock after a format
commit at 28 slots (`format_reconfig_28`).

| check | state | target |
|---|---|---|
| lint, Verilator `-Wall` and slang, three builds and the macro build | passes | `make lint` |
| unit and top-level tests | 88 passed, 0 failed; `format_reconfig_28` runs as a known failure | `make test` |
| synthesis lint (latches, loops, undriven and multiply driven nets) | passes | `make elab` |
| line, branch and cover-point coverage, 79 of 80 tests (without `format_reconfig_28`) | 96.5% / 94.3% / 98.8% (255 of 258 bins), target 90% met | `make coverage` |
| formal proofs, min build | 4 of 4 properties proved (three by k-induction, one by PDR) | `make formal` |
| planted faults, 31 rows | 30 killed, 1 waived as equivalent (m40, proved again on this version's demapper by `make mutant-proof-m40`, 412 partitions), none survived | `make mutants` |
| whole-engine synthesis at 425 MHz, default build | missed: -98 ps, 3,515,423 cells, 535,911 um2 (best on this version -14 ps) | `make synth` |
| each unit alone at 425 MHz, default build | 11 of 11 met | `make synth-unit UNIT=...` |
| whole-engine synthesis at 425 MHz, min build | met: +12 ps, 832,000 cells, 131,269 um2 | `make gate-synth` |
| layout of the min build's pieces, WC and BC | 45 of 45 met, no DRC, nothing unrouted | `make pnr` (each piece by `make pnr-PIECE`) |
| routed netlists equal to their RTL | 45 of 45 proved | `make equiv-PIECE` for each piece |
| gate-level top-level test, synthesized min build | `share_4` passes, 600 beats against the model | `make gate-test` |
| control outputs from an unknown start, synthesized min build | all known, 65 checks | `make reset-check` |
| accuracy against the floating-point model, and the engine on the same vectors | within both bounds; the engine bit-exact on all 5,500 beats | `make accuracy` |
| channel ranges | 13 of 16 in both models; 16 of 16 lock and are bit-exact through the engine | `make channel-ranges`, `make channel-ranges-engine` |
| review findings | every row names its test or run and its state | `doc/design_review.rst` |

The checks were run on the commits of this version. `.ci/run` ran on a
clean clone of the commit before the last change to the RTL. That change
only dropped a synthesis attribute, and lint and the format check were run
again on it. The unit, layout, gate-level and whole-engine figures are of
the last commit.

## Known issues

- The whole engine misses 425 MHz in synthesis (`make synth`, default
  build) on this version. On the last commit the timing report's worst
  slack is -98 ps (total -7,285 ps). Its worst path runs from the window
  register of one adaptation filter into the products of the other filter
  of the same input, because synthesis joined the two filters' equal window
  registers, and the other 19 of the 20 worst paths (-53 to -63 ps) start at the
  pilot unit's forward flag (`forward_q`) in its stage-2 lock loop, which
  meets by 151 ps when the pilot unit is synthesized alone. The synthesis
  tool's own layout estimate meets by 4 ps. Two attempts were made on this
  version. The first run, after the pilot and demapper changes, missed by
  140 ps at the joined window registers. Keeping them apart with the keep
  attribute gave -14 ps, the best figure, at the half-step select of the
  step factor. Registering `2G` and `3G` and picking after the register
  cleared that path, and that run missed by 169 ps on 20 paths from the
  scheduler's slot register (`slot_q`) through the pop decode into the
  ingress head sequence numbers (`head_seq_q`), a path between units that
  the 40% port budgets of the unit syntheses hide (the pop enters the
  sequence increment as its carry-in). The keep attribute was then dropped,
  because it left the kept registers without buffer trees and `pf_adapt`
  alone missed by 173 ps with it. The worst path of the whole engine moves
  between units by 100 to 150 ps from run to run with changes elsewhere.
  The next steps are copies of the filters' window registers that differ
  in structure, so that synthesis cannot join them, a registered copy of
  the pilot unit's forward flag per lane group, and the pop taken out of
  the ingress increment's carry chain (a registered `head_seq + 1` per
  context, picked by the pop).
- The synthesis tool's own estimate and its timing report disagree by 100 to
  350 ps on the large units, and small changes of the RTL move a unit's
  slack by 50 to 100 ps. The figures above are from the timing report.
- `.ci/run` took 2,133 s on a clean clone of this version, against the
  requirements' aim of half an hour for the six targets. The machine was
  running the min build's synthesis, layouts, unit syntheses and the
  engine's channel-range runs beside it, and the three testbench builds
  took about 1,000 s each instead of about 480 s. The previous version
  took 1,233 s with less beside it. No work was spent on CI time.
- The pilot unit's register copies and the step factor's copies of the
  half-step flag rely on the synthesis attribute that keeps equal
  registers apart, and a flow that ignores it joins them again. On the
  adaptation filters' operand registers the same attribute left each
  register driving its products without a buffer tree (`pf_adapt` alone
  missed by 173 ps), so it is not used there.
- `make channel-ranges`: 13 of 16 channels pass in both models, against a
  target of 16. DP-16-QAM on 4 slots at 100 kHz SOP rotation fails at 10 ps
  (a late or lost lock at 20 dB) and at 50 ps (both models lose lock at
  20 dB, BER 0.26 and 0.35), and DP-16-QAM on 32 slots at 50 ps and 10 kHz
  fails the BER agreement on a count of 31 against 27 bit errors. Two
  attempts were made on this version. The first held the estimate until
  acquisition, and then restarted the DP-16-QAM average at the first
  pilot-masked block. The second dropped three or two quarters of it
  there. The best figure was 14 of 16 (restart, or three quarters dropped),
  but each of those put bit errors into `slips_formats` or
  `formats_shares_min`, so the landed rule lets the average run on. The
  estimate's bias at 100 kHz was traced to the pilot pairs (verification
  plan, adaptation misses), and the pilot-masked statistic removes it in
  every traced run. The channel at 32 slots, 50 ps and 100 kHz, the miss of
  the previous version, now locks in both models with the half-step
  settings. `make channel-ranges-engine` passes all 16 channels, because it
  checks lock and bit-exactness through the engine, not the BER target.
- DP-16-QAM at seven and eight groups has little margin: in the
  floating-point model the recommended half-step settings locked the 32-slot
  50 ps, 100 kHz channel on 4 of 8 seeds (1 of 8 with the previous
  settings), and with the update delay forced to 48 blocks all 8. The
  update delay (`D` = 84 and 96 blocks) is the limit there.
- `format_reconfig_28` stays a known failure (`make format_reconfig_28`).
  The 28-slot context locks on DP-QPSK after 4,704 symbols with 16 bit
  errors in 108,872 bits before the change. After its commit to DP-16-QAM
  in mid frame (restart block 1,025, frame position 32 of 64) it has not
  relocked 82,400 symbols later. Every beat is bit-exact against the model,
  and the 4-slot context beside it is bit-identical to the recorded pass.
  The test keeps its settings (`mu_cma` 7, `mu_dd` 4, no half bits), which
  hand over to decision-directed mode at block 128, when only two CMA
  updates have reached the taps (`D` = 84). The format commit is not the
  cause: in the bit-exact model the DP-16-QAM part after the restart is
  lane for lane that of a context that starts in DP-16-QAM. The channel
  (50 ps, 100 kHz SOP rotation, 11.9 GBd) is beyond what seven groups
  acquire cleanly. With the recommended seven-group settings both models
  relock (floating-point model after 30,528 symbols, bit-exact after
  30,400) and then lose lock again, and a clean DP-16-QAM start on the same
  channel held lock on 5 of 8 seeds in the floating-point model, none of
  them without bit errors after lock. At seven and eight groups the frame
  locks inside the CMA time at an output SNR of 12 to 16 dB, so such a
  context has bit errors after lock until the decision-directed loop pulls
  in, and the frequency estimate before frame lock still carries the
  pilot pairs' bias (50 to 400 MHz during CMA on this channel). The figure
  of 28,096 symbols given before came from an estimator rule that was not
  kept.
- `make accuracy-model` meets its bound with little margin: the bit-exact
  BER is 9.6% above the floating-point one (bound 10%), where the previous
  version was 0.2% below. The floating-point BER fell from 2.04e-2 to
  1.84e-2 with the pilot-masked statistic.
- `slips_formats` passes with little margin for DP-16-QAM. Dropping two or
  three quarters of the DP-16-QAM average at the first pilot-masked block
  gave it one bit error before the first step.
- `adapt_resume` shows CMA first after adaptation is set, and no bit error
  through CMA and the hand-over, but its context already locks on the
  starting taps before that, because the testbench's channel leaves the
  unadapted taps good enough for DP-QPSK decisions. No top-level test
  acquires from an unlocked state after a pause of the adaptation.
- A context that had formed `cma_periods` updates before its adaptation was
  paused resumes in its own mode on the taps it has (review case T27). A
  soft reset acquires again.
- No test runs one context past 2^16 blocks, where the running frame
  position and `(n*P) mod N` part (review case T21). The model self-test
  and the store's unit bench check the running count.
- The 4-bit LLR code is not measured against the accuracy bound.
- DP-8-QAM's frequency range is an eighth of a turn per symbol, because its
  estimate takes the fourth power of the inner pairs. The inner-pair bound
  assumes the FFE output level of the recommended `sym_level` of 128.
- When the first blocks of a DP-BPSK generation carry another format, CMA
  can settle on a constant-modulus mixture of the two streams, which the
  decision-directed loop separates slowly (both models). `format_reconfig`
  therefore starts each new format at its restart block.
- A data symbol just before the first pilot that hits seven times in a row
  can send frame verification to the wrong pair, which costs one more hunt
  (probability 4^-7 in the half-turn formats).
- The phase search builds its symbol delay from flops (about 27,000
  registers), because one delay line across the block put unbuffered address
  nets on all 34 RAM macros.
- Layout covers the min build only. No piece is timed in the engine's
  context, so paths between units are timed only against the 40% port
  budgets.
- At the fast corner, the platform's fast library has timing groups from A
  to Y of the XOR2 and XNOR2 cells (x1 and x2) that the slow library, to
  which the layout is linked, lacks. The timer drops them, so the fast
  corner's hold figures do not cover those groups.
- The register file macros have a single library, so the fast corner times
  them with the same figures as the slow corner.
- `make pnr` fails a piece rather than waiting when less than 8 GB of memory
  is free, so on a loaded machine pieces must be run again by name.
- The egress order proof's harness decides arrival drops from the
  generation it keeps, as the RTL does. The rule of the specification (a
  block issued before an applied soft reset of its context is dropped) is
  checked only by the simulation checker, in every top-level test.
- The pilot unit's forwarding of the lock state between back-to-back blocks
  of one context has no proof of its own. The unit bench and the top-level
  tests run one context back to back.
- No shipped build leaves a TDEST value unused, so the bad-TDEST path is
  tested on a six-context build list of the testbench only.
