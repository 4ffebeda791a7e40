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
  every mode. Every update period ends in a record (the tap update, the
  frequency estimate and the frame state) formed from its last block `n`,
  which applies exactly at block `n + D`. `D` is 6 blocks per group, so the
  loop takes 48 cycles on every share, and a record formed with adaptation
  off carries a zero tap update. Each step is `2^-mu` or
  `1.5 * 2^-mu`, and the CMA and radius-directed error is 16 bits wide.
  The mode is decided once per update period, and the CMA time counts only
  the updates formed while adaptation is on.
- Feed-forward frequency estimate, formed beside the tap loop from the FFE
  output and applied through the period-end records, with an average that
  keeps its fraction bits and rounds its shift. DP-BPSK squares the sum of both outputs'
  differential products, so it separates on an elliptical polarization
  state. DP-QPSK takes the fourth power, DP-8-QAM the fourth power of its
  inner pairs only, and DP-16-QAM that of pairs on its inner and outer rings
  only (QPSK partitioning by `|y|^2` against bounds from `sym_level`).
  Once the frame is locked, every format leaves the pilot pairs out of the
  statistic, with the frame state carried to the estimator by the tap
  updates.
- Blind phase search with unwrap per polarization over the format's symmetry
  angle. A DP-8-QAM window whose best test phase has a near-equal partner a
  quarter turn away, as a run of inner points has, steps to the nearer of
  the two. A DP-8-QAM window of one outer pair and few inner points, which
  fits as well 36.87 degrees away, steps to whichever of the two lies nearer
  the current estimate, and never past it.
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
  `dv/*/tests.mk`, and prints `N passed, N failed`. A test listed in
  `KNOWN_FAIL` counts as a known failure only when its log holds the line
  named by `KNOWN_FAIL_MESSAGE_NAME` and no other failure line, and as a
  failure otherwise.
- `make elab` runs the synthesis tool's lint for latches, combinational loops
  and undriven or multiply driven nets.
- Every test model is built with line and branch coverage. `make coverage`
  runs the tests and writes the RTL's figures to `build/coverage/summary.txt`,
  and fails when lines or branches are below 90% or a cover point of the
  test plan is missed.
  The compiler cache is used when ccache is installed.
- `make mutants` and `make formal` run the planted faults of
  `dv/mutants.rst` and the SymbiYosys proofs of `dv/formal`.
- Long runs are not part of `make test` and are run by name: `make accuracy`,
  `make accuracy_qpsk`, `make accuracy-model-nofoe`, `make channel-ranges`
  (both models), `make channel-ranges-float` (the floating-point model
  alone, three seeds) and `make channel-ranges-engine` (the same channels
  through the engine, bit-exact against the model). A BER comparison that
  counts fewer than 400 floating-point errors is run again with more blocks,
  and fails if it still falls short.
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
The accuracy and channel-range rows are of an earlier version and were
not run on this one. Their channels are DP-QPSK and DP-16-QAM, and this
version's changes are DP-8-QAM's phase search, a register copy in the
adaptation filters that leaves their results unchanged, and the ingress
beat numbers. Every other row is of this version.

