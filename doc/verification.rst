Verification
============

We check the engine against two models written from the interface
specification without reading the RTL. The bit-exact transaction-level model
(``dv/model``, C++ behind DPI-C) gives the expected LLRs of every block from a
context's input blocks and its configuration per epoch. The floating-point
model (``dv/py/pf_float_model.py``) runs the same algorithms without rounding
and bounds accuracy. Input vectors come from the NumPy channel generator
(``dv/py/pf_channel.py``), which is run at test time into the build folder.

Top-level testbench
-------------------

``dv/tb/pf_tb.sv`` drives the top through a channelizer model that keeps each
context within the arrival contract, a FEC sink model with per-destination
ready patterns, and an APB driver. The scoreboard compares every egress beat
(LLR fields, count, sequence number, epoch, lock and restart bits) with the
bit-exact model, and at the end checks that every expected beat was seen once.
Port assertions check that nothing is accepted while the reset is asserted.
Every test has a cycle watchdog and a fixed seed, runs from a random initial
state with assertions on, and is picked by ``+test=NAME``. All tests of one
build list share one compiled model.

Each test is a task in a file of its own in ``dv/tb/tests/``, which registers
it with ``PF_TB_TEST(NAME, CYCLE_BUDGET, CALL)``. The registration makes the
test an ``initial`` block of its own, so that Verilator writes each test as a
separate C++ function and the test program compiles in parallel over many
files. A new test is a new file with its task and registration, its include
line in ``dv/tb/pf_tb_tests.svh`` and its line in ``dv/tests.mk``. The steps
that several tests share (reset, commits, vectors, lock reports) stay in
``dv/tb/pf_tb_tests.svh`` and ``dv/tb/pf_tb.sv``.

