Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had no
part in it and who worked concrete cases through it. A second reading of the
plan and the requirements found five more cases. The changes that built every format and
pipelined the units for 425 MHz got the same kind of reading, which found
case V1. Two later changes of the plan were read the same way before their
RTL landed: the update delay of ``R = 3`` rounds with eight pending updates,
which the longer pipeline of the 425 MHz units needs, and the egress choice
from ready bits registered one cycle before. That reading found cases T1 to
T6. The carry-save FFE, the ring radii formed ahead of the adaptation, the
DP-16-QAM ring statistic of the frequency estimator and the split of the unit
tops into modules were read the same way before they landed, which found
cases T7 to T13. The half step and 16-bit CMA error of the adaptation,
with an estimate held until acquisition, were read the same way (T14 to
T20). The held estimate was dropped when the floating-point trace put the
DP-16-QAM estimate's error in the pilot pairs, and the pilot-masked
statistic that replaced it got a reading of its own (T21 to T26). The mode
decided once per update period, with a period count that runs only with
``adapt_en`` set, was read before its RTL landed (T27 to T33, and the fixes
of T17 and T18). Each finding below gives the
failing case, its severity, what was changed, the test or run that now
covers it and the state of that test or run in the last ``.ci/run`` or long
run. "Not yet covered" means no test in ``make test`` exercises the case
yet, and the known-issues list in the README carries it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 21 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - R1
     - Taps written by block n+D in cycle t while block n+D+2 of the same
       context already read them, and an A/B alternation in which A's
       accumulator read sees only B's write. Old taps or lost gradients.
     - high
     - Every per-context recurrence closes in one stage. Taps, tails, loop
       states, accumulators and the hunt table are flops read and written in
       that stage. The pending updates sit in a RAM read ahead of use, and an
       update is never due within four cycles of its write.
     - ``ctx_store`` unit bench (every read-to-write distance, A/B and
       A-gap-B-A, one context back to back); top-level ``share_32``
     - passes
   * - R2
     - A 4-slot context beside a 28-slot one. The small context's toggling
       ready takes half the round-robin grants and the large one drops blocks
       with its own ready always high.
     - high
     - Egress cycles are owned by the context that owned the issue slot
       ``L`` cycles earlier. Only unused cycles go round-robin. Ready is a
       level that never depends on TVALID. The beat is chosen on the ready
       bits of the cycle before, so a context keeps this guarantee when its
       ready bit is high in its own cycles and in the cycle before each.
     - ``share_4_28`` (the 28-slot context never drops while the 4-slot
       context's ready toggles at every period from 1 to 8),
       ``multi_context_isolation``; formal proof of the owned egress cycles
     - passes
   * - R3
     - A calendar rebuild on one context's commit moves other contexts'
       slots and their FIFOs overflow.
     - high
     - Eight groups of four evenly spaced slots. A commit only releases its
       own groups and takes free ones. The arrival contract is specified.
     - ``share_change_isolation`` (no ingress drop, others bit-identical, at
       four arrival phases); formal proof that a commit never moves another
       context's groups
     - passes
   * - R4
     - A format change at a round boundary while older blocks are in flight.
       Those blocks see fresh state and updates from them land on fresh
       taps.
     - high
     - A generation and restart flag in the descriptor. Each stage replaces
       its state for the restart block only, pending updates carry their
       generation and older ones are discarded, and a soft reset drops older
       blocks at egress.
     - ``ctx_store`` unit bench (restart in flight); top-level
       ``restart_commit`` and ``soft_reset_mid_traffic``
     - passes
   * - R5
     - One update delay for every share leaves a 4-slot context with no
       phase margin at 100 kHz polarization tracking.
     - high
     - ``D = 12*groups`` blocks, so every share sees 96 cycles of delay, and
       ``U`` at least ``D/PENDING``.
     - ``share_4``, ``share_16``, ``share_32`` (bit-exact loop timing),
       ``reacquire_budget``, ``update_delay_corner``; ``make channel-ranges``
       runs 100 kHz SOP rotation on 4 and 32 slots in the bit-exact and
       floating-point models (DP-16-QAM at 100 kHz fails, see the README)
     - passes, except DP-16-QAM at 100 kHz SOP in ``make channel-ranges`` (32 slots with 50 ps DGD, and with the frequency estimate on also 4 slots and 32 slots with 10 ps), a known issue
   * - R6
     - CMA leaves an arbitrary phase between the outputs, and one common
       phase search leaves 16-QAM decisions 22.5 degrees off.
     - high
     - Phase search, unwrap, slip correction and the decision-directed error
       are per polarization.
     - ``make accuracy-model`` (DP-16-QAM, 50 ps DGD, bit-exact model
       within the bounds of the floating-point model), ``formats_shares``,
       ``slips_formats``
     - passes
   * - R7
     - A one-position pilot hunt takes more than 2^16 symbols below 1%
       pilot overhead.
     - high
     - Parallel hunt over every frame position, one table entry per
       position.
     - ``pilot_40``, ``pilot_90``, ``pilot_100``, ``pilot_256`` (lock time
       printed), ``reacquire_budget``
     - passes
   * - R8
     - An LLR code with a zero level misses the 10% BER bound at 4 and 5
       bits.
     - medium
     - Codes without a zero level, so the sign is always the hard decision.
     - ``llr_4bit``, ``llr_5bit`` (bit-exact); ``make accuracy-model``
       measures the BER bound with the 5-bit code, the 4-bit code is not
       measured against it
     - passes; the 4-bit code against the bound is a known issue
   * - R9
     - The cell estimate was far too low, and the FFE alone passes 40,000
       cells at every tested size.
     - medium
     - Size restated as 2 to 3 million cells. The FFE is built from lane
       modules, so layout can take one lane.
     - ``make synth`` of the default build (2,472,803 cells); layout not
       yet run
     - ``make synth`` and ``make pnr`` run, figures and misses in the README
   * - S1
     - The channel turns the polarization by 90 degrees (``rx_x = tx_y``,
       ``rx_y = -tx_x``). CMA leaves the taps alone and the X fields carry
       Y's bits with no error raised.
     - high
     - The two polarizations send different pilot pairs (``C, C`` and
       ``C, -C``). Frame verification finds which output carries which
       stream, and the streams are exchanged before slip correction and
       demapping.
     - ``pol_swap``
     - passes
   * - S2
     - DP-BPSK on an elliptical polarization state
       (``x = (a + jb)/sqrt(2)``, ``y = (ja + b)/sqrt(2)``) has constant
       modulus on both outputs, so CMA never separates the streams. A mixed
       output has no second-power tone, so the frequency estimate of each
       output wanders.
     - high
     - The orthogonality constraint stays on in every mode for DP-BPSK.
       The DP-BPSK frequency statistic squares the sum of both outputs'
       ``v``, which the mix does not change.
     - ``bpsk_elliptical`` (the streams separate and the bits after lock
       are error-free, bit-exact against the model); ``py_float_model``
       with the estimate on
     - passes
   * - S3
     - A context commits to zero groups while its sink is stalled. It then
       owns no egress cycle and its queued blocks never leave.
     - high
     - A context going to zero groups drains. Its groups, and the egress
       cycles they own, stay reserved until its pipeline and queue are
       empty. A soft reset discards the blocks.
     - ``drain_disabled``
     - passes
   * - S4
     - A restart leaves the previous generation's hunt scores in the table,
       and an old score can win the new hunt.
     - high
     - The hunt counts the lanes processed since it began. A position not
       yet visited in the current hunt is treated as new, for restarts and
       for lock loss alike.
     - ``relock_new_offset`` (relock after a restart and after a lock loss,
       each with the pilot moved)
     - passes
   * - S5
     - With two interleaved score banks, a period that is not a multiple of
       the row length makes one block touch two rows of the same bank.
     - medium
     - The hunt table is indexed by symbol time modulo 256. A block writes
       one aligned row and reads two adjacent rows, so no period from 40 to
       256 makes two accesses meet in one row.
     - ``pilot_40``, ``pilot_90``, ``pilot_100``, ``pilot_256``
     - passes
   * - V1
     - A commit lowers ``foe_alpha`` from 9 to 1 on a DP-QPSK context whose
       average has settled at 16,777,216. The next mean is 4,210,688, past the
       23-bit CORDIC input, so the angle comes out as a half turn and the
       block is derotated by 45 degrees per symbol too far.
     - medium
     - A change of ``foe_alpha`` is a restarting change, so the average
       starts from zero with its new fraction bits. An assertion in the
       frequency estimator checks that the mean fits the CORDIC.
     - ``foe_alpha_commit`` (9 to 1 on a settled DP-QPSK context beside
       seven others); the assertion runs in every test
     - passes
   * - T1
     - One context holds all 32 slots with its sink always ready. A block is
       written to its queue in cycle ``w`` and ``w+1`` is its owned cycle,
       but the queue RAM has a registered read. Without a copy of the head
       outside the RAM the owner misses cycles that it never gets back, and
       its queue overflows.
     - high
     - Each context's head block sits in a register, loaded straight from
       the demapper's write when the queue is empty. The checker asserts
       that an owner with a block, ready in its cycle and the one before,
       presents it.
     - ``egress_full_calendar_1``, ``egress_full_calendar_8`` (no overflow);
       ``egress_owned_transfer_a`` in every top-level test
     - passes
   * - T2
     - A soft reset is decided in the cycle in which the context's head is
       presented with its ready bit high. The beat is delivered and also
       counted as a reset drop, and the next block is skipped uncounted.
     - medium
     - A block is dropped at egress exactly when it was issued before a soft
       reset of its context that has since been applied, judged from
       registered state, so a presented beat is either sent or dropped.
     - ``egress_soft_reset_presented`` (every offset from -8 to +8 cycles),
       ``soft_reset_mid_traffic``; ``egress:proof``
     - passes
   * - T3
     - A commit from 8 groups to 1 leaves updates with targets far ahead at
       the head of the pending ring, and a context without groups keeps its
       entries while its generation wraps through 16 values.
     - medium
     - None needed. Updates of a generation other than the context's current
       one are dropped on arrival, and the restart block of every
       generation flushes what is left before any target of the new
       generation is due.
     - ``ctx_store:proof`` (k-induction, with restarts), ``unit_ctx_store``,
       ``generation_wrap``
     - passes
   * - T4
     - With ``D = 96`` blocks at 32 slots the largest stable CMA step is
       smaller, and the re-acquisition budget of ``2^16`` symbols was not
       shown to hold.
     - medium
     - The recommended steps and update periods were worked again in both
       models at ``D = 12*groups``.
     - ``reacquire_budget``, ``format_reconfig``, ``update_delay_corner``;
       ``make channel-ranges`` (DP-16-QAM at 32 slots is a known issue)
     - passes, except DP-16-QAM at 100 kHz SOP in ``make channel-ranges`` (32 slots with 50 ps DGD, and with the frequency estimate on also 4 slots and 32 slots with 10 ps), a known issue
   * - T5
     - A presented beat whose ready bit falls after the selection does not
       transfer. If no other context qualifies in the next cycle, TVALID
       falls without a transfer, which a standard AXI4-Stream checker flags.
     - low
     - The specification states this departure next to the one for TDEST
       and TDATA. The testbench has no AXI4-Stream hold check.
     - ``egress_valid_fall``
     - passes
   * - T6
     - The rule that no output depends on an input in the same cycle also
       applies to APB. PRDATA and PSLVERR were gated by PSEL and PENABLE.
     - low
     - PRDATA and PSLVERR come from flops loaded in the setup phase, which
       add no wait state.
     - ``apb_unmapped``, ``first_cycle_after_reset``, ``status_sticky``,
       ``format_registers``
     - passes
   * - T7
     - A commit that doubles ``sym_level`` of a converged DP-16-QAM context
       starts no generation, so the context stays in decision-directed or
       radius-directed mode. Every symbol falls on the inner decision level,
       and the gain settles near 0.8 of the new level, with about a quarter
       of the bits wrong.
     - high
     - A change of ``sym_level`` is a restarting change, so the context
       acquires again from CMA.
     - ``sym_level_commit`` (the level doubled and restored, each relock
       within 2^16 symbols with no bit error after it, a second context
       checked against the model)
     - passes
   * - T8
     - Ring radii held per context and updated at the commit would be used
       by the blocks of the old configuration still in the pipeline (up to
       59 blocks of an 8-group context), which form wrong updates.
     - high
     - The radii are formed from the block's own descriptor at the FFE
       input (``pf_adapt_radii``) and travel with the block's lanes in the
       adaptation's delay line. A simulation check compares them with the
       descriptor on every block.
     - ``unit_adapt`` (``sym_level`` changes without a restart on about one
       block in 16, bit-exact), ``settings_sweep``, ``format_reconfig``,
       ``sym_level_commit``
     - passes
   * - T9
     - A context idle with pending updates while its generation wraps could
       meet a stale head entry whose generation matches again.
     - high as stated
     - None needed. The first block after any new generation is a restart
       block, which flushes the whole ring, and updates of another
       generation are dropped on arrival (as in T3).
     - ``ctx_store:proof``, ``unit_ctx_store``, ``generation_wrap``
     - passes
   * - T10
     - A calendar that moved a context's groups when another context
       commits would shorten the distance from block n to block n+D below
       96 cycles.
     - medium as stated
     - None needed. A context's groups change only at its own commit or
       drain, and a change of ``groups`` restarts it, so within a generation
       its slots are fixed and block n+D is issued exactly ``32*R`` cycles
       after block n.
     - ``sched:proof`` (``groups_own_commit``, ``groups_kept``),
       ``share_change_isolation``, ``share_4_28``
     - passes
   * - T11
     - Soft resets acting at once, every other cycle, would put more than
       three generations between a block's issue and its arrival at egress.
     - medium as stated
     - None needed. A soft reset is applied at a round start, like a
       commit, and a commit and a soft reset in one round are one
       generation.
     - ``props_formats_soft_reset``, ``generation_wrap``,
       ``egress_soft_reset_presented``
     - passes
   * - T12
     - A path from logic behind one piece's last register into logic ahead
       of the next piece's first register can take 60% of the period on
       each side, and no layout of single pieces times the join.
     - low
     - Paths between pieces and units are timed in synthesis of the whole
       engine (``make synth``, ``make gate-synth``), not after layout.
     - ``make synth``, ``make gate-synth``; listed in the README's known
       issues
     - not covered after layout
   * - T13
     - Rounding the shift of the frequency average could leave a dead zone
       in which a small constant statistic never moves the average.
     - low as stated
     - None needed. The average moves by ``S - rnd(A >>> foe_alpha)`` until
       the two match, so for a constant statistic the mean equals it
       exactly (``S = (200, 20)`` at ``foe_alpha = 6`` settles with the
       mean at 20 in the imaginary part). A left-over of less than half a
       step stays in the average without reaching the mean.
     - ``pf_model_selftest`` (average and mean rounding), ``unit_foe``
       (bit-exact against the model)
     - passes
   * - T14
     - An estimate held until block ``T = (cma_periods + 1)*U - 1 + D``
       compared with the block index ``n``, which wraps at 2^16, returns to
       acquisition every 65,536 blocks, and never leaves it when ``T`` is
       above 65,535 (``cma_periods`` 1,024 at ``U`` = 64).
     - medium
     - None needed. The estimate held until acquisition was dropped before
       its RTL, because the floating-point trace showed that it does not
       remove the DP-16-QAM estimate's error (13 of 16 channel ranges with
       and without it). The error comes from the pilot pairs (T21 to T26).
     - floating-point runs of the channel ranges with the rule, in the
       verification plan's table of adaptation misses
     - not built
   * - T15
     - A commit that raises ``cma_periods`` after block ``T`` leaves the held
       estimate's state undefined.
     - medium
     - None needed, as for T14.
     - as T14
     - not built
   * - T16
     - Whether the held estimate applies to every format or to DP-16-QAM
       only was left to the runs, so the bit-exact model could not be
       written.
     - medium
     - None needed, as for T14.
     - as T14
     - not built
   * - T17
     - A commit that clears ``rde`` or lowers ``cma_periods`` inside an
       update period sums radius or CMA errors and decision-directed errors
       in one gradient, which is then stepped with the step of the mode of
       the block ending the period. With the 16-bit CMA error that one
       update can be up to 16 times larger than before.
     - medium
     - Each update period has one mode, decided at its first block from
       the count and that block's ``cma_periods`` and ``rde``, and every
       block of the period takes it. A commit of either field applies from
       the next period.
     - ``mode_commit`` (both commits land mid-period), ``unit_adapt`` and
       ``unit_adapt_min`` (commits of ``rde`` and ``cma_periods`` inside a
       period), the ``OneModePerPeriod`` assertion
     - passes
   * - T18
     - Setting ``adapt_en`` on a context whose CMA periods have all ended
       while it was clear starts in decision-directed mode from
       unadapted taps, because the CMA count runs whatever ``adapt_en``.
     - medium
     - The count advances only at a block that ends a period with
       ``adapt_en`` set, so it counts updates formed.
     - ``adapt_resume`` (12 periods without adaptation, then CMA first,
       LIVE bit 3 read before and after), ``unit_adapt``, the
       ``CountNeedsAdapt`` assertion
     - passes
   * - T19
     - The hand-over to decision-directed mode counts updates formed, not
       applied, so with ``cma_periods`` at most ``ceil(D/U)`` no CMA update
       has reached the taps when the mode changes.
     - medium
     - None needed. The recommended ``cma_periods`` (64 at eight groups,
       256 at one group) are far above ``ceil(D/U)`` (6 and 3), and the
       specification's recommended settings give them per share.
     - ``make channel-ranges``, ``make channel-ranges-engine``
     - see the README
   * - T20
     - The frequency section still started the average at the restart
       block under the held estimate.
     - low
     - None needed, as for T14.
     - as T14
     - not built
   * - T21
     - The pilot lanes left out of the statistic were located by
       ``cnt = (n*P) mod N``. ``n`` wraps at 2^16, so at ``N`` = 40 from
       block 65,536 on the formula masks data lanes 0 and 1 and keeps the
       pilot pair on lanes 7 to 9.
     - high
     - ``cnt`` is the frame position of the block's first lane, the pilot
       unit's own count of symbols since the restart block modulo ``N``,
       kept as a running count in the context store and carried in the
       descriptor.
     - ``pf_model_selftest`` (the count against an unwrapped index),
       ``unit_ctx_store``
     - passes; no test runs one context past 2^16 blocks
   * - T22
     - "Pilot-masked" could mean a block taking a locked frame state, or
       one with a lane left out. At ``N`` = 256 the two put the DP-16-QAM
       restart of the average at the first pilot-masked block four blocks
       apart.
     - medium
     - A block is pilot-masked when its frame state is locked, whether or
       not a lane is left out. The restart itself was dropped later, when
       it put bit errors into DP-16-QAM after lock (verification plan,
       adaptation misses).
     - ``pf_model_selftest``
     - passes
   * - T23
     - With ``adapt_en`` cleared, updates already formed still apply for up
       to ``D`` blocks and can still change the frame state.
     - low
     - The specification says so.
     - ``pf_model_selftest`` (``adapt_en`` cleared after lock)
     - passes
   * - T24
     - With pilots off, ``(n*P) mod 0`` was undefined.
     - low
     - With ``pilot_period`` 0 no block is pilot-masked, and the count is 0.
     - ``pf_model_selftest``, every top-level test with pilots off
     - passes
   * - T25
     - A period below ``P`` would put two pilot pairs in one block.
     - low
     - None needed. A commit with ``pilot_period`` from 1 to 39 or above
       256 is rejected (context registers in the interface specification).
     - ``apb_unmapped`` (a commit with period 20 rejected, 40 taken)
     - passes
   * - T26
     - The floating-point trial took the frame state of block ``b - D``;
       the adopted rule takes it from the tap updates, with a lag of ``D``
       to ``D + U - 1`` blocks.
     - low
     - The adopted rule was put into both models and the channel ranges
       were run again before the RTL was checked against it.
     - ``make channel-ranges``
     - see the README
   * - T27
     - The first text said that a context whose adaptation was off starts
       in CMA mode when ``adapt_en`` is set. That holds only if fewer than
       ``cma_periods`` updates were formed before the pause: at ``U`` = 16
       and ``cma_periods`` = 8, a context adapting to block 255 and paused
       to block 10,240 resumes in decision-directed mode on old taps.
     - medium
     - The specification says the count holds while ``adapt_en`` is clear,
       that such a context resumes in its own mode on the taps it has, and
       that a soft reset acquires again.
     - ``unit_adapt`` (``adapt_en`` cleared after updates were formed)
     - passes
   * - T28
     - Without "whatever adapt_en", LIVE bit 3 with ``cma_periods`` = 0
       and ``adapt_en`` clear could read either way.
     - low
     - A mode is decided for every period whatever ``adapt_en``, and the
       LIVE row says so again.
     - ``adapt_resume`` (bit 3 read while ``adapt_en`` is clear)
     - passes
   * - T29
     - "Updates formed before that block" read in time would count an
       update of a block still in the pipeline, and read by block index
       would return to CMA after ``n`` wraps at 2^16.
     - low
     - The count is defined as a running count, in issue order, of the
       generation's blocks that ended a period with ``adapt_en`` set,
       cleared by the restart block.
     - ``unit_adapt`` (back-to-back blocks of one context)
     - passes; no test runs past 2^16 blocks (T21)
   * - T30
     - The text named the ``rde`` of the period's first block but not its
       ``cma_periods``, left open a commit whose first block starts a
       period, and did not say that a step field applies at once.
     - low
     - The specification names both fields of the first block, says a
       commit applies from the first period starting at or after its first
       block, and that a step field sets the step of the period it lands in.
     - ``mode_commit``, ``settings_sweep``
     - passes
   * - T31
     - Raising ``cma_periods`` above the count on a converged context
       returns it to CMA mode, as before the change.
     - low
     - The specification says so.
     - ``unit_adapt`` (``cma_periods`` raised in a decision-directed
       period)
     - passes
   * - T32
     - ``cma_hold`` must now commit at or before block 112 to read past CMA
       before block 128, and the expected values of ``settings_sweep`` and
       ``update_delay_corner`` follow the changed model.
     - low
     - ``cma_hold`` and ``update_delay_corner`` were changed with the
       model, and every top-level test compares against the changed model.
     - ``cma_hold``, ``settings_sweep``, ``update_delay_corner``
     - passes
   * - T33
     - The architecture's paragraph kept a separate mode flag beside the
       period's mode and did not say that the restart block clears the count.
     - low
     - The paragraph was rewritten. The RTL keeps one past-CMA flag per
       context, which is both the period's mode and ``dd_mode_o``.
     - ``unit_adapt``
     - passes