| result | value | measured by |
|---|---|---|
| accuracy reference point: DP-16-QAM, 6.8 GBd (16 slots), 500 kHz linewidth, 50 ps DGD | Es/N0 14.2 dB, where the floating-point model gives BER 2.02e-2 | `make accuracy-model` |
| BER over 1,110,048 bits after acquisition, floating-point / bit-exact model | 2.021e-2 / 2.014e-2 (-0.4%, bound 10%, 22,436 floating-point errors against the 400 that a comparison needs) | `make accuracy-model` |
| output SNR, floating-point / bit-exact model | 13.22 dB / 13.24 dB (+0.02 dB, bound 0.2 dB) | `make accuracy-model` |
| the engine on the same vectors | every one of 5,500 beats bit-exact against the model, lock at symbol 7,392 as in both models | `make accuracy` |
| the same point with the frequency estimate off | BER 21,261 / 22,141 errors (+4.1%), output SNR 13.29 / 13.18 dB | `make accuracy-model-nofoe` |
| channel ranges: DP-QPSK and DP-16-QAM, 10 and 50 ps DGD, 10 and 100 kHz SOP, 4 and 32 slots, frequency estimate on | 15 of 16 channels pass in both models, every run locking within 65,536 symbols; DP-16-QAM on 32 slots at 50 ps and 10 kHz misses the BER bound at +10.7% (504 against 558 errors after lengthening to 64,000 blocks, known issues). Through the engine, the higher-SNR run of each of the 16 channels locks within 65,536 symbols (608 to 19,168) and is bit-exact against the model on every beat | `make channel-ranges`, `make channel-ranges-engine` |
| frame lock, DP-QPSK, pilot period 40 / 256 | 384 / 2,336 symbols | `make pilot_40 pilot_256` |
| frame lock with the pilot pair at positions N-1 and 0 after a restart | 368 symbols at period 40, 424 at period 47 | `make pilot_pair_wrap` |
| slip correction, 90-degree steps on the second pilot of a frame, a first pilot and a data symbol | every step in all four formats corrected within two pilot periods; no bit error between lock and the first step in any format | `make slips_formats` |
| DP-BPSK on an elliptical polarization state, frequency estimate on | floating-point BER 2.8e-4; the engine locks after 2,408 symbols with no bit error after lock | `make py_float_model bpsk_elliptical` |
| format tests, every format and share, default, min and max builds | no bit error after lock on any context | `make formats_shares formats_shares_min formats_shares_max` |
| reacquisition after format commits mid pilot frame, 4-slot context beside seven others | 2,496 (DP-QPSK to DP-16-QAM), 2,496 (to DP-BPSK) and 2,496 (to DP-8-QAM) symbols, no bit error after relock, the other seven bit-identical to a recorded pass | `make format_reconfig` |
| commit lowering `foe_alpha` from 9 to 1 | relock after 384 symbols | `make foe_alpha_commit` |
| isolation, 8 contexts at 4 slots, one sink stalled 20,000 cycles | the other seven bit-identical to the model, DP-QPSK and mixed formats | `make multi_context_isolation multi_context_isolation_formats` |
| adaptation set on a context after 12 update periods without it, and commits of `cma_periods` and `rde` ten blocks into a period, 8 contexts | CMA first (LIVE bit 3 clear until 8 updates are formed), each commit taking effect at the next period, no relock and no bit error after lock; every beat bit-exact | `make adapt_resume mode_commit` |
| one DP-16-QAM context held in CMA 6 dB low beside seven others, half steps on three | the held context never leaves CMA; each of the seven locks after 384 to 1,888 symbols with no bit error after lock, every context checked, and every beat is bit-exact | `make cma_hold` |
| DP-8-QAM on a clean channel (30 dB), 32 inner points after the pilots of every fifth frame from symbol 9,000, one, three and eight groups | no bit error after acquisition over 17 runs of inner points; every beat bit-exact | `make dp8qam_inner_runs` |
| DP-8-QAM on a clean channel (30 dB, L = 20 ADC units), runs of one outer pair after the pilots of every second frame: 16 symbols with an inner point every fourth (min build, one and three groups), 32 with one every sixteenth (default and max builds, six groups) | no bit error after acquisition; every beat bit-exact | `make dp8qam_pair_runs dp8qam_pair_runs_default dp8qam_pair_runs_max` |
| DP-8-QAM, random data on the same channel, min build, six groups, 64,000 symbols | no bit error after acquisition; every beat bit-exact | `make dp8qam_clean_channel` |
| five beats from the last owned slot of five adjacent groups to the next owned slot, every offset, three builds; bursts at the contract's limit across a grow and a shrink; a beat in the cycle of a flush | every beat within the contract delivered, no drop; the flush-cycle beat kept after a soft reset and dropped by a commit to zero groups | `make ingress_five_groups flush_cycle_beat contract_share_change` |
| APB reads and unmapped accesses whose access phase is held across the global reset; `irq_o` in every cycle | complete after the reset with the reset values and `PSLVERR`; `irq_o` follows `IRQ_PENDING` one cycle later and is low in reset | `make apb_read_reset irq_registered irq_reset` |
| the egress beat of every cycle against the four egress rules, round robin included, three builds: six passes from a global reset, full queues released at once, then random block counts and random ready bits, one soft reset halfway | every beat as predicted (default build: 460 beats, 593 rule-2 cycles, 160 of them with two or more candidates); planted faults m51 and m52 fail it | `make egress_round_robin egress_round_robin_min egress_round_robin_max` |
| cycles in which the counters and flags take their events | every row that the ports can place as specified: drop, flush, bad TDEST, underrun, commit reject, transfer, overflow, reset drop and lock | `make event_cycles event_cycles_ctx6` |
| the tap-update loop on every share, one context back to back at `D` = 6 to 48 | every pass leaves CMA and holds lock, and the shortest periods (1 and 2 blocks) are bit-exact | `make update_delay_corner` |
| records with adaptation off, the estimate still applied at `n + D`; `foe_en` cleared and set again | bit-exact and no bit error after lock; 217 records with a zero tap update applied over the three runs | `make foe_track_adapt_off` |
| format commit and soft reset after the applied frequency left zero; commits of `adapt_en` alone beside free groups | bit-exact from the restart block; the groups never change | `make restart_after_freq adapt_en_commit_groups` |
| slips on one and eight groups at the new `D`, three steps as in `slips_formats` | every step corrected, bit-exact | `make slips_groups` |
| CI on this 8-core machine, clean clone of the commit with the last change of RTL and checks (after it only documents changed), empty HOME, with no other work on the machine | lint, test and elab 576 s, coverage report 1 s, mutants and formal 565 s: 1,142 s for the six targets (19 min 5 s wall), within the aim of half an hour; the disk's free space fell by at most 3.6 GB, and `build/` held 1.1 GB at the end | `.ci/run` |
| synthesis of the whole engine, default build, ASAP7 slow corner | 3,560,470 cells, 538,430 um2, worst setup slack -4 ps (missed, total -30 ps); the eight failing paths run from one copy of the adaptation bank's forward flag to its accumulators, the next from the other copies at +22 ps (known issues) | `make synth` |
| worst setup slack of each unit alone | table below | `make synth-unit UNIT=...` |