The simulation checkers of the formal properties (``dv/formal/pf_checks.f``)
are bound into every top-level run and into the context store bench.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``share_4``, ``share_16``, ``share_32``
     - one context at 4, 16 and 32 slots, bit-exact across many tap updates;
       at 32 slots its blocks run back to back at the update delay
   * - ``share_4_min``, ``share_4_max``
     - the same at the min and max builds
   * - ``pilots_off``, ``pilot_40``, ``pilot_90``, ``pilot_100``, ``pilot_256``
     - frame lock at every kind of period, lock time printed, pilot lanes
       removed at the right places
   * - ``slips``, ``slips_data_symbol``
     - injected 90-degree steps, each corrected within two pilot periods.
       ``slips`` steps at symbols 3001 and 6000, which are the second and the
       first pilot of their frames, and ``slips_data_symbol`` at 3005, a data
       symbol, and 6000
   * - ``saturation``
     - full-scale input with clipping
   * - ``backpressure_random``, ``backpressure_long``
     - random and long egress stalls on the context
   * - ``global_reset_mid_traffic``, ``first_cycle_after_reset``
     - reset in mid traffic, then a beat and an APB access in the first
       cycle after the synchronized reset ends
   * - ``soft_reset_mid_traffic``, ``restart_commit``
     - soft reset and a restarting commit with the context's slots at several
       positions in the round
   * - ``commit_keep_format_mid_frame``
     - a commit that keeps the format, in mid pilot frame
   * - ``llr_4bit``, ``llr_5bit``
     - both code widths
   * - ``multi_context_isolation``
     - eight contexts at 4 slots, one sink stalled for 20,000 cycles, the
       other seven bit-identical to the model
   * - ``share_4_28``
     - a 4-slot context with a toggling ready beside a 28-slot one that never
       drops
   * - ``share_change_isolation``
     - one context grows and shrinks while the others stay bit-identical
       without ingress drops
   * - ``drain_disabled``
     - a context going to zero groups with blocks queued drains before its
       groups can be taken
   * - ``pol_swap``
     - the channel exchanges the polarizations, frame verification finds it
   * - ``relock_new_offset``
     - a restart never locks on an old hunt score
   * - ``reacquire_budget``
     - relock within 2^16 of the context's symbols after a restarting commit
   * - ``pilot_straddle``
     - the pilot pair straddles two blocks (first pilot in the last lane)
   * - ``pilot_pair_wrap``
     - after a restart from reset and after a restarting commit, the pilot
       pair sits at frame positions ``N-1`` and 0 and the hunt meets the
       second pilot first; the lock comes from that one hunt, on the first
       pilot
   * - ``foe_alpha_commit``
     - review case V1: ``foe_alpha`` goes from 9 to 1 on a DP-QPSK context
       whose average would overflow the CORDIC at the new setting; the
       context restarts and relocks within 2^16 of its symbols without bit
       errors, and seven contexts beside it are bit-identical to a recorded
       pass without the commit
   * - ``status_sticky``
     - a sticky bit survives writes to the other registers and clears only
       by its own write of one
   * - ``cma_saturation``
     - a large CMA radius saturates the CMA error on both sides, bit-exact
   * - ``cma_hold``
     - one of eight 4-slot contexts keeps CMA for the whole run
       (``cma_periods`` = 4095) on DP-16-QAM sent 6 dB below the recommended
       level, and ``LIVE`` bit 3 stays clear. The seven others, in four formats
       and three of them with half steps, lock on a residual frequency offset
       with no bit error after lock. One lowers its ``cma_periods`` from 8 to
       4 in CMA and must read past CMA before block 128. Every context is
       checked and reported before the test fails
   * - ``adapt_resume``
     - a DP-QPSK context sent 2.5 dB below the recommended level runs 12
       update periods with ``adapt_en`` clear, 4 more than its
       ``cma_periods``, and ``LIVE`` bit 3 must still be clear. It locks on
       the initial taps meanwhile, which decide DP-QPSK right at that level.
       A commit then sets ``adapt_en`` without a restart, and the context
       must read CMA right after the commit and past CMA from the period that
       follows its eighth update. It must keep its lock with no bit error
       through CMA and the hand-over, beside seven contexts in four formats
   * - ``mode_commit``
     - a DP-16-QAM context with ``rde`` set lowers ``cma_periods`` from 32 to
       12 in its 17th update period, while still in CMA, and clears ``rde``
       in its 31st. Each commit is timed to land in mid-period, the log gives
       the block at which it was applied and its place in the period, and a
       commit that lands at a period's first block fails the test. The
       context turns radius-directed at the 18th period, where ``LIVE`` bit 3
       must be set, and decision-directed at the 32nd. Every context keeps
       its lock with no bit error after lock
   * - ``bad_tdest``, ``apb_unmapped``
     - error paths (``bad_tdest`` runs on a six-context list, because no
       shipped build leaves a TDEST value unused)
   * - ``formats_shares``, ``formats_shares_min``, ``formats_shares_max``
     - every format on 4, 16 and 32 slots, with pilots off, at period 40 and
       at period 256, with 4-bit and 5-bit codes (72 settings packed into
       passes that fill the calendar, 39 on the default build), at the
       recommended settings with ``cma_periods`` = 2 and ``rde`` on every
       other setting, lock held where pilots are on, no lock where they are
       off, and no bit error after lock on any context with pilots
   * - ``slips_formats``
     - three 90-degree steps per format, on the second pilot of a frame
       (3001), on a first pilot (6000) and on a data symbol (8005), none left
       uncorrected two pilot periods after the step, and ``CNT_SLIP`` equal to
       the model's count. A quarter-turn format raises a slip event for every
       step. A half-turn format raises one wherever its phase search turned
       against the step and left a half turn. Each format is checked on its
       own
   * - ``saturation_16qam``
     - DP-16-QAM with the ADC clipping, then full-scale noise
   * - ``bpsk_elliptical``
     - DP-BPSK sent as ``x = (a + jb)/sqrt(2)``, ``y = (ja + b)/sqrt(2)``
       separates and shows no bit error after lock
   * - ``format_reconfig``
     - one context goes from DP-QPSK to DP-16-QAM, DP-BPSK and DP-8-QAM by
       commits in mid frame beside seven contexts of mixed formats, with its
       channel changing format at the restart block. It relocks within 2^16
       of its symbols each time with no bit error after the relock, and the
       seven are bit-identical to a recorded pass without the commits
   * - ``format_reconfig_28``
     - a 28-slot context beside a 4-slot one goes from DP-QPSK to DP-16-QAM
       by a commit in mid frame, on a channel file with 50 ps DGD, 100 kHz
       SOP rotation and 500 kHz linewidth that changes format at the restart
       block. It must relock within 2^16 of its symbols with no bit error
       after the relock, and the 4-slot context must be bit-identical to a
       recorded pass without the commit
   * - ``multi_context_isolation_formats``
     - the isolation test with the eight contexts in four formats
   * - ``update_delay_corner``
     - one context fed at its full rate on every share from one to eight
       groups (``D`` = 6 to 48), so that block ``n + D`` is issued 48 cycles
       after block ``n``. Eight passes, one per share, run at the shortest
       legal period or 4 blocks if that is longer (4 blocks up to five
       groups, 8 from six). Both steps are one power of two lower for each
       halving of the period below 16 blocks, and CMA lasts 32 blocks. The
       passes go through the four formats twice, decision-directed and then
       radius-directed, and each must leave CMA and hold its lock. Two more passes at the shortest periods of
       one and two groups (1 and 2 blocks) are checked bit-exact only. Five
       groups at 4 blocks keep all eight records pending
   * - ``foe_track_adapt_off``
     - records carry the frequency estimate whatever ``adapt_en``. A DP-QPSK
       context with ``adapt_en`` clear from its restart must apply a nonzero
       frequency, apply only zero-delta records and form no tap update. A
       DP-16-QAM context beside it clears ``adapt_en`` in mid-run and must
       apply zero-delta records after the commit. Both lock with no bit error
       after lock on a channel with a frequency offset. A second pass holds
       ``foe_en`` clear on a context that does not adapt, where the applied
       frequency must still become nonzero, then sets ``foe_en`` by a commit
       that must not restart the context, which must hold its lock
   * - ``adapt_en_commit_groups``
     - a commit that leaves the share unchanged keeps the context's groups.
       Three contexts are laid out with free groups between them (groups 0,
       1, 4 and 5 held), and commits of ``adapt_en`` alone land in traffic on
       two of them. ``GROUP_OWNER`` and ``GROUP_STATE`` must read the same
       after each, no commit may restart its context, and every context sends
       all its blocks with its lock held and no drop
   * - ``restart_after_freq``
     - a DP-QPSK context on eight groups (``D`` = 48) with a frequency offset
       restarts twice once its applied frequency has moved away from zero:
       by a format commit to DP-16-QAM with the channel paused, and by a soft
       reset in traffic. The restart block must write back zero frequency,
       the centre-spike taps and an unlocked frame copy, which the model
       checks on every beat from it on. Each relock must come within 2^16
       symbols, and no bit error may follow the last relock
   * - ``slips_groups``
     - the slip files of DP-QPSK and DP-16-QAM (``slips_formats``) on one and
       on eight groups (``D`` = 6 and 48), judged by the rules of
       ``slips_formats``. The pilot unit corrects a slip from its own state
       while the estimator's pilot mask follows the frame copy ``D`` blocks
       behind
   * - ``commit_share_format_stalled``
     - one commit changes share and format while the context's queue is full
       and its sink stalled
   * - ``format_registers``
     - ``BUILD1`` lists four formats, ``rde`` is writable, and a commit of each
       format is applied
   * - ``vector_run_example``
     - a short DP-QPSK channel run at 16 dB through ``vector_run``
   * - ``props_formats_soft_reset``
     - one context commits through all 16 ordered pairs of formats in mid
       frame, its share moving between 4 and 8 slots so that ``D`` changes
       with each restart, then takes full-scale input and a soft reset in each
       format, with the bound checkers on. A global reset follows every six
       restarts, below the generation count of ``generation_wrap``. It also
       runs on the simulator
   * - ``settings_sweep``
     - the 72 settings of ``formats_shares`` for 32 blocks each, checked
       against the model only, so that every setting is reached
   * - ``generation_wrap``
     - 17 restarting commits in traffic take a context through every
       generation value, and no commit drops a block at egress
   * - ``egress_ready_fall``, ``egress_ready_rise``
     - a ready bit that falls, or rises, in the cycle after the selection
       (egress rule checks below)
   * - ``egress_4_28``
     - a 4-slot context whose ready toggles at every period from 1 to 8
       beside an always-ready 28-slot context that never drops
   * - ``egress_soft_reset_presented``
     - a soft reset applied while the context's full queue starts to drain,
       with the sink turning ready at every offset from -8 to +8 cycles of
       the round start that applies it; every beat is delivered or counted,
       never both
   * - ``egress_full_calendar_1``, ``egress_full_calendar_8``
     - a full calendar of one context at 32 slots, and of eight at 4 slots,
       with every sink always ready and no overflow
   * - ``egress_valid_fall``
     - a ready bit low for one cycle in eight, at each phase, beside an
       underrunning context, so that TVALID falls without a transfer
   * - ``egress_round_robin``, ``_min``, ``_max``
     - every beat predicted from the four egress rules, round robin
       included, over passes that each start at a global reset with full
       queues released at once and go on with random block counts and random
       ready bits (round-robin check below)
   * - ``ingress_five_groups``, ``_min``, ``_max``
     - a context on five adjacent groups, at every offset, gets one beat in
       each cycle from its last owned slot to its next one, all within the
       arrival contract; all five are delivered and nothing is dropped
   * - ``contract_share_change``, ``_min``
     - bursts at the contract's limit across a grow from four to five groups
       and a shrink from five to four, each filling the FIFO to the edge, with
       no drop
   * - ``flush_cycle_beat``, ``_min``
     - a beat in the round-start cycle that flushes a full FIFO, by a soft
       reset (the beat is the restart block) and by a commit to zero groups
       (the beat is dropped), with the drop counts
   * - ``apb_read_reset``
     - reads of ID, CFG1 and IRQ_MASK and unmapped accesses whose access
       phase is held across the global reset complete after it with the
       reset values or ``PSLVERR``, and an access whose setup phase is the
       last reset cycle completes with no wait state
   * - ``irq_registered``, ``irq_reset``, ``irq_reset_min``
     - ``irq_o`` checked in every cycle against a monitor of the masked
       status of the cycle before, with mask writes and clears placed one
       cycle before, in and after a status event, and low through a global
       reset with an interrupt pending
   * - ``event_cycles``, ``event_cycles_ctx6``
     - each row of the event-cycle table that the ports can place (drop,
       flush, bad TDEST, underrun, commit reject, transfer, overflow, reset
       drop, lock acquired), read with its access phase in cycle ``t + d``
       (old value) and ``t + d + 1`` (new value)
   * - ``dp8qam_inner_runs``
     - a DP-8-QAM context on a clean channel whose file sends 32 inner
       points after the pilots of every fifth frame, at one, three and eight
       groups, with no bit error from decision-directed mode plus two pilot
       periods on
   * - ``dp8qam_pair_runs``, ``_default``, ``_max``
     - a DP-8-QAM context on a clean channel whose file sends runs of one
       outer pair after the pilots of every second frame, 16 symbols with
       an inner point every fourth on the min build (one and three groups)
       and 32 with one every sixteenth on the default and max builds (six
       groups), with no bit error after acquisition
   * - ``dp8qam_clean_channel``
     - random DP-8-QAM data on the same channel, min build, six groups, with
       no bit error after acquisition