Update loop in 8-cycle steps
----------------------------

The update loop that counts its delay in 8-cycle periods, with the
frequency estimate formed beside the loop and carried in the period-end
records, was read the same way before its RTL landed, which found cases L1
to L4. The delay of R5, T4 and T10 is now ``D = 6*groups`` blocks, 48 cycles
on every share. The states below are from ``make test``, ``make formal`` and
``make channel-ranges`` on this version.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 21 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - L1
     - If the pilot unit took its frame state from the record applied at
       block ``n + D``, a slip found at block ``n`` would be corrected only
       ``D`` to ``D + U - 1`` blocks later. On eight groups at ``U`` = 8
       that is 48 to 55 blocks demapped a quarter turn off after a DP-QPSK
       slip.
     - high
     - Only the copy that the estimator's pilot mask reads rides in the
       record. The pilot unit keeps its own frame position, lock state and
       slip rotation as one-stage recurrences, so a slip is corrected from
       the block that detects it.
     - ``slips_formats``, ``slips_groups``
     - passes
   * - L2
     - With ``M`` = 6 the target of block ``n`` can issue at ``t0 + 48``.
       With the estimator's statistic, average and CORDIC still in the
       loop the record would leave ``pf_adapt`` at ``t0 + 71``. Without
       them it leaves at ``t0 + 46``, inside the four cycles that the store
       needed between a write and the target's issue, so on eight groups
       with every slot used the record is missing when its target is
       checked.
     - high
     - The estimator's statistic, average and CORDIC run beside the loop
       (``pf_foe_est``) and reach ``pf_adapt`` at ``AT_RECORD``. The store
       forwards the record pushed in a block's tag-copy cycle into that
       copy, so a record written in its target's issue cycle still applies
       (``UPDATE_DEADLINE`` = 48).
     - ``update_delay_corner`` (every share), ``unit_ctx_store`` (record
       written in its target's issue cycle), ``ctx_store:proof``
     - passes
   * - L3
     - The restart block took the centre-spike taps, zero frequency and a
       frame copy that is not locked for itself only. On a context whose
       estimate had settled, blocks 1 to ``U + D - 2`` of the new
       generation would be derotated by the old generation's frequency and
       masked by its frame, where the specification gives ``F`` = 0 and no
       mask until the first record applies.
     - high
     - The restart block writes its initial taps, applied frequency and
       frame copy back as the context's own, and the blocks after it keep
       them until the first record applies.
     - ``restart_after_freq``, ``format_reconfig``
     - passes
   * - L4
     - The loop length holds only while a context's slots are fixed within
       a generation. A commit without a restart (a step field, for example)
       that rebuilt the context's groups, even to the same count, would move
       its slots, and block ``n + D`` could issue fewer than 48 cycles after
       block ``n``, ahead of its record.
     - high
     - A commit that leaves the share unchanged keeps the context's groups,
       as the calendar rule already said, and a proof and a top-level test
       cover that case directly.
     - ``sched:proof`` (``share_kept``), ``adapt_en_commit_groups``
     - passes

A second reader took the requirements and the changed specification and
architecture text only, after the RTL of the change was written, and worked
cases through the store's handling of older generations, the forwarded
push, ``foe_en`` and the recommended settings. It found F1 to F5. Its clean
cases include the loop length on shares of one, two (groups 0 and 5) and
eight groups, the ring occupancy of ``ceil(D/U)`` records within a
generation, bubbles, restart write-back with a block one cycle behind,
``adapt_en`` commits mid-period, sequence wrap, pilots off and slips on a
pilot.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 21 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - F1
     - If the store dropped older-generation records only at the head, a
       context that issues no block through sixteen generation changes
       would meet its old records with a matching 4-bit generation: on one
       group, records of blocks 95 to 100 (targets 101 to 106) wait while
       sixteen soft resets pass, and the new generation's block 6 finds
       target 101 at the head.
     - high
     - The plan already had the restart block clear the context's whole
       ring, and a record whose generation is not the one last checked is
       dropped on arrival. A record reaches the store at most 47 cycles
       after its source, so the generation cannot wrap in between. The
       architecture now says so.
     - ``ctx_store:proof`` (the ring holds only current-generation
       records), ``generation_wrap``, ``unit_ctx_store`` (restarts with
       records in flight)
     - passes
   * - F2
     - The same head-only flush would leave stale records at the head after
       a commit from five groups (``D`` = 30, ``U`` = 4) to one group with
       ``U`` = 1: seven or eight old records are pushed over 44 cycles and
       the new generation checks only six times before its first record
       is due.
     - high
     - As F1, the restart block flushes the whole ring and later stale
       pushes are dropped on arrival.
     - ``ctx_store:proof``, ``unit_ctx_store`` (a five-group fill case
       with restarts)
     - passes
   * - F3
     - The forwarded push cannot occur in the engine: a record leaves
       ``pf_adapt`` at ``t0 + 46`` and its target issues at ``t0 + 48`` at
       the earliest. The architecture said the store needed four cycles
       without forwarding, where one is enough.
     - low
     - The architecture states the cycles and that the forwarded case is
       reached only in the store's unit testbench and formal harness, kept
       as margin for the adaptation's stages. Its top-level cover point is
       therefore not claimed.
     - ``unit_ctx_store`` (fails unless distance zero is applied),
       ``ctx_store:cover``
     - passes; the engine never reaches distance zero
   * - F4
     - The specification said that ``foe_en`` chooses whether a block is
       derotated, while its formula rotates a block with ``foe_en`` clear
       by the held ``Phi``. A model written from the prose would differ on
       every block after ``foe_en`` is cleared on a context whose ``F`` is
       not zero.
     - low
     - The specification now says that a block with ``foe_en`` clear has a
       zero ramp and is rotated by the held ``Phi``, which does not
       advance.
     - ``foe_track_adapt_off`` (``foe_en`` cleared and set again with
       ``F`` not zero, bit-exact)
     - passes
   * - F5
     - The recommended settings were found with the earlier delay of 12 to
       96 blocks, so the one-group advice and the seven- and eight-group
       DP-16-QAM steps rested on a loop twice as long.
     - low
     - The floating-point model was run again at ``D = 6*groups`` on the
       16 channel ranges and the ``format_reconfig_28`` channel, three
       seeds each, and the specification takes its settings.
     - ``channel-ranges-float``, ``channel-ranges``,
       ``format_reconfig_28``
     - 15 of 16 channel ranges (one BER miss) and ``format_reconfig_28`` known failures, README known issues

A fresh reader took the requirements and the changed specification and
architecture text only, after the RTL of the change was written: fullness
of the ingress FIFO after the same cycle's issue, the arrival contract
across a share change, the flush-cycle beat, an APB access held across the
reset, ``irq_o`` from a flop, the DP-8-QAM tie rule of the phase search and
the cycles in which the counters and flags take their events. It found G1
to G15, and worked these cases that hold: every layout of one to eight
groups at the contract's limit (the FIFO peaks at four), every single grow
and shrink, a commit to zero with its flush, a restarting commit that does
not flush, a soft reset of a draining context, the drain's end against the
sample point, ``irq_o`` against a write-one-to-clear in the event's cycle,
a global reset with an interrupt pending, the tie rule at a restart and
with noise near its margin, and the pop-through write of the ingress RAM.
We checked the per-cycle contract of G1 with a search of our own: 12,000
random sequences of two to five legal share changes, drains among them,
with beats sent whenever the contract allowed, found no overflow, where
counting each cycle with its own round's share overflowed.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 21 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - G1
     - The contract said that a window spanning the round start of a share
       change counts with the smaller share. After a grow from one to eight
       groups every later window reaching back before the change was held
       to the one-group rate, and with two changes "smaller" had no single
       meaning. Counting each cycle with its own round's share lets groups
       {0, 1}, then {0}, then {0, 5, 6, 7} drop a beat within the contract.
     - high
     - Each cycle counts with the smaller of the slot counts of its round
       and of the round before, or with its own round's after a round
       without groups, and a window of ``K`` slots takes
       ``ceil(K/32) + 1`` beats.
     - ``contract_share_change``, ``contract_share_change_min``
     - passes
   * - G2
     - A soft reset applied to a draining context, with a beat in the
       round-start cycle: the text accepted the beat as the first of the new
       generation, in a FIFO that no slot serves.
     - medium
     - The beat is accepted only when the context holds groups from that
       round start on, and dropped otherwise.
     - ``flush_cycle_beat``, ``flush_cycle_beat_min``
     - passes
   * - G3
     - A beat in the round-start cycle of a commit that gives a context its
       first groups: whether the old or the new share judges it was left
       open.
     - medium
     - The share applied at a round start decides the beats of that cycle.
     - ``ingress_five_groups`` (beats from the first owned slot on)
     - passes
   * - G4
     - A soft reset of a context that owns slot 0 with a full FIFO: whether
       its head is issued in the flush cycle, and whether that bubble
       counts an underrun.
     - medium
     - The flushed context issues nothing in that cycle, and a slot 0 that
       it owns counts an underrun.
     - ``flush_cycle_beat`` (the restart block is the beat of the flush
       cycle); the underrun of that slot is not checked
     - passes
   * - G5
     - "A block issued in slot 31 of the round that applies the reset" named
       a cycle after the reset.
     - medium
     - Slot 31 just before the round start that applies the reset.
     - the reset-drop checker of every top-level test with soft resets
       (``soft_reset_mid_traffic``); no test aims a block at slot 31
     - passes
   * - G6
     - A counter cleared in a cycle in which it takes several events (a
       flush of four beats and a dropped beat) was said to become 1.
     - medium
     - It becomes the increment of that cycle.
     - not yet covered
     - README known issues
   * - G7
     - The cycles in which ``CONTROL``, ``ACT_CFG``, ``LIVE`` and the group
       registers change at a round start are not given, so a read in slot 0
       or in slots 24 to 31 around a commit has no specified value.
     - medium
     - None yet.
     - not yet covered
     - README known issues
   * - G8
     - A write held across the global reset: whether it is performed. With
       every output from a flop, the held flags must not be reset flops.
     - medium
     - A held access completes after the reset with that cycle's read
       data, write or error. The decode and the read and error flags have
       no reset and reload while the access waits.
     - ``apb_read_reset`` (reads and errors; the held write is not
       checked)
     - passes
   * - G9
     - The synchronizer's depth and the slot of the first cycle out of
       reset were not given.
     - medium
     - Two flops, and the first cycle after the synchronized reset is slot
       0.
     - ``apb_read_reset`` (PREADY rises two cycles after ``rst_ni``),
       ``event_cycles`` (calendar from ``ROUND``)
     - passes
   * - G10
     - After an ambiguous DP-8-QAM window that takes the partner, the next
       window's step follows from ``u``, not from the difference of the
       best phases, so a design that unwraps by those differences goes
       wrong.
     - medium
     - The unwrap precomputes its in-block steps for both landings of the
       first sub-block, and the plan says so.
     - ``unit_bps``, ``unit_bps_min``, ``unit_bps_max``,
       ``pf_model_selftest``, ``dp8qam_inner_runs``
     - passes
   * - G11
     - An ambiguous window follows at most an eighth of a turn per
       sub-block, half the range of the first rule, so a residual offset
       above about 1/64 turn per symbol turns such a window to the wrong
       candidate.
     - low
     - None. Listed.
     - not yet covered
     - README known issues
   * - G12
     - The codes of ``CFG0.format`` were given nowhere.
     - medium
     - The register table lists them.
     - ``format_registers``
     - passes
   * - G13
     - A commit to zero groups by a context that is already draining.
     - low
     - It goes on draining.
     - not yet covered
     - README known issues
   * - G14
     - Wording of the ``irq_o`` cycle and of ``LIVE``'s ``D``.
     - low
     - Both reworded.
     - ``irq_registered``, ``irq_reset``
     - passes
   * - G15
     - ``foe_alpha`` is 8 out of reset and 10 in the recommended settings.
     - low
     - The recommended settings name the reset value.
     - none needed
     - document only

Outer-pair twin rule of the phase search
----------------------------------------

The twin rule for DP-8-QAM windows of one outer pair was read by a fresh
reader who took the requirements and the changed section of the
specification only, before its RTL was kept. The reader worked the cases
with a floating-point model of its own, not with the project's models. It
confirmed the twin's offset of ``0.2048*PHASES`` test phases, the values of
``TWIN_NEAR`` and ``TWIN_STEP``, the side of the twin for each pair and that
the step to ``bt`` equals the first rule applied to ``bt``, and found H1 to
H10. H1 changed the rule. We ran the bit-exact model's driver from a
scratch script outside the project on DP-8-QAM at 14, 17 and 20 dB with
100 and 500 kHz linewidth, six seeds each: at PHASES 8 the rule without the
inner-point limit had 4 to 11% more bit errors than the first rule alone,
and with the limit the counts were within 3% of it (above and below), at PHASES 16 and 32
equal to it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 21 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - H1
     - A true move of the carrier in a window of one outer pair with many
       inner points is held or shortened, which raised the bit errors by
       4 to 11% at 14 to 20 dB and PHASES 8.
     - high
     - The rule applies only where at most 6 of the window's 16 decisions
       at ``bh_j`` are inner points.
     - ``pf_model_selftest``, ``py_float_model``, ``unit_bps``,
       ``unit_bps_min``, ``unit_bps_max``
     - passes
   * - H2
     - The guard ``e >= TWIN_STEP`` was in the text but not in the code
       block, which read alone holds ``u`` on every one-pair window.
     - medium
     - The code block carries the guard.
     - ``pf_model_selftest``
     - passes
   * - H3
     - The restart block's first windows, with ``u`` at ``PHASES/2``, take
       the rule about as often as the first rule lands on an image.
     - medium
     - None. The restart block is in acquisition, where either estimate is
       a guess, and the reader saw the effect gone by the third window.
     - not yet covered
     - document only
   * - H4
     - With ``u`` a quarter turn from the carrier, windows of pair A are sent
       to the image and windows of pair B to the carrier.
     - low
     - None. A quarter-turn error of the unwrap is a slip, which the pilots
       correct.
     - ``slips_formats``
     - passes
   * - H5
     - At PHASES 8 an inner point turned by the image's angle can be decided
       as an outer point of the other pair, so the rule is off at the image.
     - low
     - The specification states the limit.
     - not yet covered
     - document only
   * - H6
     - ``s`` named both the pair's side and the search output.
     - low
     - The side is ``g``.
     - none needed
     - document only
   * - H7
     - What is kept per context, and what a format change does to it.
     - low
     - The specification states the kept flags and counts per polarization
       and test phase, cleared by a new generation.
     - ``unit_bps``
     - passes
   * - H8
     - The side of the twin depends on the sense of ``derot``.
     - low
     - The specification states the sense.
     - none needed
     - document only
   * - H9
     - An outer decision with an imaginary part of exactly 0 counts towards
       one pair in one half-turn and the other pair in the other.
     - low
     - The specification states which.
     - none needed
     - document only
   * - H10
     - ``W[t1] = W[t2]`` at PHASES 32 with no inner points takes ``t1``, up
       to 0.55 test phases from the carrier.
     - info
     - None.
     - none needed
     - document only