Synthesis of each unit alone, default build, ASAP7 slow corner, with buffer
trees on nets of four or more register pins. The constraints put 40% of the
period on every port of the unit, so a path from a unit input is later than
inside the engine. The slack is the timing report's. The rows of
`pf_sched`, `pf_ingress`, `pf_bps` and `pf_adapt` are of this version, whose RTL changed
them. The other units' RTL did not change, and their rows are of earlier
versions (`pf_ffe`'s of the version before those).

| unit | worst setup slack | kind of worst path | cells | area (um2) |
|---|---|---|---|---|
| `pf_sched` | +143 ps | `level_i` to `issue_o`, port to port | 7,984 | 1,224 |
| `pf_regs` | +136 ps | `psel_i` to `req_o`, port to port | 9,251 | 1,487 |
| `pf_ingress` | +93 ps | `pop_ctx_i` to `drop_count_o`, port to port | 8,154 | 4,908 |
| `pf_ctx_store` | +5 ps | merge of the record into the stored taps | 95,215 | 22,625 |
| `pf_ffe` (previous version) | +672 ps | final add of the accumulator (stage 4) | 1,319,657 | 196,678 |
| `pf_foe` | -53 ps (missed) | lane phase register to the Y derotator's phasor register | 149,313 | 21,026 |
| `pf_foe_est` | +111 ps | CORDIC folded operand to its first iteration | 284,807 | 40,169 |
| `pf_bps` | +46 ps | a derotator's path, none of the window, argmin and unwrap in the 20 worst | 1,030,266 | 140,892 |
| `pf_pilot` | +98 ps | forwarded lock state to the stored state | 94,396 | 15,350 |
| `pf_demap` | +417 ps | descriptor line to the scaled metric register | 85,605 | 12,295 |
| `pf_adapt` | +70 ps | gradient sum to the step factor's `3G` register | 432,461 | 72,387 |
| `pf_egress` | +293 ps | read pointer to `m_axis_tuser_o` | 43,865 | 9,083 |

### Layout

The min build synthesizes to about 847,000 cells (`make gate-synth`), and
the default build to about 3,560,000 (`make synth`). The flow's run time and memory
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
- `pf_rotate` with its default parameters, the X derotator of the
  frequency estimate (eight instances), which is also the phase search's
  derotator with phasor offset 0. `pf_bps_rotate_1` to `pf_bps_rotate_7` are
  `pf_rotate` with `OFFSET=1` to `7`, the phase search's other derotators
  (two of each); `pf_bps_rotate_1` is also the Y derotator of the frequency
  estimate (eight instances).
- `pf_cordic`, the frequency estimator's angle.
- The estimate beside the loop (`pf_foe_est`): `pf_foe_input` (input
  registers and last symbols), `pf_foe_rings` (the DP-16-QAM ring flags of
  a block), `pf_foe_mask` (the lanes left out of the statistic once the
  frame copy is locked), `pf_foe_lane` (the statistic terms of one symbol,
  eight in the estimator), `pf_foe_average` (block statistic, average, mean
  and the DP-8-QAM warm-up flag) and `pf_foe_desc_line`, its descriptor
  line over `LAT_FOE_EST` stages. In the loop (`pf_foe`): `pf_foe_ramp`
  (phase ramp from the applied frequency and the accumulator), the
  derotators above and a descriptor line of `pf_desc_line` with `DEPTH=6`,
  the same piece as the FFE's. `pf_foe`'s two symbol registers and
  `pf_foe_est`'s format shift and output register are not laid out.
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
  one filter (two in the adaptation), `pf_adapt_grad_inverted`, the same
  with its window register held complemented (the other two), `pf_adapt_bank`, the gradient bank,
  and `pf_adapt_step`, the step-size rounding, saturation and orthogonality
  constraint. `pf_adapt` holds no logic of its own, only these instances
  and simulation checks, so with these pieces the whole adaptation is laid
  out.
- `pf_bps_delay`, the phase search's input register and its two delay
  lines (192 bits, lag 9, in flops).
- `pf_reset_sync`, the engine's reset synchronizer. Outside it, `pf_engine`
  only connects the units.

`pf_bps` only connects its modules and holds no logic of its own, and
`pf_bps_decide` has no clock and is laid out inside `pf_bps_feed`, so the
whole phase search is laid out in these pieces. `pf_bps_feed`,
`pf_bps_desc_line` and `pf_ffe_desc_line` have more ports than the edge of
the die holds with a pin on every second track, so their pins take every
track.

Each piece is synthesized alone with the engine's SDC, so its ports carry
40% of the period on input and output for setup, as in synthesis. For hold,
every output must keep its data 60 ps after the clock edge and every input
assumes exactly that of its sender, so the hold checks of two pieces
compose. The reset release is timed from the clock tree on, once the reset
net is buffered. Slack is taken with extracted parasitics after routing.
Every routed netlist is proved equal to its RTL by `make equiv-PIECE`.

Hold timing therefore covers every path inside each piece at both corners,
register files and the reset release included, and every path between two
pieces through the 60 ps budget. It does not cover skew between the clock
pins of two pieces, which comes out of the sender's output margin and the
receiver's input margin (the smallest are 3 ps at the output of
`pf_reset_sync` at BC and 13 ps at the input of `pf_bps_argmin` at WC), the
drive and load of the ports, which the SDC does not set, or the logic that
is not laid out (`pf_foe`'s two symbol registers, `pf_foe_est`'s format
shift and output register, and the top's wiring).

| piece | cells | area (um2) | utilization | setup WC / BC (ps) | hold WC / BC (ps) | DRC | unrouted |
|---|---|---|---|---|---|---|---|
| `pf_sched` | 3,404 | 445 | 55% | 290 / 386 | 22 / 31 | 0 | 0 |
| `pf_regs` | 3,320 | 468 | 54% | 164 / 325 | 35 / 38 | 0 | 0 |
| `pf_ingress` | 21,700 | 3,002 | 51% | 99 / 295 | 40 / 27 | 0 | 0 |
| `pf_ctx_store` | 47,581 | 9,118 | 58% | 589 / 1,185 | 47 / 8 | 0 | 0 |
| `pf_demap` | 27,370 | 3,688 | 51% | 808 / 1,252 | 44 / 21 | 0 | 0 |
| `pf_egress` | 16,467 | 2,306 | 51% | 504 / 956 | 36 / 22 | 0 | 0 |
| `pf_pilot` | 33,062 | 4,803 | 52% | 732 / 1,105 | 45 / 17 | 0 | 0 |
| `pf_ffe_input` | 15,116 | 1,703 | 53% | 1,157 / 1,272 | 31 / 24 | 0 | 0 |
| `pf_ffe_lane` | 27,879 | 3,980 | 48% | 573 / 1,015 | 56 / 26 | 0 | 0 |
| `pf_ffe_desc_line` | 3,554 | 451 | 63% | 417 / 446 | 24 / 22 | 0 | 0 |
| `pf_bps_dist` | 48,121 | 6,441 | 49% | 437 / 970 | 50 / 21 | 0 | 0 |
| `pf_bps_argmin` | 1,473 | 205 | 54% | 1,029 / 1,310 | 13 / 30 | 0 | 0 |
| `pf_rotate` | 2,737 | 353 | 49% | 538 / 994 | 21 / 29 | 0 | 0 |
| `pf_cordic` | 3,232 | 517 | 48% | 878 / 1,245 | 39 / 22 | 0 | 0 |
| `pf_adapt_cma` | 2,403 | 347 | 49% | 405 / 936 | 23 / 25 | 0 | 0 |
| `pf_rotate_forward` | 3,081 | 403 | 49% | 542 / 995 | 32 / 31 | 0 | 0 |
| `pf_bps_delay` | 27,506 | 3,891 | 51% | 1,070 / 1,248 | 50 / 35 | 0 | 0 |
| `pf_bps_desc_line` | 8,536 | 1,138 | 60% | 415 / 445 | 35 / 19 | 0 | 0 |
| `pf_bps_window` | 4,450 | 630 | 53% | 553 / 987 | 18 / 28 | 0 | 0 |
| `pf_bps_unwrap` | 513 | 73 | 51% | 730 / 1,086 | 23 / 24 | 0 | 0 |
| `pf_bps_theta` | 2,764 | 440 | 51% | 900 / 1,170 | 32 / 22 | 0 | 0 |
| `pf_bps_feed` | 4,747 | 541 | 68% | 754 / 1,096 | 26 / 33 | 0 | 0 |
| `pf_bps_rotate_1` | 2,944 | 378 | 49% | 527 / 984 | 53 / 30 | 0 | 0 |
| `pf_bps_rotate_2` | 2,940 | 378 | 49% | 511 / 978 | 52 / 30 | 0 | 0 |
| `pf_bps_rotate_3` | 2,973 | 383 | 49% | 524 / 990 | 48 / 30 | 0 | 0 |
| `pf_bps_rotate_4` | 2,910 | 376 | 49% | 485 / 974 | 47 / 32 | 0 | 0 |
| `pf_bps_rotate_5` | 2,949 | 382 | 49% | 538 / 992 | 44 / 32 | 0 | 0 |
| `pf_bps_rotate_6` | 2,944 | 382 | 49% | 493 / 971 | 47 / 30 | 0 | 0 |
| `pf_bps_rotate_7` | 2,961 | 382 | 49% | 526 / 985 | 47 / 32 | 0 | 0 |
| `pf_adapt_delay` | 9,746 | 5,026 | 35% | 987 / 1,066 | 41 / 22 | 0 | 0 |
| `pf_adapt_dd` | 25,949 | 3,405 | 49% | 589 / 1,041 | 47 / 20 | 0 | 0 |
| `pf_adapt_grad` | 45,123 | 6,250 | 51% | 94 / 759 | 44 / 35 | 0 | 0 |
| `pf_adapt_grad_inverted` | 46,622 | 6,338 | 51% | 93 / 755 | 46 / 34 | 0 | 0 |
| `pf_adapt_bank` | 43,725 | 5,823 | 60% | 270 / 1,030 | 47 / 30 | 0 | 0 |
| `pf_adapt_step` | 71,835 | 8,349 | 46% | 129 / 812 | 56 / 27 | 0 | 0 |
| `pf_adapt_radii` | 855 | 127 | 51% | 1,179 / 1,303 | 18 / 25 | 0 | 0 |
| `pf_adapt_ctrl` | 2,888 | 441 | 53% | 917 / 1,179 | 23 / 21 | 0 | 0 |
| `pf_foe_input` | 5,948 | 729 | 65% | 727 / 1,084 | 21 / 28 | 0 | 0 |
| `pf_foe_rings` | 9,500 | 1,310 | 49% | 313 / 888 | 31 / 20 | 0 | 0 |
| `pf_foe_mask` | 201 | 28 | 56% | 760 / 1,102 | 37 / 12 | 0 | 0 |
| `pf_foe_lane` | 8,003 | 1,071 | 48% | 414 / 934 | 44 / 33 | 0 | 0 |
| `pf_foe_average` | 3,389 | 478 | 51% | 256 / 858 | 53 / 26 | 0 | 0 |
| `pf_foe_ramp` | 1,923 | 293 | 51% | 592 / 1,014 | 40 / 24 | 0 | 0 |
| `pf_foe_desc_line` | 558 | 84 | 59% | 1,198 / 1,310 | 21 / 26 | 0 | 0 |
| `pf_reset_sync` | 10 | 3 | 5% | 1,266 / 1,345 | 32 / 3 | 0 | 0 |

Every row is from `make pnr-PIECE` and `make equiv-PIECE`, read by
`make pnr-report`, and every routed netlist was proved equal to its RTL.
The rows of the eight pieces whose modules changed in this version
(`pf_sched`, `pf_ingress`, `pf_bps_dist`, `pf_bps_window`, `pf_bps_argmin`,
`pf_bps_unwrap`, `pf_adapt_grad` and `pf_adapt_grad_inverted`) are of this
version. The other 37 were not laid out again. Their modules did not
change, and the package only gained the phase search's twin constants and
pair type, which none of them uses. `pf_ffe_input` has about 4,000 ports on 1,000 um2
of cells, so it is floorplanned at 30% utilization with a pin on every track
(`syn/config.mk`). The clock reaches the registers and register files of
`pf_adapt_step` and `pf_adapt_delay` well over the hold budget after the
edge, so nearly every input needs a chain of hold buffers. They are
floorplanned at 30% and repair hold a second time after the clock tree,
without the flow's cap on hold buffers, up to 45% utilization
(`syn/pf_hold_repair.tcl`). `pf_foe_desc_line` holds the estimate's 26-stage
descriptor line, and its ports are only the fields of the stages that the
estimate reads. `pf_reset_sync` takes a fixed die of 12 by 12 um, because
its two flops are far smaller than the pitch of the power grid.

The cells are those of the routed design without fill and tap cells, so
they include the buffers of the clock tree and of timing repair.
`pf_ctx_store` also holds 28 register file macros.

`make pnr` also prints each piece's synthesized size. The largest are
42,344 (`pf_bps_dist`), 39,265 (`pf_adapt_step`) and 37,331
(`pf_adapt_grad_inverted`). In the last run of all 45 pieces, on an
earlier version, no step of the flow took more than 61 s or 0.94 GB. With
synthesis and the equivalence proof, a piece took 34 s to 7.4 minutes on two
cores of the router (`PF_PNR_CORES=2`), and the 45 pieces took 105 minutes
together, two at a time in about 57 minutes, on an 8-core machine that was
running simulations and syntheses beside them. The eight pieces of this
version took about 12 minutes, one after another on two cores each.

| result | value | measured by |
|---|---|---|
| synthesis of the min build, ASAP7 slow corner | 846,773 cells, 132,316 um2, worst setup slack +24 ps (met), from the adaptation bank's forward flag to its accumulators | `make gate-synth` |
| `share_4` on the synthesized min build, against the model | pass, 600 beats checked | `make gate-test` |
| control outputs from an unknown start, synthesized min build | known in all 65 checks, in reset and over 64 cycles after it | `make reset-check` |
| routed netlists proved equal to the RTL | all 45 pieces, the eight whose modules changed on this version and the other 37 on earlier ones | `make equiv-PIECE` after each `make pnr-PIECE` |

## Release status

We do not call this block released. The checks below were run on this
version unless the row says otherwise. The known issues that follow keep it
from release: the whole engine misses 425 MHz in synthesis by 4 ps,
`pf_foe` alone misses 425 MHz, one DP-16-QAM channel of the channel ranges
misses its BER bound, and `format_reconfig_28` keeps bit errors after its
relock.

| check | state | target |
|---|---|---|
| lint, Verilator `-Wall` and slang, three builds and the macro build | passes | `make lint` |
| unit and top-level tests | 118 passed, 0 failed; `format_reconfig_28` fails on its named failure (known issues) | `make test` |
| synthesis lint (latches, loops, undriven and multiply driven nets) | passes | `make elab` |
| line, branch and cover-point coverage, 108 of 109 tests (without the known failure) | 96.7% / 94.9% / 100% (212 of 212 bins), targets of 90%, 90% and every cover point met | `make coverage` |
| formal proofs, min build | 4 of 4 proofs (three by k-induction, one by PDR) and 4 of 4 cover runs passed | `make formal` |
| planted faults, 33 rows | 32 killed, 1 waived as equivalent (m40), none survived | `make mutants` |
| whole-engine synthesis at 425 MHz, default build | missed: -4 ps (total -30 ps), 3,560,470 cells, 538,430 um2 | `make synth` |
| each unit alone at 425 MHz, default build | `pf_sched`, `pf_ingress`, `pf_bps` and `pf_adapt` run on this version met; of the rows of earlier versions, whose RTL did not change, `pf_foe` missed (-53 ps) | `make synth-unit UNIT=...` |
| whole-engine synthesis at 425 MHz, min build | met: +24 ps, 846,773 cells, 132,316 um2 | `make gate-synth` |
| layout of the min build's pieces, WC and BC, setup and hold with the composed hold budget | all 45 pieces met, with no DRC and nothing unrouted; the eight whose modules changed laid out on this version, the other 37 on earlier ones | `make pnr-PIECE` |
| routed netlists equal to their RTL | all 45 pieces proved (eight on this version) | `make equiv-PIECE` for each piece |
| gate-level top-level test, synthesized min build | `share_4` passes, 600 beats against the model | `make gate-test` |
| control outputs from an unknown start, synthesized min build | all known, 65 checks | `make reset-check` |
| accuracy against the floating-point model, and the engine on the same vectors | previous version, not run on this one: within both bounds (-0.4% BER, +0.02 dB); the engine bit-exact on all 5,500 beats | `make accuracy` |
| channel ranges | previous version, not run on this one: 15 of 16 in both models; 16 of 16 lock and are bit-exact through the engine | `make channel-ranges`, `make channel-ranges-engine` |
| review findings | every row names its test or run and its state | `doc/design_review.rst` |

## Known issues

- The whole engine misses 425 MHz in synthesis (`make synth`, default
  build) by 4 ps, total -30 ps, over eight paths from the adaptation bank's
  forward flag to its accumulators. The bank keeps a copy of the flag per
  filter, and each copy selects the base of its filter's sums for the
  accumulators of every context. The next paths start at the other copies
  at +22 ps. The previous version missed by 164 ps from the
  adaptation filter's window register, which drove 55 gate pins. Two
  changes of this version took that and the paths that followed it out.
  The filter holds the window once per error part, each copy cleared while
  its own error part is zero, so each drives half the products and no copy
  equals another filter's (a run with only this change gave -40 ps). The
  scheduler's slot counter then led, through the current group's owner,
  the pop and the ingress beat numbers. The scheduler now registers the
  owner and valid bit of the current group from the next slot's entry, and
  the ingress forms the next beat number from the head number and the
  level, with every sum starting at registers. The mend left is more
  copies of the bank's forward flag, per part of each filter's sums, or the
  forward choice folded into the base register.
- `pf_foe` alone misses 425 MHz (`make synth-unit UNIT=pf_foe`): -53 ps
  (total -562 ps), from the derotators' phase register into the phasor
  table lookup and its negation. The first run of the split unit gave
  -121 ps with every worst path in the X polarization's derotators, which
  share each lane's phase with the Y derotators. Storing the Y phasors with
  an offset of one brought it to -53 ps. The same stage meets in the phase
  search's derotators and met in the previous `pf_foe` (+135 ps).
- The synthesis tool's own estimate and its timing report disagree by 100 to
  350 ps on the large units, and small changes of the RTL move a unit's
  slack by 50 to 100 ps. The figures above are from the timing report.
- The pilot unit's register copies (table selects, pilot positions, and
  on this version the forward flag and hunt counts per lane group) and the
  step factor's copies of the half-step flag rely on the synthesis
  attribute that keeps equal registers apart, and a flow that ignores it
  joins them again. On the
  adaptation filters' operand registers the same attribute left each
  register driving its products without a buffer tree (`pf_adapt` alone
  missed by 173 ps), so it is not used there.