The egress tests follow the egress rule, in which the beat of cycle
``t`` is selected from the queues and the ready bits of cycle ``t-1``, and
transfers when the live ready bit of its TDEST is high. A monitor in the
testbench checks at the ports that a context presented with its ready bit
low in the cycle before owns the cycle, and that a beat that did not transfer
is the next one its context presents unless that one is of a later
generation. The owner of a cycle comes from ``ROUND``, ``LATENCY`` and the
group registers. A probe inverts every ready bit shortly after the falling
edge and restores it before the rising edge, and fails the test if any
``m_axis`` output changes meanwhile. ``+rule_live=1 +rule_probe=0`` judge the
owner check on the live ready bits instead and turn the probe off, which was
the rule before the ready bits were registered. The port checks have no AXI4-Stream hold
check, because a beat that does not transfer may be replaced, or TVALID may
fall, when its ready bit falls after the selection.

``egress_round_robin`` turns on a second monitor, which predicts TVALID and
TDEST in every cycle from the four rules and fails on any difference. It
counts the blocks of each queue, so the test fills the queues with every
ready bit low, waits until the last block has arrived, and only then turns
the monitor on and releases the ready bits. The monitor's round-robin
position is reset with the engine, and while it is off no ready bit is high
with a block queued, because a rule-2 beat that it does not see would move
the position. Passes alternate between free groups, which leave some cycles
without an owner, and all eight groups. The first window of a pass releases
every full queue at once, timed with free groups so that the first cycle to
see the ready bits high has no owner and its rule-2 search must start at
context 0. Halfway through each pass one context takes a soft reset with
its queue empty, and the monitor's position carries on across it. The test
fails if rules 1, 2 and 3, a rule-2 cycle with two or more candidates, and a
first rule-2 cycle after a reset with context 0 among several candidates do
not each occur at least once.

Beside rows m51 and m52, 31 further one-line faults of the egress selection
and output multiplexer were applied one at a time to copies of the RTL and
run against ``egress_round_robin`` on the default build, outside the table.
29 failed it. The other two passed every egress test and ``share_4_28``, and
we found no state in which they change an output. The ready register's reset
value only matters while every queue is empty, and the ordering loop reaches
its ``k < c`` test only for ``k`` other than ``c``, where ``k <= c`` gives
the same. Neither has an equivalence proof.

The format tests' own source gives ``L`` 32 ADC units in every
format, so the recommended ``sym_level`` of 128 applies. The channel files
use the generator's ``--amplitude`` for the same level (22.6, 32, 55.4 and
71.6 RMS per real component for DP-BPSK, DP-QPSK, DP-8-QAM and DP-16-QAM).