- `make channel-ranges`: 15 of 16 channels pass in both models, against a
  target of 16. The compare run of DP-16-QAM on 32 slots at 50 ps and
  10 kHz counted 26 floating-point errors at 4,000 blocks, which cannot
  resolve the 10% bound, so the count rule lengthened it to 64,000 blocks,
  where it missed at +10.7% (504 against 558 errors). A run of 128,000
  blocks on the same seed gave -1.7% and seed 2 at 64,000 blocks +9.6%, so
  the bit-exact model sits at the edge of the bound on that channel. The
  excess is spread over the run and no slip explains it. The channel at 32
  slots, 10 ps and 10 kHz only just reaches the count at the 32-fold cap
  (546 errors at 128,000 blocks). Two attempts were made at the channel
  ranges on this version: the shortened loop itself, which took both
  4-slot DP-16-QAM channels at 100 kHz from failing to passing, and the
  retuned settings of the specification.
- In the floating-point model DP-16-QAM on 4 slots at 100 kHz (10 and
  50 ps) does not lock on seed 2 of three (seed 4 also fails in the tuning
  runs), with any step from `mu_cma` 4 to 6 and `mu_dd` 1 to 3, update
  periods of 1, 2 and 4 blocks and 64 to 512 CMA periods, and also with the
  frequency estimate off. `make channel-ranges` runs seed 1, which passes.
- `format_reconfig_28` stays a known failure (`make format_reconfig_28`).
  With the shortened loop the 28-slot context relocks after its commit to
  DP-16-QAM, but keeps bit errors after the relock, against the test's rule
  of none. Its commit now carries the specification's seven-group
  DP-16-QAM settings (`mu_cma` 7, `mu_dd` 3 with the half bit,
  `cma_periods` 64), and it relocks 20,992 symbols after the change with
  no loss of lock and then has 2,510 bit errors in 475,920 bits. The first
  attempt on this version, with `mu_cma` 8 and `mu_dd` 4 (both with the
  half bit), relocked after 32,064 symbols with 8,934 bit errors after it.
  The floating-point model relocks on three seeds after 17,408 to 23,296
  symbols and leaves 1 to 3 errors in the last 16,864 symbols. Before the
  change the DP-QPSK part has 137 bit errors in 115,816 bits after its lock
  at symbol 2,912, which the test does not check. Every beat is bit-exact
  against the model, and the 4-slot context beside it is bit-identical to
  the recorded pass. The channel (50 ps, 100 kHz SOP rotation, 11.9 GBd) is
  at the edge of what seven groups acquire cleanly.
- `slips_formats` passes with little margin for DP-16-QAM. Dropping two or
  three quarters of the DP-16-QAM average at the first pilot-masked block
  gave it one bit error before the first step.