``format_reconfig_28`` takes a channel file of 3,600 blocks at 11.9 GBd,
the symbol rate of 28 slots, with 50 ps DGD, 100 kHz SOP rotation, 500 kHz
linewidth and an Es/N0 of 24 dB, the SNR with margin of the DP-16-QAM
channel ranges. The file changes from DP-QPSK at ``L`` = 32 ADC units to
DP-16-QAM at ``L`` = 20 at symbol 32,800, frame position 32 of 64 (the
generator's ``--format-change`` and ``--level-adc-after``). The context
takes the recommended settings of each format at its level, so DP-16-QAM
runs with ``mu_cma`` = 7, ``mu_dd`` = 3 with the half bit and
``cma_periods`` = 64, DP-QPSK with ``cma_periods`` = 8, and both formats
with ``upd_log2`` = 4 and ``foe_alpha`` = 10. The expected figures of
``make format_reconfig_28`` are:

- a DP-QPSK lock before the change,
- the restart block at block 1,025, the first DP-16-QAM block,
- a DP-16-QAM relock within 65,536 symbols of the restart block, so by
  symbol 98,336 of the file,
- no lock loss and no bit error from the relock to the end of the file,
  which leaves at least 16,864 symbols to count,
- the 4-slot context bit-identical to the recorded pass, and every beat of
  both contexts bit-exact against the model.

Bit errors remain after the relock, so the test is a known failure, with
its figures under the known issues.

Causes of the pilot and format failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each case below was worked first on the floating-point model and the
bit-exact model with the test's own vectors and settings. The engine was
bit-exact against the bit-exact model throughout.

- ``slips_formats`` measured a step's effect from the step symbol. A step at
  symbol ``m`` reaches the output from lane ``m`` on, because the FFE spans
  ``LAG`` symbols back, and the phase search then turns the whole sub-block
  of that lane. In DP-8-QAM the symbol before the step (2999 for the step at
  3001) came out wrong, and its two bit errors were counted as errors before
  the first step and as errors left by the step before. Both models show the
  same. The test now starts each step's window at that sub-block. DP-BPSK and
  DP-8-QAM then pass. Their phase search followed some steps and turned
  against others, and each half turn left that way was corrected as a slip
  within two pilot periods. DP-16-QAM still has 4 bit errors between lock
  and the first step (symbols 1332, 1725, 1883 and 2093), and the
  floating-point model has errors at 1883 and 2093 as well. The cause is
  the frequency estimate and not the ADC clipping (6.5% of the samples at
  71.6 RMS). With no frequency offset in the channel, the fourth-power
  statistic's self-noise moves the estimate by up to 16 mrad per symbol
  after the first 1,000 symbols, and the min build's 8 test phases per
  quarter turn leave the phase search no margin for the ramp. With
  ``foe_en`` clear neither model has an error, at 71.6 RMS or at 44.7 RMS
  (``L`` = 20 ADC units, no clipping). At 44.7 RMS the errors remain with
  the estimate on (floating-point 2, bit-exact 1), so a lower source level
  is not a cure and the test keeps its level. Two statistics were tried in
  the floating-point model. The fourth power of inner pairs alone, as for
  DP-8-QAM, leaves 68 errors at 71.6 RMS, because a sixteenth of the lanes
  carries it and the estimate still reaches 33 mrad per symbol. The inner,
  inner-corner and corner pairs together leave none at 71.6 RMS but 1 at
  44.7 RMS. Neither went into the specification. The estimate now keeps
  only pairs of inner-ring and outer-ring points, rounds its average's
  shift, and grows the mean's shift with the blocks averaged, as the
  specification gives, and DP-16-QAM has no bit error before the first step
  in either model or in the engine. The margin is small: in the bit-exact
  model ``foe_alpha`` 9 or 10 gives no error, 11 gives one, and 12 or 13
  give hundreds.
- ``format_reconfig`` sent the old format for the first six blocks of the
  DP-BPSK generation, because the channel changed format only after the
  commit had been applied and read back. CMA with the DP-BPSK radius and step
  took large steps on 16-QAM levels and left output X a mixture of the two
  streams with a constant modulus, the case the orthogonality constraint does
  not prevent (review case S2). The decision-directed loop separates such a
  mixture slowly, so at lock output X was still spread (a real part of 1 to
  160 for a level of 128) and two symbols crossed zero. The floating-point
  model on the same blocks never locked. Started at the block where the
  channel changed format, both models lock, the bit-exact one 2,048 symbols
  sooner, with a real part of at least 105 on both outputs and no bit
  error. The test now pauses the context's
  channel until its beats have left, applies the commit, and resumes in the
  new format, so the restart block is the first block of the new format.
- A restart that puts the pilot pair at frame positions ``N-1`` and 0 made the
  hunt meet the second pilot first. Each position scores from the second
  frame of the hunt, and position 0 comes first in it, so the second pilot
  reached the lock score one lane after the first pilot reached 7. VERIFY then
  tested the second pilot against a data symbol, failed, and the hunt ran
  again (768 symbols instead of 368 at period 40 in ``pilot_pair_wrap``). The
  hunt now takes the position before when its score is at least 7.

Channel runs
~~~~~~~~~~~~

``vector_run`` runs one context on a channel file from ``pf_channel.py`` and
takes its configuration from plusargs. It checks every beat against the model,
fails on a lock loss after the first lock when pilots are on, and prints one
line ``pf_tb: NAME lock at symbol X, E bit errors in B bits after lock``.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+vectors=PREFIX``
     - channel files ``PREFIX.blocks.hex`` and ``PREFIX.bits.hex``
   * - ``+format``, ``+groups``, ``+period``
     - format code, share in groups (4 slots each) and pilot period
   * - ``+sym_level``, ``+cma_radius``, ``+rde``
     - level, CMA radius and the radius-directed mode bit
   * - ``+llr_scale``, ``+llr_width4``
     - LLR scale and code width
   * - ``+upd_log2``, ``+mu_cma``, ``+mu_cma_half``, ``+mu_dd``, ``+mu_dd_half``, ``+cma_periods``, ``+foe_alpha``
     - optional, the format's testbench defaults otherwise
   * - ``+cycles``
     - cycle budget, 10^6 by default (every test takes it)

A run is declared in ``dv/tests.mk`` with ``pf_tb_vectors`` for its channel
and ``pf_tb_test`` with the test ``vector_run``. The target name is passed as
``+name`` and is the ``NAME`` of the result line.

Floating-point model checks
---------------------------

``dv/py/test_pf_float_model.py`` (``py_float_model``) runs the pilot lock on
synthetic lanes, the decisions, metrics and labels, the mode of each update
period when ``rde``, ``cma_periods`` or ``adapt_en`` change in mid-period,
and short links of every format through the floating-point model, each
against a BER bound.

DP-BPSK on an elliptical polarization state once failed there with the
frequency estimate on (BER 0.5). Sent as ``x = (a + jb)/sqrt(2)`` and
``y = (ja + b)/sqrt(2)``, both outputs have a constant modulus, so CMA leaves
the streams mixed, and a mixed output squared gives ``j*a*b``, which has no
mean. The estimate of each output then wandered, and decision-directed mode
never locked on a turning constellation. The statistic now squares the sum of
both outputs' ``y[k] * conj(y[k-1])``, which a unitary mix does not change.
Two checks cover it, one on the plain channel and one with a 20 MHz offset,
100 kHz linewidth and 20 ps DGD, both with the estimate on. ``bpsk_elliptical``
runs the same case through the engine, bit-exact against the model.

Unit benches
------------

The context store, the FFE, the frequency estimator, the phase search, the
pilot unit, the demapper and the adaptation have benches of their own
(``dv/unit``). The store bench is the one that exercises the loop's timing.
It checks the taps, tails, applied frequency, frame copy and frame position
of every block cycle by cycle against its own model. Every period end forms
a record, with a zero delta when ``adapt_en`` is clear, and the bench
switches ``adapt_en`` on and off without a restart. It covers:

- every record-write-to-target-issue distance from 0 to 47 cycles, where 0
  is a record written in its target's issue cycle and taken through the
  forwarded push,
- one context on all eight groups (``D`` = 48), issued back to back, so that
  a target comes exactly 48 cycles after its source,
- A/B and A-gap-B-A patterns, the latter also with bubbles,
- every ``D`` from 6 to 48,
- restarts at block distances 1 to 5 with records in flight,
- a 5-group context at its shortest legal period (``U`` = 4, ``D`` = 30)
  with early writes, which fills all ``PENDING`` slots.

Among its other reach checks, the bench fails unless every distance, every
``D``, the full ring, the 48-cycle spacing, an apply at distance zero seen
inside the store and an applied record formed with ``adapt_en`` clear are
reached.

The phase-search bench (``unit_bps``, ``_min``, ``_max``) runs ``pf_bps`` on
about 5,000 blocks per build in all four formats and compares every output
symbol and the decision-directed feed with its own reference of the rules.
Most DP-8-QAM blocks belong to twin runs, in which the carrier moves to a
chosen step from ``u`` and stays there for two to four blocks. Their
sub-blocks hold one outer pair, both pairs, inner points only, silence,
diagonal points or full-scale pair points. The last can give ambiguous windows
with one pair and no inner point, because the larger component's distance is
capped at ``bh`` and at its partner alike. A run starts on a restart with the
same configuration, right after the block before, or after a silent
sub-block. Silent symbols are decided as inner points, so the window after a
silent sub-block never passes the inner-point gate. In half the one-pair runs
with the carrier on a test phase, half the sub-blocks bring the window to the
gate's limit or one above it.

The bench fails unless every format ran and each of these was reached:

- for each pair, the twin rule at every ``e`` from ``TWIN_STEP`` to
  ``PHASES/2`` (pair B stops one short, because the first rule turns
  ``PHASES/2`` into ``-PHASES/2``), a step to ``t1`` and to ``t2``, a hold
  with ``bt`` at ``t2`` and, where ``TWIN_STEP`` is below ``TWIN_NEAR``, at
  ``t1``, and a window one test phase short of ``TWIN_STEP``,
- clear windows with both pairs that step up and down by ``TWIN_STEP`` or
  more, a window with no pair, a pair-B window half the range from ``u``, and
  an ambiguous one-pair window whose step the twin rule would change,
- the rule in a first window and in a restart window, a first window that the
  previous block's flags decide, and a restart window that stale flags would
  change,
- for each pair, a window that takes the rule with 6 inner decisions at
  ``bh`` and one that 7 keep from it, and each of the two also with inner
  decisions in both of its sub-blocks,
- a first window that the previous block's inner counts keep from the rule,
  and a restart window that stale counts would keep from it.

The best-phase search has a bench of its own at the three builds
(``unit_bps_argmin``, ``_min``, ``_max``). It runs random, narrow, tied,
all-equal, margin, zero, full-scale and one-pair windows, about 24,000 per
build, against a reference of the rule, and fails unless each kind ran,
every test phase won, the flag was both set and clear, the margin and one
beyond it were hit, and ties with the partner, with another phase and
across a pair occurred. For the twin outputs it also needs every value of
the pair flags at the minimum, and ``twin_far`` both set and clear, tied and
wrapped round the range, with the twins above and with them below. The
inner-point gate clears the flags before the search, so only the
phase-search bench sees it.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the min build. Data widths the properties
do not depend on are tied off (``dv/formal/README.rst`` lists them). Each
property is also written as concurrent assertions in the checker modules of
``dv/formal``, which every top-level test binds into the engine.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Result
   * - service bound, exclusive groups, commits never move other contexts
     - ``pf_sched``
     - proved by k-induction
   * - each record applied once, in order, at block ``n + D`` with its
       frequency and frame state, also when written in its target's issue
       cycle
     - ``pf_ctx_store``
     - proved by k-induction, depth 4
   * - per-context order and count through egress
     - ``pf_egress``
     - proved by k-induction, depth 4
   * - a context ready in its own cycles and in the cycle before each never
       overflows
     - ``pf_egress``
     - proved by PDR

Mutants
-------

``dv/mutants.rst`` holds the planted faults and the test meant to catch
each. ``make mutants`` builds each row from its test's cached objects and runs
that test alone. CI runs every row. A row whose fault changes no output is
waived only with a proof: ``make mutant-proof-ID`` runs the equivalence proof
``dv/formal/ID.eqy`` on the row's copy of the RTL against the RTL, and passes
only when every partition is proved. The proofs are not run in CI.

Coverage
--------

Every test model is built with Verilator line, branch and user coverage.
``make coverage`` runs the tests and writes the RTL figures to
``build/coverage/summary.txt``. Testbench code is left out of the line and
branch count (``dv/pf_coverage.vlt``), and no RTL line is excluded. A test
that fails leaves no data and is named in the summary. The target is 90% of
lines and of branches and every cover point of the plan, and
``make coverage-report`` fails when a figure misses it or a data file is
missing or unreadable.

The cover points of the test plan are covergroups in ``dv/tb/pf_tb_cover.sv``,
instantiated in the testbench. They are sampled from the ports and from what
the testbench knows of its own traffic and the registers it read. Verilator
counts covergroups with plain crosses only, so the report counts every bin of
every test from the coverage files, merged by name, and lists the bins never
hit in ``build/coverage/holes.txt``.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled on
   * - ``setting_cg``
     - format by share (4, 16 and 32 slots) by pilot period (off, 40, 256)
       by code width, 72 crossed
     - every checked beat, with the configuration of its epoch
   * - ``slip_cg``
     - format by step on a data symbol or on a pilot, 8 crossed
     - each step that a slip test finds corrected
   * - ``gap_cg``
     - distance 1 to 48 (``UPDATE_PERIODS * GROUPS``)
     - every beat of a 32-slot context, once per period end behind it whose
       record is pending, up to the ``D`` read from ``LIVE``
   * - ``commit_cg``
     - format before by format after, 16 crossed
     - a format or share commit requested with traffic, past the pilots of
       a frame
   * - ``small_large_cg``
     - ready toggle period 1 to 8
     - beats of a 4-slot context with a toggling sink beside a 28-slot one
   * - ``saturation_cg``
     - format
     - beats of a context fed full-scale samples
   * - ``first_masked_cg``
     - format, and share (4 slots, 32 slots, other)
     - the beat of a generation's first block that the model marks as
       pilot-masked in the frequency statistic
   * - ``event_cg``
     - egress overflow, drain with blocks queued, global reset in traffic,
       soft reset in traffic, soft reset with the head presented, first beat
       after a soft reset, a ``cma_periods`` commit once the generation's
       blocks reach egress, an ``rde`` or ``cma_periods`` commit whose first
       block is not the first of its update period, ``adapt_en`` set on
       a context whose generation had at least ``cma_periods`` period ends
       with it clear, a record with a zero delta applied
       (``zero_delta_record_applied``), and a record that changed the applied
       frequency at its target block (``frequency_changed_at_target``)
     - the testbench's tasks, the beats of the first block of each epoch, and
       for the two record bins the model's counts at every checked beat
   * - ``ports_cg``
     - bad TDEST, APB error on a read and on a write, first cycle after the
       global reset with a beat, an APB setup read or write, or an APB access
     - the ports, every cycle
   * - ``egress_cg``
     - presented beat by its ready bit in the cycle before and now, TVALID
       falling after a beat that did not transfer
     - the ports, every cycle

Long runs
---------

These runs are not part of ``make test`` and are run by name.

- ``make accuracy``: the DP-16-QAM reference channel (6.8 GBd, 500 kHz
  linewidth, 50 ps DGD, the SNR where the floating-point model gives a BER
  of 2e-2) through the engine, bit-exact against the model over about 1.1
  million bits (``accuracy_16qam``), and the comparison of the bit-exact and
  floating-point models on the same vectors (``accuracy-model``). Only the
  5-bit code is measured.
- ``make accuracy_qpsk``: DP-QPSK over about 10^6 bits through the engine.
- ``make channel-ranges``: DP-QPSK and DP-16-QAM at 10 and 50 ps DGD with
  10 and 100 kHz SOP rotation on 4 and 32 slots, in the bit-exact and
  floating-point models, with the receiver settings of each format and
  share listed in ``dv/py/pf_ranges.py``.
- ``make channel-ranges-engine``: the higher-SNR run of each of those 16
  channels through ``vector_run`` on the default build, bit-exact against the
  model, with the lock symbol and bit errors of each in
  ``build/channel-ranges-engine.txt``.
- Both channel-range targets print each run's lock symbol, counted to the end
  of the first block that ends in lock, and fail a channel that never locks
  or locks after 65,536 of its symbols.

The bit-exact BER must lie within 10% of the floating-point BER on the
same vectors, and a comparison needs at least 400 errors in the
floating-point count to resolve that bound. The standard deviation of a
count ``N`` is ``sqrt(N)``, so 400 errors resolve 10% at two sigma and 100
only at one. ``pf_accuracy.py`` enforces the count. A run that falls short
of it is run again on the same channel, seed and settings with 2 to 32
times the blocks, the shortest length at which the count so far projects to
500 errors, and the comparison is made on that run. A run that still counts
fewer than 400 errors fails its BER comparison, also when both models count
none. The longer run draws its channel afresh, so its lock symbol is that
of the longer realization. The reference channel of ``make accuracy``
counts about 22,000 errors and needs no lengthening.

A channel of ``make channel-ranges`` passes when both of its runs lock
within 65,536 symbols and hold lock, and the lower-SNR run passes the BER
comparison under the count rule. The higher-SNR run is judged on lock only.
``py_accuracy`` in ``make test`` checks the count rule and the lengthening
with the bit-exact model replaced by the floating-point output.

Adaptation misses and their causes
----------------------------------

We ran each miss on the same vectors in the floating-point model before
changing anything. A script that rebuilds the testbench's random source
gives the same error counts in the bit-exact model as the engine, so every
case below was worked in the two models and then confirmed in the engine.
The last two rows and the notes on the shortened loop come from the
floating-point model alone.

.. list-table::
   :header-rows: 1

   * - Miss
     - Cause
     - Change
   * - DP-16-QAM in ``formats_shares_min`` and ``formats_shares_max`` (589
       and 2,097 bit errors, with slips), and its loss of lock in
       ``update_delay_corner``
     - Every failing context was in radius-directed mode, and both models
       failed the same way. The radius error is formed like the CMA error,
       and for the same radial deviation it is 4 to 36 times the
       decision-directed error on the three rings. With ``mu_dd`` = 6 the
       step was 4 to 36 times that of decision-directed mode and four times
       the CMA step. The CMA hand-over after two periods,
       the tap and accumulator widths and the 16-QAM phase search were not
       the cause: the decision-directed contexts on the same settings had
       no error, and the bit-exact model matched the floating-point one.
     - Radius-directed mode takes ``mu_cma``. All DP-16-QAM contexts of the
       three builds are then free of errors, and both modes hold lock in
       every format in ``update_delay_corner``.
   * - DP-8-QAM (the 2 errors of the default build, on the context of the
       period-40 pass, and up to 39 errors per context on the min build)
     - The frequency estimate. With no frequency offset in the channel the
       second-power statistic of rectangular 8-QAM has a self-noise about
       three times its mean, and at ``foe_alpha`` = 8 the estimate wanders by
       up to 25 mrad per symbol on the min build. The phase search then
       sweeps its residual through the outer points' margin, which is only
       18 degrees wide, in steps of 22.5 degrees (8 test phases over a half
       turn) on the min build and 11.25 degrees on the default build. With
       the estimate off neither model shows an error in 371,460 bits.
     - ``foe_alpha`` = 10 is recommended for every format, and the
       DP-8-QAM statistic is the fourth power of inner pairs only (frequency
       offset in the interface specification). The floating-point estimate
       then stays within 4.3 mrad per symbol on the min build (28 mrad
       before), and no DP-8-QAM context of the three builds has an error in
       either model or in the engine (``formats_shares``,
       ``formats_shares_min``, ``formats_shares_max``).
   * - ``channel-ranges``: DP-16-QAM at 4 slots and 100 kHz SOP rotation
       in both models
     - The update period. At one group the tap loop lags by ``D + U/2``
       blocks, and ``U`` = 16 is the larger part.
     - ``upd_log2`` = 2 at one group, with both steps two lower (tap
       updates in the interface specification). DP-QPSK takes the same rule.
       With the shortened loop both formats take ``cma_periods`` 64 there
       instead of 256. The longer CMA time lost lock once or twice on
       DP-QPSK seeds 2 and 4 at 100 kHz, with up to 34 slips, and 64 periods
       lose none.
   * - ``channel-ranges``: DP-16-QAM at 32 slots, 50 ps DGD and 100 kHz SOP
       rotation
     - The update delay, and on top of it the saturation of the CMA error in
       the bit-exact model. We ran both models on the 20 and 24 dB vectors with
       the delay forced to 1, 64 and 96 blocks (a model build outside the make
       targets), with and without the frequency estimate. With a delay of one
       block, ``mu_cma`` 5 to 7 at update periods of 4, 8 and 16 blocks locks
       in both models. ``mu_cma`` 8 is too slow to lock even there. At 64
       blocks ``mu_cma`` 5 and 6 make the floating-point CMA diverge and only 7
       locks it, while the bit-exact model at 7 and a 16-block period loses
       lock. At 96 blocks, with the legal period of 16 blocks, ``mu_cma`` 5 to
       7 diverge or lose lock, and ``mu_cma`` 7 or 8 with ``mu_dd`` 3 to 5 and
       32 to 256 CMA periods gives no lock in the floating-point model beyond a
       pilot lock inside the CMA time at an output SNR of 4 dB. A step between
       the powers of two (1.5 times ``2^-8`` for CMA and ``2^-4`` for
       decisions) locks the floating-point model at 96 blocks, but not the
       bit-exact one. At ``L`` = 20 the CMA error of the outer 16-QAM ring
       reaches its 12-bit limit once the FFE gain is about 1.03, and from then
       on the bit-exact CMA leaves the floating-point path during acquisition.
       With the CMA error kept to 16 bits the bit-exact model follows the
       floating-point model block for block, and both lock within 34,000
       symbols at 20 and 24 dB with the estimate on.
     - The CMA and radius-directed error is carried on 16 bits, and both
       steps take a half bit (``1.5 * 2^-mu``). At seven and eight groups
       DP-16-QAM takes ``mu_cma`` 8 and ``mu_dd`` 4, both with the half
       bit, and ``cma_periods`` 64. In the floating-point model with the
       pilot-masked statistic (next row) this locked the channel at symbol
       20,512 at 20 and 24 dB, and 4 of 8 seeds of it (1 of 8 with the
       earlier settings). With the update delay forced to 48 blocks all 8
       seeds locked, so the delay stays the limit. The shortened loop has
       that delay at eight groups, and the floating-point model locks the
       channel on seeds 1 to 3 at both SNRs (table below).
   * - ``channel-ranges``: DP-16-QAM at 100 kHz SOP rotation on 4 slots at
       10 and 50 ps and on 32 slots at 10 ps, with the frequency estimate
       on; the estimate read 2 to 16 times the 5 MHz offset after
       acquisition
     - The pilots. We traced the floating-point estimate block by block.
       With the taps lagging a rotating polarization, each output keeps
       crosstalk ``b`` from the other one. On data it averages out, but the
       pilots are fixed (X sends ``(C, C)``, Y sends ``(C, -C)``), so the
       pilot pair's ``v`` turns by about ``2 Im(b/a)``, 12 to 13 degrees in
       every frame. The pilot pair and the two data-pilot pairs carried 27%
       of the DP-16-QAM statistic and set its angle. With no offset and no
       linewidth the 4-slot channel still read 7.6 MHz. Leaving out the
       three pairs brought the estimate to 0.96 to 1.23 times the offset.
       The blocks taken during CMA were not the cause (they read the same
       bias as the decision-directed ones), and neither were the ``|y|^8``
       weight, the ring bounds, the shift ``s_b``, the CMA hand-over or
       clipping. Holding the estimate until the first decision-directed
       update left 13 of 16 channels passing, as before.
     - Once the frame is locked, the statistic leaves out the lanes whose
       pair holds a pilot, with the frame state carried by the tap updates
       (frequency offset in the interface specification). The average runs
       on across the first pilot-masked block. Starting a DP-16-QAM
       average again from zero there was tried first and put up to 89 bit
       errors after lock into DP-16-QAM in ``formats_shares_min`` and 387
       before the first step in ``slips_formats``, because the mean of the
       first few blocks was too noisy. Dropping three or two quarters of it
       there left one bit error in ``slips_formats``. With the average
       running on, 13 of the 16 channel ranges pass in both models (14 with
       the restart or with three quarters dropped, each failing a different
       pair of DP-16-QAM channels). The figures are in the README.
   * - ``channel-ranges`` with the shortened loop: DP-16-QAM at 4 slots and
       100 kHz SOP rotation on seed 2, at 10 and 50 ps
     - Not found. No setting we tried locks the channel at 20 dB: ``mu_cma``
       4 to 6 (4, and 4 with the half bit, diverge), ``mu_dd`` 1 to 3,
       update periods of 1, 2 and 4 blocks and 64 to 512 CMA periods. With
       the estimate off it does not lock either, so the delayed frequency is
       not the cause. Of the four seeds we tuned on, seed 4 fails in the
       same way and seeds 1 and 3 pass.
     - None. The channel stays a known failure at one group.
   * - ``format_reconfig_28`` on the floating-point model: DP-16-QAM at seven
       groups (``D`` = 42), 50 ps, 100 kHz, 500 kHz linewidth, 24 dB, run
       from the restart block with the test's settings
     - The CMA time and the decision-directed step. With ``cma_periods`` 8
       (128 blocks) the model never relocks on seeds 1 to 3, at 6 or at 7
       blocks per group. With 64 periods it relocks at 17,408 to 23,296
       symbols, but ``mu_dd`` 4 leaves 475 to 902 bit errors in the last
       16,864 symbols of the file, at an output SNR of 14.4 to 15.0 dB.
       Larger decision-directed steps track the channel better: 4 to 10
       errors with ``mu_dd`` 3, 1 to 3 with ``mu_dd`` 3 and the half bit, and
       266 to 504 with ``mu_dd`` 2.
     - ``cma_periods`` 64 and ``mu_dd`` 3 with the half bit, keeping
       ``mu_cma`` 7. The test's rule of no bit error after the relock is
       still not met in the floating-point model, so the test stays a known
       failure.

Shortened loop in the floating-point model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We put the shortened loop into the floating-point model ahead of the RTL.
Every period end leaves a record with the tap update, the frequency estimate
after that block and the frame state, the record applies at block ``n + D``
with ``D`` = 6 blocks per group, and each block is derotated with the
frequency of the last applied record. The reference point of the accuracy
runs is unchanged by it (BER 2.02e-2 at 14.2 dB, against 2.01e-2 with the
longer loop). We ran the 16 channels of ``make channel-ranges`` on seeds 1
to 3 (``make channel-ranges-float``), and with the fallback delay of 7
blocks per group (``make channel-ranges-float7``) on seed 1, adding seeds 2
and 3 for the two 100 kHz DP-16-QAM channels at 32 slots. The receiver
settings are those of ``dv/py/pf_ranges.py``:

.. list-table::
   :header-rows: 1

   * - Format
     - Groups
     - ``upd_log2``
     - ``mu_cma``
     - ``mu_dd``
     - ``cma_periods``
   * - DP-QPSK
     - 1
     - 2
     - 2
     - 1
     - 64
   * - DP-QPSK
     - 8
     - 4
     - 4
     - 3
     - 64
   * - DP-16-QAM
     - 1
     - 2
     - 5
     - 2
     - 64
   * - DP-16-QAM
     - 8
     - 4
     - 8, half bit
     - 3
     - 64
   * - DP-16-QAM (``format_reconfig_28``)
     - 7
     - 4
     - 7
     - 3, half bit
     - 64

The half bit on ``mu_dd`` 4 at eight groups gave two to three times the BER
after the warm-up of ``mu_dd`` 3 on the 50 ps, 100 kHz channel (1.0e-3 to 1.2e-3
against 4.2e-4 to 4.6e-4 at 20 dB), and ``mu_cma`` 7 there locked sooner
but left a BER of up to 5.1e-2 with ``mu_dd`` 4. A channel passes when
the model locks within 65,536 symbols and holds lock after the warm-up in
both runs. The lock symbol and the BER counted from lock are those of seed
1, and the BER includes the convergence that follows lock.

.. list-table:: Floating-point model, 20 or 11 dB / 24 or 14 dB
   :header-rows: 1

   * - Channel
     - Lock, ``D`` = 6 per group
     - BER from lock
     - Seeds passed
     - Lock, ``D`` = 7 per group
     - BER from lock
     - Seeds passed
   * - DP-QPSK, 4 slots, 10 ps, 10 kHz
     - 608 / 608
     - 3.6e-04 / 0.0e+00
     - 3 of 3
     - 608 / 608
     - 3.8e-04 / 0.0e+00
     - 1 of 1
   * - DP-QPSK, 4 slots, 10 ps, 100 kHz
     - 608 / 608
     - 7.9e-04 / 1.4e-05
     - 3 of 3
     - 608 / 608
     - 8.2e-04 / 1.4e-05
     - 1 of 1
   * - DP-QPSK, 4 slots, 50 ps, 10 kHz
     - 608 / 608
     - 4.0e-04 / 0.0e+00
     - 3 of 3
     - 608 / 608
     - 4.0e-04 / 0.0e+00
     - 1 of 1
   * - DP-QPSK, 4 slots, 50 ps, 100 kHz
     - 608 / 608
     - 8.3e-04 / 1.4e-05
     - 3 of 3
     - 608 / 608
     - 8.7e-04 / 1.6e-05
     - 1 of 1
   * - DP-QPSK, 32 slots, 10 ps, 10 kHz
     - 608 / 608
     - 3.5e-04 / 2.0e-06
     - 3 of 3
     - 608 / 608
     - 3.6e-04 / 2.0e-06
     - 1 of 1
   * - DP-QPSK, 32 slots, 10 ps, 100 kHz
     - 608 / 608
     - 4.5e-04 / 6.1e-06
     - 3 of 3
     - 608 / 608
     - 4.6e-04 / 6.1e-06
     - 1 of 1
   * - DP-QPSK, 32 slots, 50 ps, 10 kHz
     - 8,224 / 4,640
     - 1.0e-03 / 2.6e-04
     - 3 of 3
     - 4,960 / 4,896
     - 2.4e-03 / 2.1e-04
     - 1 of 1
   * - DP-QPSK, 32 slots, 50 ps, 100 kHz
     - 8,224 / 4,832
     - 2.4e-03 / 7.9e-04
     - 3 of 3
     - 7,904 / 4,896
     - 2.1e-03 / 5.8e-04
     - 1 of 1
   * - DP-16-QAM, 4 slots, 10 ps, 10 kHz
     - 1,440 / 1,504
     - 1.4e-03 / 6.8e-04
     - 3 of 3
     - 1,440 / 1,568
     - 1.4e-03 / 6.0e-04
     - 1 of 1
   * - DP-16-QAM, 4 slots, 10 ps, 100 kHz
     - 5,024 / 1,568
     - 4.8e-03 / 2.3e-03
     - 2 of 3
     - never / 4,576
     - -- / 2.8e-03
     - 0 of 1
   * - DP-16-QAM, 4 slots, 50 ps, 10 kHz
     - 1,696 / 1,568
     - 1.7e-03 / 5.8e-04
     - 3 of 3
     - 1,696 / 1,568
     - 2.5e-03 / 5.8e-04
     - 1 of 1
   * - DP-16-QAM, 4 slots, 50 ps, 100 kHz
     - 5,024 / 4,320
     - 8.9e-03 / 2.9e-03
     - 2 of 3
     - never / 4,256
     - -- / 4.0e-03
     - 0 of 1
   * - DP-16-QAM, 32 slots, 10 ps, 10 kHz
     - 6,752 / 6,752
     - 1.2e-04 / 1.1e-05
     - 3 of 3
     - 7,008 / 7,008
     - 1.6e-04 / 3.5e-05
     - 1 of 1
   * - DP-16-QAM, 32 slots, 10 ps, 100 kHz
     - 6,752 / 6,752
     - 6.6e-04 / 1.5e-04
     - 3 of 3
     - 7,008 / 7,008
     - 9.3e-04 / 2.8e-04
     - 3 of 3
   * - DP-16-QAM, 32 slots, 50 ps, 10 kHz
     - 15,392 / 15,136
     - 5.6e-03 / 3.3e-03
     - 3 of 3
     - 19,360 / 17,376
     - 7.4e-04 / 1.9e-03
     - 1 of 1
   * - DP-16-QAM, 32 slots, 50 ps, 100 kHz
     - 15,584 / 19,168
     - 1.9e-02 / 4.9e-03
     - 3 of 3
     - 15,136 / 15,584
     - 1.7e-02 / 9.5e-03
     - 3 of 3
   * - DP-16-QAM, 28 slots, 50 ps, 100 kHz, 500 kHz linewidth
       (``format_reconfig_28`` from its restart block, judged by the test's
       rules)
     - -- / 20,992
     - -- / 5.3e-03
     - 0 of 3
     - -- / 21,952
     - -- / 5.3e-03
     - 0 of 3

With the shortened loop 14 of the 16 channels pass on all three seeds at 6
blocks per group. DP-16-QAM at 32 slots, 50 ps and 100 kHz is among them,
which never locked with the longer loop. The two DP-16-QAM channels at 4
slots and 100 kHz fail on seed 2 (the miss above). At 7 blocks per group
the same 14 channels pass, and the two 4-slot channels fail on seed 1 as
well, which never locks at 20 dB there. The
``format_reconfig_28`` channel relocks on every seed at both delays, but the
test's rule of no bit error after the relock fails on every seed: 1 to 3
errors in the last 16,864 symbols at 6 blocks per group and 31 to 119 at 7.
Under the count rule of the long runs, ``make channel-ranges`` with the
bit-exact model passes 15 of the 16 channels on seed 1. The compare run of
DP-16-QAM at 32 slots, 50 ps and 10 kHz counted 26 floating-point errors
at 4,000 blocks, was lengthened to 64,000 blocks and then missed the bound
with 504 against 558 errors (+10.7%). A run of 128,000 blocks on the same
seed gave -1.7%, and seed 2 at 64,000 blocks +9.6%, so the miss sits at
the edge of the bound. The reference point gives a bit-exact BER 0.4% below
the floating-point one and an output SNR 0.02 dB above it.

DP-8-QAM after the shortened loop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the shortened loop in the RTL and the bit-exact model,
``formats_shares_min``, ``adapt_resume`` and ``mode_commit`` first showed
bit errors on DP-8-QAM contexts, every beat still bit-exact. A harness that
feeds the testbench's random source through the model alone reproduced
both cases, and the previous model gave no error on them.

- In ``formats_shares_min`` (4 groups, pilot period 40, no frequency
  offset) the estimate of block 15 (+201 turns per symbol) was applied over
  blocks 39 to 54, and the context locked at block 46 with two bit errors
  at blocks 48 and 53. DP-8-QAM counts only its inner pairs, so its early
  mean is a few units and its angle swings by a few hundred turns per
  symbol. Over 200 seeds at period 40, with the phase search's ties kept
  at the current phase in all three model variants, the runs with errors
  went from 8 to 10 with the previous loop to 16 to 43 with the new one,
  and to 4 to 8 with the estimate held at zero for the first 64 blocks,
  which the specification now gives for DP-8-QAM. The hold alone was not
  swept over seeds.
- In the adaptation tests, context 3 (DP-8-QAM, one group, pilot period
  112, -9e-4 turns per symbol) lost a half turn at symbol 5,622. A window
  of 16 inner points scored 103 at the true test phase and 103 a quarter
  turn away. The search keeps the lowest index on a tie, and the unwrap
  turned the quarter turn into a half-turn slip, which the pilot unit
  corrected at symbol 5,824 (392 bit errors). The previous model met the
  same tie (101 against 101) with the true phase at the lower index. Over
  100 seeds at that context's settings 11 runs slipped with the previous
  loop, 6 with the new one and none with a tie kept at the current phase.
  This is a weakness of the phase search on DP-8-QAM that the loop change
  exposed, not a cause of it. The phase search now marks a window whose
  partner a quarter turn away comes within half of the best score, and
  DP-8-QAM steps such a window to the nearer of the two (Blind phase
  search in the specification). ``cma_hold`` passes with that rule, and
  ``dp8qam_inner_runs`` sends runs of 32 inner points after the pilots of
  every fifth frame at one, three and eight groups, which slipped after
  almost every run before it (4,596 to 9,360 bit errors after acquisition)
  and leave no bit error with it.

DP-8-QAM outer-pair image
~~~~~~~~~~~~~~~~~~~~~~~~~

A turn of 36.87 degrees takes the outer pair ``(3L, L)``, ``(-3L, -L)``
onto ``(3L, -L)``, ``(-3L, L)``, so a window of one outer pair with few inner
points scores nearly as well at that image as at the carrier. With the
unwrap rules before the twin rule, the four tests above failed on the RTL
with 24 and 90 bit errors (``dp8qam_pair_runs``, one and three groups),
446 (``_default``), 88 (``_max``) and 12 (``dp8qam_clean_channel``), each
burst within one sub-block and without a slip. The twin rule (Blind phase
search in the specification) steps such a window to the test phase nearer
the current estimate, and all four pass with it. Its first form, without
the limit of six inner decisions, held true moves of the carrier in
one-pair windows with many inner points, and raised the bit errors of
DP-8-QAM at 14 to 20 dB by 4 to 11% at PHASES 8 in runs of the bit-exact
model outside the project (review case H1). With the limit those runs were
within 3% of the earlier rule.