- DP-8-QAM holds its frequency estimate at zero for the first 64 blocks of
  a generation, so its first nonzero applied frequency comes at block
  64 + D at the earliest. Without the hold, an early estimate of its
  inner-pair statistic (a few units of mean, swinging by some 200 turns per
  symbol) stays applied for a whole update period. In a model experiment
  that also kept the phase search's ties at the current phase, 16 to 43 of
  200 seeds at pilot period 40 had bit errors after an early lock, against
  8 to 10 with the previous loop and 4 to 8 with the hold. The hold alone
  was not swept over seeds.
- The store forwards a record written in its target's issue cycle, but in
  the engine a record leaves the adaptation at `t0 + 46` and its target
  issues at `t0 + 48` at the earliest, so the forwarded case is reached
  only in the store's unit bench and its proof (review case F3).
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
  budgets for setup and the composed 60 ps hold budget. Skew between the
  clock pins of two pieces is not timed, and the smallest hold margins at a
  port are 3 ps (output of `pf_reset_sync`, BC) and 16 ps (input of
  `pf_bps_argmin`, WC).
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
- A full ingress FIFO whose head leaves takes a beat in the same cycle,
  written to the address read in that cycle. The behavioural RAM and the
  register file macro's simulation model both return the old word there,
  but the real macro's read-during-write behaviour is not known, and the
  default build with macros relies on it.
- At PHASES 8 the test phases of DP-8-QAM are 22.5 degrees apart, so the
  carrier can lie 11.25 degrees from the nearest, and an outer point with
  noise against that offset is decided wrong. On a clean channel (L = 20
  ADC units, 30 dB, 10 ps DGD, pilot period 83, six groups) the bit-exact
  model gave such isolated single-bit errors in 5 of 56 seeds of 2^18
  symbols after warm-up, one in each, where the rule before the twin rule
  gave 280 bit errors in bursts in 37 of them. That run used the model's driver from a
  scratch script outside the project, not a make target. PHASES 16 on the
  same channel gave none.
- The twin rule's first windows after a restart, with the estimate at its
  initial value, can step to an image, and with the estimate a quarter turn
  off a window of pair A is sent to its image (review cases H3 and H4).
  Both last a few sub-blocks during acquisition or until the slip that the
  pilots correct, and no test measures them.
- For an ambiguous DP-8-QAM window the unwrap follows at most an eighth of a
  turn per sub-block, half the range of the other windows, so a residual
  frequency offset above about 1/64 turn per symbol turns such a window to
  the wrong candidate (review case G11). No test runs DP-8-QAM runs of inner
  points with such an offset.
- In `dp8qam_inner_runs` the context locks at symbol 752, while still in
  CMA, and has about 2,100 bit errors before decision-directed mode starts,
  where it locked at symbols 1,088 to 2,496 with 1 to 2,020 such errors
  before the tie rule. The test checks from decision-directed mode plus two
  pilot periods on.
- The specification does not give the cycles in which `CONTROL`,
  `ACT_CFG`, `LIVE` and the group registers change around a commit (review
  case G7). No test checks a counter cleared in a cycle with several events
  (G6), a commit to zero groups by a draining context (G13), or an APB
  write held across the global reset (G8).
- `prdata_o` is the read data of the registered decode, selected by the
  registered read flag, so it comes from flops but through a multiplexer,
  not from a flop of its own. It changes only after a clock edge (the port
  checks fail an APB output that changes between edges) and is sampled
  with `pready_o`.
