Pontefract-DSP microarchitecture
================================

The engine is one free-running pipeline behind a calendar scheduler. A block
issued in cycle ``t0`` reaches its egress queue a fixed number of cycles later,
and an empty slot travels as a bubble. Blocks wait only in the ingress FIFOs
and the egress queues. Every stage works from the descriptor that travels
with the block (``pf_desc_t`` in ``pf_pkg``), never from live registers.

Units
-----

.. code-block:: text

   s_axis -> pf_ingress -> pf_sched -> pf_ctx_store -> pf_ffe -> pf_foe -> pf_bps -> pf_pilot -> pf_demap -> pf_egress -> m_axis
                                          ^    |          |                   |          |
                                          |    |          +--> pf_foe_est     |          |
                                          |    |          |            |      |          |
                                          |    +----------+------------+------+----------+--> pf_adapt
                                          |                                                       |
                                          +-------------------------------------------------------+
   APB <-> pf_regs (shadow and active configuration, commit, status, counters, interrupt)

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Per-context state
   * - ``pf_ingress``
     - AXI4-Stream slave, one FIFO of four blocks per context in one RAM
     - FIFO pointers, head sequence numbers
   * - ``pf_sched``
     - calendar, commits at the round boundary, issue, drain
     - group ownership, epoch, generation, active configuration
   * - ``pf_ctx_store``
     - taps, pending records, FFE tails, applied frequency and frame copy
     - taps, tails, applied frequency, frame copy and frame position
       (flops), pending records (tags and frame states in flops, deltas
       and frequencies in RAM)
   * - ``pf_ffe``, ``pf_ffe_input``, ``pf_ffe_lane``
     - 2x2 butterfly, one lane module per output symbol
     - none
   * - ``pf_adapt`` and its ``pf_adapt_*`` modules
     - CMA, radius-directed and decision-directed errors, gradient
       accumulation, records
     - accumulators, period count, mode
   * - ``pf_foe_est`` and its modules
     - second- or fourth-power frequency estimate, CORDIC, beside the tap
       loop
     - average, block count, last symbol
   * - ``pf_foe``
     - phase ramp of the applied frequency, derotation
     - phase accumulator
   * - ``pf_bps``
     - blind phase search and unwrap per polarization
     - last sub-block sums, outer-pair flags and inner counts, unwrapped
       phase
   * - ``pf_pilot``
     - frame hunt, verify, lock, slip and swap correction, pilot mask
     - lock state, hunt table, rotations
   * - ``pf_demap``
     - max-log LLRs, codes, pilot removal, packing
     - none
   * - ``pf_egress``
     - per-context queues, owned egress cycles, AXI4-Stream master
     - queue pointers
   * - ``pf_regs``
     - APB4 slave, registers, status, counters, interrupt
     - shadow configuration, status

Wrappers: ``pf_ram_1r1w`` (registered read, a read in the cycle of a write to
the same address returns the old data) and ``pf_reset_sync``.

Pipeline timing
---------------

The cycle budgets are the ``LAT_*`` constants of ``pf_pkg``. Each unit meets
its budget exactly, padding with registers where it is faster.

Every unit is laid out alone, and the constraints leave 60% of the period
between a unit's input port and its first register. The FFE, the phase
search, the pilot unit and the demapper therefore register their inputs
first, the phase search with at most one add in front.

.. list-table::
   :header-rows: 1

   * - Point
     - Cycle after issue
     - Carried
   * - issue (``pf_sched`` output, ingress pop)
     - 0
     - descriptor
   * - ingress block data
     - ``LAT_INGRESS`` = 2
     - ``in_block_t``, sequence number
   * - FFE input (``AT_FFE``)
     - 4
     - descriptor, extended samples, taps
   * - FOE and estimator input (``AT_FOE``)
     - 10
     - descriptor, FFE outputs
   * - BPS input (``AT_BPS``)
     - 16
     - descriptor, FOE outputs, lane phases
   * - pilot input (``AT_PILOT``)
     - 32
     - descriptor, BPS outputs, adaptation feed
   * - demapper input (``AT_DEMAP``)
     - 36
     - descriptor, streams, pilot mask, lock
   * - pilot state and estimate at ``pf_adapt`` (``AT_RECORD``)
     - 36
     - ``pf_frame_t`` from ``pf_pilot``, ``f_b`` from ``pf_foe_est``
   * - egress queue write (``AT_EGRESS``)
     - 41
     - descriptor, LLR fields, count, lock
   * - record leaves ``pf_adapt`` (``UPDATE_AT``)
     - 46
     - ``pf_update_t``
   * - latest record write (``UPDATE_DEADLINE``)
     - 48
     - ``pf_update_t``

``LAT_FOE`` is 6 and ``LAT_FOE_EST`` is 26. The egress ownership delay
``EGRESS_OWN_DELAY`` is ``AT_EGRESS + 1`` = 42.

Update loop
~~~~~~~~~~~

A context's groups are fixed within a generation, because only a commit
that changes ``groups`` moves them and that commit restarts the context.
Group ``g`` holds slots ``g``, ``g+8``, ``g+16`` and ``g+24``, so a context
with ``k`` groups owns exactly ``k`` slots in any 8 consecutive cycles, and
block ``n + M*k`` is issued at least ``8*M`` cycles after block ``n``. With
``D = M*groups`` the loop is therefore ``8*M`` cycles long on every share,
counted from the issue of a source block to the earliest issue of its
target. ``M`` (``UPDATE_PERIODS``) is 6, which gives 48 cycles and ``D``
from 6 to 48 blocks.

``M`` is the smallest number of 8-cycle periods that covers the latency
from the issue to the record leaving ``pf_adapt`` (``UPDATE_AT`` = 46).
Five periods would give 40 cycles. ``UPDATE_DEADLINE`` equals the loop
length, so a record may reach the store in its target's issue cycle, and
the store forwards it into the target's tag copy (context store). A static
check in ``pf_adapt`` ties ``UPDATE_AT`` to ``UPDATE_DEADLINE``.

Two choices keep the loop this short. The delay counts 8-cycle periods, not
whole 32-cycle rounds. And of the frequency estimator only the phase ramp,
the phase accumulator and the derotation (``pf_foe``, 6 cycles) sit between
the FFE and the phase search. The statistic, the average and the CORDIC
(``pf_foe_est``) run beside the loop from the FFE output before derotation.
Their result for a block ``n`` that ends a period rides in that block's
record and applies from block ``n + D``, like the taps and the frame copy. The
statistic never sees the derotation, so the estimate is feed-forward and the
lag of ``D`` to ``D + U - 1`` blocks is a pure delay on it, which adds no
loop around the estimator. The phase search tracks what the lagging
frequency leaves.

Context store
-------------

The context store keeps the stored taps, the FFE tail, the applied
frequency, the frame copy and the frame position of every context in flops.
Up to ``PENDING`` records per context wait beside them, with their tags
(valid, target, generation) and frame states in flops and their deltas and
frequencies in a RAM.
Consecutive blocks of one context can be issued in consecutive cycles, so
every read-modify-write of this state closes in one stage, and the stage
before it receives the result of the block one cycle ahead by forwarding.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - ``t0 + 1``
     - tag
     - copy the context's pending tags and read pointer
   * - ``t0 + 2``
     - check
     - compare the head tag with the block, pop or flush, start the delta
       read, and read the context's taps and tail
   * - ``t0 + 3``
     - merge
     - add the delta to the taps with saturation, write taps and tail back
   * - ``t0 + 4``
     - output
     - descriptor, extended samples and multiplier taps to the FFE

Three forwarding paths keep the state exact:

- The check stage takes the read pointer and the popped or flushed entries
  of the block checked in the previous cycle when it has the same context,
  because the tag copy was made before that pop.
- The tag copy takes the record pushed in the same cycle when it has the
  block's context, because that push can be the block's own record.
- The taps and tail read in the check stage take the merge result of the
  block one cycle ahead when it has the same context. Every block writes its
  taps back, changed or not, so the forwarded value is always the current
  one.

A block two or more cycles behind reads the registers after the write and
needs no forwarding.

Each pending entry also holds the frame state (in its tag) and the
frequency (beside the delta in the RAM) that its record carries. Per
context the store keeps the applied frequency and the frame copy of the
last applied record, and the frame position of the next block,
``(cnt + P) mod N`` by one add and a conditional subtract. These are flops
read and written in the merge stage with the same forwarding as the taps. A
block that applies a record takes that record's frequency and frame state.
The store writes all three into the descriptor it hands to the FFE
(``freq``, ``frame`` and ``frame_pos``), so ``pf_foe`` derotates by a
frequency and the estimator's pilot mask reads a frame state formed ``D``
blocks or more before, like the taps.

The restart block takes the centre-spike taps, zero frequency and a frame
copy that is not locked, and writes them back as the context's state. The
blocks after it keep that state until the generation's first record
applies. A restart that replaced the state for its own block only would
leave the next blocks on the old generation's frequency and frame copy. The
restart block also starts from a zero tail and frame position zero, and
leaves its own tail and the next frame position like any block.

Records from ``pf_adapt`` are registered once before the push, so a record
written as late as its target's issue cycle is pushed in the cycle in which
that target copies its tags. The forwarded push covers this case, and a
write-to-issue distance of zero still applies. Pushes after the copy can
only target later blocks. Without the forwarding a record would have to be
written at least one cycle before its target's issue. In the engine a record
leaves ``pf_adapt`` at ``t0 + 46`` and its target issues at ``t0 + 48`` at
the earliest, so the forwarded case arises only in the store's unit
testbench and its formal harness. We keep it as margin for the adaptation's
stages. A static check in the store ties ``UPDATE_DEADLINE`` to the spacing
of ``8*M`` cycles.

A restart block clears every pending record of its context, whatever the
tags hold, and a record whose generation is not the one last checked for
its context is dropped on arrival. A record is pushed at most
``UPDATE_DEADLINE + 1`` = 49 cycles after its source's issue (47 in the
engine), and a generation changes at most once per round, so the 4-bit generation cannot wrap between a record's source and its
push. A context that issues no block through sixteen or more generation
changes therefore cannot meet an old record with a matching generation,
because its restart block has flushed the ring before any record of the new
generation arrives.

The pending deltas of all contexts share one RAM of ``CONTEXTS * PENDING``
entries, addressed by context and slot. Each context's slots form a ring
with a read and a write pointer of ``log2(PENDING)`` bits and a valid bit per
slot. Records are pushed in the order of their sources, so targets increase
around the ring from the read pointer, and the head is the only entry a
block can match. With ``U * PENDING >= D`` at most ``PENDING`` records wait,
and a push into a valid slot is an assertion failure. Every period end
forms a record whatever ``adapt_en``, so a due record that is missing when
its target is checked is an assertion failure as well.

The unit testbench and the formal harness both include a record written in
its target's issue cycle, the forwarded case.

Frequency estimator
-------------------

The estimate is formed by ``pf_foe_est`` beside the tap loop and applied by
``pf_foe`` inside it. ``pf_foe_est`` takes the descriptor and the FFE
outputs at ``AT_FOE`` and presents ``f_b`` of every block with its valid bit
and context ``LAT_FOE_EST`` = 26 cycles later, at ``AT_RECORD``. That is the
cycle in which ``pf_pilot`` presents the frame state of the same block, and
``pf_adapt`` puts both into the record when the block ends a period. The
engine asserts that the two outputs carry the same block.

Derotation
~~~~~~~~~~

``pf_foe`` runs in ``LAT_FOE`` = 6 stages, counted from ``AT_FOE``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - phase ramp ``(k+1)*g`` of every lane, from ``g`` = the descriptor's
       ``freq`` when ``foe_en`` is set and 0 otherwise
   * - 1
     - per-context phase accumulator (one add, zero for a restart block)
       and the lane phases
   * - 2 to 5
     - derotation (``pf_rotate``) of the FFE outputs, which reach the
       rotators through two registers

The accumulator keeps the phase already advanced by the block's own ramp,
``Phi + P*g``, which is the phase of the block's last lane. The next block
of the context then adds only its ramp, so the loop holds one add and
closes in stage 1 without forwarding. ``pf_foe_ramp`` holds the ramp, the
accumulator and the line that delays the lane phases by ``ROTATE_LAT`` to
``phi_o``. ``pf_foe`` connects it, the two symbol registers, the ``2P``
derotators and a descriptor line of ``LAT_FOE`` stages.

The frequency comes with the descriptor from the context store, so the FFE
outputs need no delay line while an estimate is formed. Two registers
bring them level with the lane phases, and the unit holds no RAM.

Estimate
~~~~~~~~

``pf_foe_est`` runs in 26 stages (``LAT_FOE_EST``), counted below from
``AT_FOE``. The unit registers its inputs, because a unit is laid out alone
with 40% of the period spent outside each port. Each stage holds at most one
multiply, and each product is registered before the stage that sums, rounds
and saturates it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - input registers, with ``re + im`` and ``re - im`` of every symbol;
       read and write of the context's last symbols
   * - 1
     - three products per lane for ``y * conj(e)``, each cut into three
       pieces of its 13-bit factor; the squares of every symbol's
       components and of the context's last symbol; ``L^2``
   * - 2
     - ``v``: sum of the pieces, rounding and saturation; ``|y|^2`` of every
       symbol; the ring bounds ``6 L^2`` and ``14 L^2``
   * - 3
     - square products of ``v``; ``v`` delayed; the ring flag of every
       symbol (inner or outer)
   * - 4
     - ``w``: rounding and saturation, or for DP-BPSK ``sat(v_x + v_y)`` in
       the first polarization and zero in the second; the outer-pair flag
       from ``|v|^2``; the ring-pair flag
   * - 1 to 3
     - pilot lane mask from the descriptor's frame state (``pf_foe_mask``)
   * - 5
     - square products of ``w``, or zero for a DP-8-QAM outer pair, a
       DP-16-QAM pair with a middle-ring point and a pilot lane
   * - 6
     - ``q``: rounding and saturation
   * - 7
     - partial sums over eight lanes of both polarizations
   * - 8
     - block statistic; the context's average is read, and the one-hot
       selects of its shift are formed from ``foe_alpha``
   * - 9
     - average loop and block count, written back to the context's state;
       the mean's shift, for DP-16-QAM from the count; the DP-8-QAM
       warm-up flag (fewer than 64 blocks), from the registered count
   * - 10
     - mean (the average shifted down and rounded), its zero flag, and the
       CORDIC's pre-rotation signs and folded operands
   * - 11 to 24
     - CORDIC, one iteration per stage
   * - 25
     - frequency from the angle, zero for a DP-8-QAM block with the
       warm-up flag; output registers

The first product uses three multiplies in place of four, with
``re = e.re*(y.re + y.im) - y.im*(e.re - e.im)`` and
``im = e.re*(y.re + y.im) - y.re*(e.re + e.im)``. Each input bit then reaches
two multipliers, not four, and the pieces keep every carry chain short
enough for the stage. The outer-pair flag adds the two square products of
``v`` and tests the bits from 2^19 up, beside the rounding of ``w``. DP-BPSK
takes its square in the same stage from the pair sum, so the summing stages
are shared by all formats.

The ``v``, ``w`` and ``q`` stages each add their products and the rounding
half in a carry-save row and one add. The add is split in two halves, with
the upper half formed for both carries of the lower half. Both shifts are
saturated side by side, and a format flag registered a stage ahead picks
one. Written as plain adds, these stages were built as ripple chains
wherever the synthesis tool's own estimate showed spare time, and its timing
report is 100 to 230 ps more pessimistic than that estimate. The product
``re*im`` of ``v`` and of ``w`` is registered as two products, one for each
half of ``im``, because the whole product from the ``v`` register was the
unit's worst path.

Two per-context recurrences close in one stage each: the last symbols in
stage 0 and the average with its saturating block count in stage 9. The
average is read in stage 8. When the block one cycle ahead is in the loop
with the same context, its result has not been written back yet, so the
read register takes that block's sum instead. The average keeps
``foe_alpha`` fraction bits on 34 bits, and its loop holds the shift, one
carry-save row and a carry-select add. The shift takes two levels of one-hot
selects (``foe_alpha`` modulo 4 and divided by 4) from their own registers.
Its rounding bit (bit ``foe_alpha - 1``, from a third one-hot register)
enters as the carry-in of the carry-save row, in place of the constant 1 of
the negation, so rounding adds no adder to the loop.
A zero mean forces the angle to 0 through a flag that travels beside the
CORDIC stages.

The pilot lane mask takes the frame copy and the frame position from the
descriptor, where the context store put the frame state of the last applied
record. Stage 1 forms ``qp - frame_pos``, stage 2 forms ``d`` and
``d - N`` side by side with one add or subtract each, and stage 3 marks lane
``k`` when ``k - d`` or ``k - (d - N)`` is 0, 1 or 2 and the copy is
locked, so no compare with ``N`` and no divide is needed. A block holds at
most one pilot pair because ``P`` is below the shortest period, which a
static check ties. The mask joins the DP-8-QAM and DP-16-QAM pair masks in
zeroing the square products of stage 5.

The vectoring CORDIC folds the pre-rotation into its first iteration. After
the pre-rotation ``X`` is ``|x| + |y|`` and ``Y`` is ``+-(|y| - |x|)``,
which are single sums of the inputs with their signs in the operands and
carry-ins. The signs and the sign-folded operands (the ones' complement of
a negative input) are registered in stage 10, so every later stage holds
one iteration. Stage 25 shifts the angle by the block's format, gives 0 for
a DP-8-QAM block of the first 64 of its generation, and does not look at
``foe_en``, because the record carries the estimate whatever
``foe_en`` and ``pf_foe`` applies the gate.

The estimator is split into modules of its own, so that each can be
synthesized and laid out alone at the min build. ``pf_foe_est`` connects the
instances below and a descriptor line of ``LAT_FOE_EST`` stages held in
``pf_foe_desc_line``, which brings out only the fields of the stages that
the instances read, and the last stage. The line can then be laid out alone
with few ports.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Stages
     - Work
   * - ``pf_foe_input``
     - 1
     - 0
     - input registers with the factor sums, the context's last symbols
   * - ``pf_foe_rings``
     - 1
     - 1 to 3
     - ``|y|^2``, ring bounds and ring flags of the ``P + 1`` symbols of
       each polarization
   * - ``pf_foe_lane``
     - ``P``, one per symbol
     - 1 to 6
     - ``v``, ``w`` and ``q`` of both polarizations, the DP-8-QAM and
       DP-16-QAM pair masks
   * - ``pf_foe_mask``
     - 1
     - 1 to 3
     - pilot lanes of a pilot-masked block
   * - ``pf_foe_average``
     - 1
     - 7 to 10
     - partial sums, block statistic, average loop, rounded mean, and the
       lines of its zero flag and of the DP-8-QAM warm-up flag
   * - ``pf_cordic``
     - 1
     - 10 to 24
     - angle of the mean

Every format-dependent choice is made from the descriptor of the stage that
uses it (``desc.cfg.format``):

.. list-table::
   :header-rows: 1

   * - Stage
     - DP-BPSK
     - DP-QPSK
     - DP-8-QAM
     - DP-16-QAM
   * - ``v`` rounding shift
     - 6
     - 6
     - 6
     - 8
   * - ``w`` and ``q`` rounding shift
     - 9
     - 9
     - 9
     - 11
   * - summed value
     - ``W`` of ``v_x + v_y``
     - ``q``
     - ``q`` of inner pairs
     - ``q`` of inner and outer ring pairs
   * - frequency from the angle
     - ``a >>> 1``
     - ``a >>> 2``
     - ``a >>> 2``
     - ``a >>> 2``

Phase search
------------

``pf_bps`` holds the descriptor line and connects the modules below, and has
no logic of its own. Each module is laid out as a piece of its own. The
stages count cycles from the unit's input, and ``LAT_BPS`` is 16.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Work
   * - ``pf_bps_dist``, one per polarization
     - 0 to 5
     - test-phase rotations, decision distances, sub-block sums, DP-8-QAM
       outer-pair flags and inner counts
   * - ``pf_bps_window``
     - 5 to 6
     - per-context window tail, window sums, window pair flags cleared
       where more than six decisions are inner
   * - ``pf_bps_argmin``, one per polarization and sub-block
     - 6 to 9
     - best test phase, whether its partner a quarter turn away comes
       within the tie margin, and its pair flags and lower twin test phase
   * - ``pf_bps_unwrap``
     - 9 to 11
     - DP-8-QAM landing of each sub-block from every test phase (best,
       partner, twin or hold) registered a cycle ahead, the chain of
       sub-blocks from every test phase, per-context unwrap picked by its
       test phase, phase index
   * - ``pf_bps_theta``
     - 0 to 15
     - lane phase line, phase of the adapted symbols and its delay
   * - ``pf_bps_delay``
     - 0 to 11
     - input register, symbol delay lines
   * - ``pf_rotate``, one per symbol
     - 11 to 15
     - derotation
   * - ``pf_bps_feed``
     - 15 to 16
     - decisions (``pf_bps_decide``), output registers of the symbols and
       of the adaptation feed

Every module starts at the unit's input or at registers of another module,
and ends at its own registers. The one exception is the phase index, which
leaves ``pf_bps_unwrap`` through a select between the quarter-turn and
half-turn shifts of the unwrap register. The select is driven by a flag that
is registered with the unwrap, so the rotator's table lookup and the phase
sum of ``pf_bps_theta`` start from registers and one select.
``pf_bps_decide`` has no clock and sits in ``pf_bps_feed``.

``pf_bps_dist`` rotates every symbol by the ``PHASES`` quarter-turn test
phases with constant phasors. The half-turn test phases are twice as far
apart. We do not build them separately, because each one is either a
quarter-turn test phase or an even one turned by a further quarter turn,
which only exchanges the real and imaginary parts and negates one of them.
Half-turn test phase ``b`` uses these sources:

.. list-table::
   :header-rows: 1

   * - ``b``
     - Source test phase
     - Real part
     - Imaginary part
   * - below ``PHASES/4``
     - ``2b + PHASES/2``
     - ``-im``
     - ``re``
   * - ``PHASES/4`` to ``3*PHASES/4 - 1``
     - ``2b - PHASES/2``
     - ``re``
     - ``im``
   * - ``3*PHASES/4`` and above
     - ``2b - 3*PHASES/2``
     - ``im``
     - ``-re``

A negated part is rounded from its own negated sum, because rounding half up
does not commute with negation. The rounding constant sits inside every sum,
so the stage holds one carry-propagate add, a saturation and the format
select.

The products with the constant phasors take two stages before that sum.
Every symbol part is registered at the unit's input together with its
multiples ``3z``, ``5z`` and ``7z``, each one add from the port. A product
with a phasor part is then a sum of at most four shifted multiples, chosen
by the radix-16 digits of the constant (each from -8 to 7), and it is
registered. Test phases ``b`` and ``PHASES - b`` turn by opposite angles, so
the ``PHASES/2 + 1`` angle magnitudes give every product, and the sign of
the sine is applied in the sum. With the plain products of one input
register, each symbol bit drove every multiplier of its lane and the stage
missed the clock by 488 ps (``make synth-unit UNIT=pf_bps``).

The distance stage does not form the decision. The decision has the sign of
the value, so ``|x - d(x)|`` equals ``||x| - m|``, where ``m`` is ``L``,
``3L`` (four-level axes above ``2L``) or 0 (the imaginary part of DP-BPSK).
Each candidate difference is one add of the value's ones' complement with
its sign as carry-in, and both signs of it are formed side by side. The
decisions of the adaptation feed (``pf_bps_decide``) take ``3L`` only on the
four-level axes, the in-phase axis of DP-8-QAM and both axes of DP-16-QAM,
and the imaginary decision of DP-BPSK is zero.

The symbols wait for the phase estimate in one delay line per polarization
and sub-block. Each line is small enough to be built from flops, which costs
about 27,000 registers in the default build. One line across the block maps
to RAM macros, and its address nets then reach all 34 of them unbuffered.
Separate pointers per line do not help, because synthesis merges the
identical pointer registers.

The window tail and the unwrap each close in one stage, so they need no
forwarding. The phase index drives the rotator's table lookup directly,
without a register of its own.

The derotation uses ``pf_rotate``, which the frequency estimator and the
adaptation engine share. It takes ``ROTATE_LAT`` = 4 cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 1
     - phasor table lookup
   * - 2
     - products, each split at the middle of the phasor component into a
       low half (6 bits, unsigned) and a high half
   * - 3
     - the four halves of each output part and the rounding half summed
   * - 4
     - shift by ``TRIG_SHIFT`` and saturation

A whole product in one stage missed the clock by up to 114 ps
(``make synth-unit UNIT=pf_adapt``). The halves give the same sum, so the
result is unchanged. Each product also has a phasor register of its own,
because synthesis merges equal registers and a shared one drove too many
multipliers. The rotator keeps the cosine and sine and their negations, and
the lanes of a sub-block, which share one angle, each add their own
``OFFSET`` (the lane index in the sub-block) to the stored components. The
sum takes ``OFFSET`` times the input back out, so the result is exact.

The DP-8-QAM rules make a sub-block's step depend on the test phase that
the unwrap stands on, and a chain of sub-blocks behind the context's state
missed the clock by 86 ps (``make synth-unit UNIT=pf_bps_unwrap``). So the
landing and wrap of every sub-block are registered for every test phase it
can start from, the chain runs for every start, and the loop only picks one
result by a one-hot decode of the state's test phase and adds its turns.
The other formats land on their best test phases, so the state only sets
the turns of their first step.

The unwrap keeps ``u - PHASES/2`` modulo ``4*PHASES`` for every format. The
phase index is that value shifted up by ``log2(256/PHASES)`` for the
quarter-turn formats and by one bit more for the half-turn formats, and the
bit that falls off is a whole turn.

Unit ports
----------

Every unit has ``clk_i`` and ``rst_ni`` (the synchronized reset). Arrays
indexed by context are ``[CONTEXTS-1:0]``.

``pf_ingress``:

- ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i`` (``in_block_t``),
  ``s_axis_tdest_i``
- ``accept_i[c]`` context ``c`` holds groups and is not draining
- ``flush_i[c]`` drop the FIFO contents of ``c`` (pulse at a round start)
- ``level_o[c]`` (3 bits) FIFO occupancy, registered, so a beat written in a
  cycle is not counted before the next
- ``head_seq_o[c]`` sequence number of the head block of ``c``
- ``pop_i``, ``pop_ctx_i`` remove the head block (only when the level is not
  zero), data follows. The full test takes the pop and a flush of the same
  cycle into account, so a full FIFO whose head leaves accepts a beat. The
  beat is then written to the address read in that cycle, and the RAM returns
  the old word.
- ``pop_data_o`` (``in_block_t``) the popped block, ``LAT_INGRESS`` cycles
  after ``pop_i``
- ``drop_count_o[c]`` (3 bits) beats dropped or flushed this cycle
- ``bad_tdest_o`` pulse

``pf_sched``:

- ``req_i[c]`` (``pf_ctx_req_t``) pending commit and soft reset levels and the
  shadow configuration from ``pf_regs``
- ``commit_ack_o[c]``, ``reset_ack_o[c]`` pulses at the sample point, clearing
  the pending levels in ``pf_regs``
- ``level_i[c]``, ``head_seq_i[c]`` from ``pf_ingress``
- ``accept_o[c]``, ``flush_o[c]``, ``pop_o``, ``pop_ctx_o`` to ``pf_ingress``
- ``issue_o`` (``pf_desc_t``) the issued block, in the cycle of ``pop_o``
- ``owner_valid_o``, ``owner_ctx_o`` owner of the current slot (held or
  draining group), for egress ownership
- ``queue_empty_i[c]`` from ``pf_egress``, for the drain
- ``active_cfg_o[c]`` (``pf_cfg_t``), ``epoch_o[c]``, ``gen_o[c]``,
  ``keep_gen_o[c]`` (the oldest generation egress keeps),
  ``soft_reset_o[c]`` (pulse in the first cycle of a round that applied a
  soft reset),
  ``commit_pending_o[c]``, ``reset_pending_o[c]`` (sampled, not yet applied),
  ``draining_o[c]``
- ``slot_o``, ``round_o`` (24 bits), ``group_owner_o[g]`` (4 bits),
  ``group_held_o``, ``group_draining_o``
- ``underrun_o[c]``, ``commit_reject_o[c]`` pulses

``pf_ctx_store``:

- ``issue_i`` (``pf_desc_t``) at 0, ``block_i`` (``in_block_t``) at 2
- ``update_i`` (``pf_update_t``) the record from ``pf_adapt``, at the latest
  in its target's issue cycle
- ``desc_o``, ``ext_o`` (``ext_block_t``), ``taps_o`` (``taps_t``) at
  ``AT_FFE``, with the descriptor's ``freq``, ``frame`` and ``frame_pos``
  filled in

``pf_ffe``: ``desc_i``, ``ext_i``, ``taps_i`` at ``AT_FFE``; ``desc_o``,
``y_o`` (``sym_block_t``) at ``AT_FOE``.

``pf_foe``: ``desc_i``, ``y_i`` at ``AT_FOE``; ``desc_o``, ``z_o``
(``sym_block_t``), ``phi_o`` (``lane_phase_t``) at ``AT_BPS``.

``pf_foe_est``: ``desc_i``, ``y_i`` at ``AT_FOE``; ``valid_o``, ``ctx_o``
and ``freq_o`` (``phase_t``, ``f_b`` of the block) at ``AT_RECORD``.

``pf_bps``: ``desc_i``, ``z_i``, ``phi_i`` at ``AT_BPS``; ``desc_o``, ``s_o``
(``sym_block_t``), ``feed_o`` (``pf_dd_feed_t``) at ``AT_PILOT``.

``pf_adapt``:

- ``ffe_desc_i``, ``ffe_ext_i`` at ``AT_FFE``
- ``y_desc_i``, ``y_i`` at ``AT_FOE`` (the FFE outputs)
- ``feed_desc_i``, ``feed_i`` at ``AT_PILOT``
- ``frame_i`` (``pf_frame_t``) and ``freq_i`` (``phase_t``) at
  ``AT_RECORD``, the pilot state that the block leaves behind and its
  frequency estimate, put into the record of a block ending a period
- ``update_o`` (``pf_update_t``) at ``t0 + UPDATE_AT``, one record for
  every period end, with a zero delta when ``adapt_en`` is clear
- ``dd_mode_o[c]`` the last block of ``c`` was past CMA mode (``LIVE`` bit 3)

``pf_pilot``: ``desc_i``, ``s_i`` at ``AT_PILOT``; ``desc_o``, ``w_o``
(``sym_block_t``, stream X in index 0), ``pilot_mask_o`` (``P`` bits),
``lock_o`` and ``frame_valid_o``, ``frame_ctx_o``, ``frame_o``
(``pf_frame_t``, the state after the block's last lane, ``qp`` zero when not
locked) at ``AT_DEMAP``, which equals ``AT_RECORD``; ``locked_o[c]``,
``swapped_o[c]``, ``lock_acquired_o[c]``, ``lock_lost_o[c]``,
``slip_o[c]``.

``pf_demap``: ``desc_i``, ``w_i``, ``pilot_mask_i``, ``lock_i`` at
``AT_DEMAP``; ``desc_o``, ``llr_o`` (``OUT_DATA_W`` bits), ``count_o``,
``lock_o`` at ``AT_EGRESS``.

``pf_egress``:

- ``desc_i``, ``llr_i``, ``count_i``, ``lock_i`` at ``AT_EGRESS``
- ``owner_valid_i``, ``owner_ctx_i`` from ``pf_sched``, delayed inside by
  ``EGRESS_OWN_DELAY``
- ``keep_gen_i[c]`` from ``pf_sched``: arriving blocks older than it are
  dropped
- ``soft_reset_i[c]`` from ``pf_sched``: the blocks queued at the pulse are
  dropped at the head
- the ``m_axis_*`` ports of the top
- ``queue_empty_o[c]``, and the registered events ``overflow_o[c]``,
  ``reset_drop_o[c]`` (2 bits) and ``transfer_o[c]``

``pf_regs``:

- the APB ports and ``irq_o`` of the top. ``irq_o`` is a flop, one cycle
  behind ``IRQ_PENDING``. The read and error flags of an access are held
  while its access phase waits for ``pready_o``, so an access held across the
  global reset completes after it.
- ``req_o[c]``, ``commit_ack_i[c]``, ``reset_ack_i[c]``
- ``active_cfg_i[c]``, ``live_i[c]`` (``pf_ctx_live_t``)
- ``event_i[c]`` (``pf_ctx_event_t``), ``bad_tdest_i``
- ``slot_i``, ``round_i``, ``group_owner_i``, ``group_held_i``,
  ``group_draining_i``

FFE
---

``pf_ffe`` only connects its parts: the input registers (``pf_ffe_input``),
one ``pf_ffe_lane`` per output symbol and a descriptor line
(``pf_desc_line``) of ``LAT_FFE`` stages. The FFE holds no per-context state.
Taps and the extended samples come with the block from ``pf_ctx_store``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input registers: the samples as radix-4 Booth digits, and the taps,
       one copy per group of lanes
   * - 2
     - the partial products of the four products of each tap (both inputs,
       real and imaginary parts), reduced by full adders to a sum word and a
       carry word
   * - 3
     - the ``2*TAPS`` words of the terms and one constant reduced by full
       adders to two words
   * - 4
     - the final add into the 28-bit accumulator
   * - 5
     - shift by ``FFE_SHIFT`` and saturation to 12 bits
   * - 6
     - padding

No carry-propagate adder follows a product in the same cycle. Stages 2 and 3
are trees of full adders written out in the RTL, and the only carry chain of
the datapath is the add of stage 4, which starts and ends at a register.

Booth digits
~~~~~~~~~~~~

Each 8-bit sample component is recoded ahead of the input register into four
radix-4 Booth digits from -2 to 2, each held as three bits (``neg``, ``two``,
``one``, ``booth_digit_t`` in ``pf_ffe_pkg``). A digit of 0 may carry
``neg``, which the rows below handle as -0. The product ``h.im * -x.im`` of
the real part takes the digits of ``x.im`` with every ``neg`` inverted.

Row ``j`` of a product is the tap or twice the tap (13 bits), inverted when
``neg`` is set, shifted left by ``2j``. The missing +1 of an inverted row is
placed in a free column of the next row, below its lowest bit, and that of
the last row in a word of its own. The sign bit of every row is inverted, so
that the rows are unsigned and need no sign extension. This leaves a weight of
``-2^12 * 4^j`` for each row, which is added back as a constant.

A term is then 16 rows and four words of one bit, 20 in all, below ``2^22``.
Full adders reduce them in queue order, each taking the next three words and
appending its sum and carry, which gives the seven levels of a Wallace tree.
The sum and carry word of every term (22 bits each) are registered.

Stage 3 reduces the ``2*TAPS`` words of each output component and one
constant, the rounding half less the sign weights of all rows, in the same
way at 28 bits, modulo ``2^28``. The exact sum fits in 26 bits, so the final
add gives the accumulator of the specification, and the result is bit-exact.

Lane groups
~~~~~~~~~~~

The lanes form groups of four (``FFE_GROUP_LANES``). Each group has its own
copy of the taps and of the digits of the ``TAPS + 6`` samples that its
lanes read, so that no input register drives more than one group. The copies
are equal registers, and synthesis joins equal registers unless they carry
the ``keep`` attribute, which ``pf_ffe_input`` sets on them. In the netlist
of ``make synth-unit UNIT=pf_ffe`` all eight copies are present, and
``make ffe-groups`` traces the netlist forward from each of their 14,976
register bits and finds only registers of that group's own lanes.

Timing
~~~~~~

The unit alone meets 425 MHz with 672 ps to spare, in 1,319,161 cells and
196,407 um2 (``make synth-unit UNIT=pf_ffe``). The worst path is the final
add of stage 4, which synthesis builds as a ripple chain. By the synthesis
tool's own layout estimate the latest path runs from a group's digit register
into the term registers of stage 2.

The form before this one left the sum of each tap's four products to
synthesis as a complete add behind the multipliers, which it built as a ripple
chain. It missed by 85 ps in 1,030,909 cells and 150,924 um2, and five
variants of it (a complex product per stage, negated samples for output Y,
each real product in its own stage, a kept window register per lane, the
products split at the middle of the sample) did not meet either. The
carry-save form costs about 30% more area, mostly in the full adders of the
two trees and in the registered sum and carry words of stage 2.

Pilot unit
----------

``pf_pilot`` runs the lock state machine of the specification for all
``P`` lanes of a block in one cycle. The symbols and the descriptor are
registered at the input, and the three stages below follow. Two per-context
recurrences are kept apart, so that each closes in its own stage:

- Stage 1 holds the frame counters and the hunt table. The table stores, by
  symbol time, the sector pair of each lane and the run of hits (the pair
  equal to the pair one period earlier), saturating at ``LOCK_HITS``. Both
  depend on the input stream alone. Stage 1 also reads the lock state of the
  block's context.
- Stage 2 holds the lock state update and its write. The state is HUNT,
  VERIFY or LOCKED, the pilot position, swap, rotations, slip candidates,
  the bad-frame count and a first pilot waiting for its pair in the next
  block.
- Stage 3 swaps and rotates the streams lane by lane and registers the pilot
  mask and the lock bit.

The lock state is read a stage ahead of its update, so that the context
select is outside the loop. One context can own every slot, so the block one
cycle ahead may be of the same context, and it writes its state only at the
end of the cycle in which the next block reads. Stage 1 flags such a block,
and stage 2 then takes the state of the block ahead from a register on the
update's output instead of the read. A restart takes the initial state in
stage 1. The context of the read is decoded at the input into a register of
its own, because the context that selects the frame counters and the table
is already heavily loaded.

Every bit of the pilot positions and of the hunt count feeds a compare in each
of the ``P`` lanes. We make these compares against both the read and the
forwarded state and select only their results, because a select on the
state itself drives those loads from one gate. The lanes of a block hold
distinct positions, so at most one lane matches each pilot, and the pilot
quadrants and the second pilot's lane are selected with AND-OR logic instead
of a priority chain.

The frame count of the block's context is compared against a wrap point
per lane (``pilot_period - k``), registered from the input descriptor a
stage ahead with the offset ``k - pilot_period``, so that stage 1 holds a
compare and two adds side by side instead of an add, a compare and a
subtract in a row. The frame read takes a context select decoded a stage
ahead that a restart clears, and each group of eight lanes reads the hunt
table through its own copies of the context select and of the read row,
held one-hot. A block right behind one of its own context takes the row
after that block's, because the frame state is written only at the end of
the cycle. The pilot positions that the stage-2 compares read are copied
per group of eight lanes as well. The copies are equal registers and carry
the keep attribute, without which synthesis joins them.

The unit alone meets 425 MHz with 151 ps to spare, 94,712 cells and
15,278 um2 (``make synth-unit UNIT=pf_pilot``). The worst path is then the
forwarded state select in the stage-2 lock loop. Before the wrap points and
table copies the unit missed by 232 ps at the lane positions. The forms we
tried on the way to the stage-1 state read, each measured with the same
target, were slower:

.. list-table::
   :header-rows: 1

   * - Form
     - Worst setup slack
   * - state read in stage 2
     - -47 ps, the state select into the loop
   * - state read in stage 1 with the stage 1 context
     - -52 ps, forwarding select into the loop
   * - as above, with the read decoded at the input
     - +17 ps, forwarding select into the loop
   * - compares on both states, priority pilot selects
     - +4 ps, forwarded pilot position into the loop
   * - state selected first, AND-OR pilot selects
     - -64 ps, frame position sum in stage 1

Synthesis of this unit moves by more than 100 ps between small changes of
the logic. The last row shows it for the frame position sums, which none of
these forms changed.

A score of the specification counts hits at one frame position in
consecutive HUNT frames, and every position is new in the first HUNT frame.
A score therefore reaches ``LOCK_HITS`` exactly when the last ``LOCK_HITS``
hits at that position are all set and HUNT has run ``LOCK_HITS`` frames. We
keep the hit run in stage 1 and only a count of the HUNT lanes still to go
(``hunt_left``) in the lock state. A lane may lock when its run is full and
``hunt_left`` is at most its lane index. Entering HUNT sets ``hunt_left`` to
``LOCK_HITS*N`` less the HUNT lanes already processed in that block, and
every later HUNT block takes ``P`` off, stopping at zero.

The pilot position is the locking lane's position, or the position of the
lane before it when that lane's run reached ``LOCK_HITS-1``. Stage 1
registers this flag for every lane, from the run of the lane before it. For lane 0 the flag and the
position come from the previous block's last lane, which the frame state of
the context keeps. A data position just before the pilot whose random hits run
that long sends VERIFY to a wrong pair, which costs one more hunt. Seven
hits in a row have probability ``16^-7`` in the quarter-turn formats and
``4^-7`` in the half-turn ones, so this is rare.

A run only counts once ``LOCK_HITS`` frames of the current generation have
hit, so entries of an older generation are never used. The table is still
reset, because a run counted up from an unknown entry would stay unknown in a
four-state simulation. The table spans ``PERIOD_MAX`` symbols, so the entry
one period back is always present.

The sector is the quadrant for DP-QPSK and DP-16-QAM and the sign of the
in-phase part (0 or 2) for DP-BPSK and DP-8-QAM, taken from the block's
configuration snapshot. The rest of the state machine is the same for every
format, because half-turn sectors make every rotation and slip 0 or 2.

Demapper
--------

``pf_demap`` has five stages and no per-context state.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - input register
   * - 2
     - the metrics of the block's format: ``x``, ``y``, ``g0`` and ``g1``
   * - 3
     - metrics times ``llr_scale``, and the LLR count from the number of
       non-pilot lanes
   * - 4
     - shift and saturation to 5-bit or 4-bit codes, pilot lanes squeezed out
       by a slot select registered in stage 3, and the fields packed for
       the format
   * - 5
     - output register

A block holds at most two pilot lanes, so output slot ``j`` takes lane ``j``,
``j+1`` or ``j+2``. The choice is formed in stage 3 from the pilot mask and
registered as three select bits per slot, with the count of pilots ahead of
each lane as a log-depth scan, because a running count across the block and
the select behind it missed the clock in stage 4. The unit alone then meets
425 MHz with 280 ps to spare (``make synth-unit UNIT=pf_demap``).

Egress
------

``pf_egress`` holds ``EGRESS_DEPTH`` blocks per context. The LLRs of every
queued block sit in one RAM, and TUSER, generation and flushed mark sit in
flops. Each context also keeps the LLRs of its oldest block not flushed by a
soft reset in a head register, or takes them from the RAM output in the cycle
after a refill read, so that any context can present its head in any cycle.
A context that transfers reads its next block at once, and this is the only
refill read, so reads never wait for each other. An arrival goes to the head
register when only flushed blocks are queued ahead of it, so the block after
the last dropped one is held at once.

The owner of each egress cycle comes from the scheduler through a delay line
of ``EGRESS_OWN_DELAY`` cycles. The ready bits are registered (``ready_q``),
and the choice of the beat uses only registers:

- the contexts with a block at the head and ``ready_q`` high are eligible;
- the owner is first among them, then the contexts after the last
  round-robin grant in order;
- with none eligible, the owner presents its head anyway.

The beat transfers when the live ready bit of the chosen context is high,
so ``m_axis_tready_i`` only reaches the queue pointers, the refill read
address and the event registers. The output mux is driven by the grant, and
no input reaches an output of the unit in the same cycle.

.. list-table::
   :header-rows: 1

   * - Path
     - Logic
   * - registers to ``m_axis_*``
     - head present, grant over ``CONTEXTS`` candidates, output mux
   * - ``m_axis_tready_i`` to registers
     - one AND per context, pointer and occupancy update, refill address
   * - ``desc_i`` to registers
     - arrival decode, full test, queue write, and the generation window
       into the pointers and the head register

The transfer, overflow and reset-drop events are registered before they
leave the unit, so the counters in ``pf_regs`` see each of them one cycle
after the queue change.

A soft reset drops a block in two ways. An arriving block is compared with
``keep_gen_i``, and a queued block is marked by the ``soft_reset_i`` pulse
and dropped once it reaches the head. ``pf_sched`` sets ``keep_gen`` to the
new generation on a soft reset. On a restarting commit it moves ``keep_gen``
forward together with the generation when the generation is already seven
ahead, so the distance stays between 0 and 7. A block reaches its queue 41
cycles after issue (``AT_EGRESS``), so it is at most two generations older
than the context, and the comparison over half the 4-bit range is exact:

- A block issued after the last soft reset is at most seven generations
  newer than ``keep_gen`` and is kept.
- A block issued before it is one to three generations older than
  ``keep_gen`` and is dropped.

``keep_gen`` moves without a soft reset only when no block of the older
generations can still be in flight. It never marks queued blocks, so a
stalled sink keeps its queued blocks across any number of commits.

Adaptation
----------

``pf_adapt`` sees each block three times: the FFE input at ``AT_FFE``, the
FFE output at ``AT_FOE`` and the phase search feed at ``AT_PILOT``, and it
takes the block's pilot state and frequency estimate for the record at
``AT_RECORD``. We keep only what the adapted lanes need (``TAPS`` input
samples per lane and input, one output symbol per lane and output) and
write it into two RAM delay lines that share one write pointer. They are
read back so that all three parts of a block meet in one pipeline. Its
cycles count from ``AT_PILOT``. Each read port counts its own pointer in
step with the write pointer, because an address formed by subtraction
fanned out to every macro tile and missed the clock.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - before 0
     - ring radii of the block, formed from the FFE input's descriptor and
       carried in the lane delay line
   * - 0
     - block index and period end
   * - 1
     - period count and mode, CMA radius in place of the rings in CMA mode
   * - 0 to 5
     - modulus errors (``pf_adapt_cma``) and decision-directed errors
       (``pf_rotate`` and one register) side by side
   * - 6
     - error of each output chosen by the mode
   * - 7
     - products with the input windows
   * - 8
     - sum over the adapted lanes, gradient bank read
   * - 9
     - accumulate into the context's gradient, bank write
   * - 10
     - step factor, ``2G`` and ``3G`` registered side by side
   * - 11, 12
     - half-step choice, shift by ``mu + 1``, rounding and saturation
   * - 13
     - orthogonality constraint, zero delta forced when ``adapt_en`` is
       clear, record register
   * - 14
     - record on ``update_o`` (``UPDATE_AT`` = ``AT_PILOT + 14`` = 46)

The pipeline is split into modules of its own, so that each can be
synthesized and laid out alone at the min build. ``pf_adapt`` holds no logic
of its own. It connects the modules below and the eight ``pf_adapt_cma``
instances, and carries the simulation checks that tie the three inputs, the
window read and the update to their cycles.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Cycles
     - Work
   * - ``pf_adapt_radii``
     - 1
     - ``AT_FFE`` to ``AT_FOE``
     - ring radii of the block's format and ``sym_level``
   * - ``pf_adapt_delay``
     - 1
     - before 0, 5
     - both delay lines with their pointers, the ring radii beside the lanes
   * - ``pf_adapt_ctrl``
     - 1
     - 0 to 14
     - descriptor line, period end, period count and mode, CMA radius, error
       choice flags, step size, update header
   * - ``pf_adapt_dd``
     - 1
     - 0 to 5
     - decision-directed errors and their eight forward rotators
   * - ``pf_adapt_grad``
     - 4, one per filter
     - 6 to 8
     - error choice, error and window registers, products, sum over the
       adapted lanes
   * - ``pf_adapt_bank``
     - 1
     - 8, 9
     - contribution register, gradient bank, forwarding and accumulate
   * - ``pf_adapt_step``
     - 1
     - 10 to 13
     - step factor, shift, rounding, saturation and orthogonality constraint

Every module starts at a register, so the port budgets of a piece laid out
alone fall on wiring or light logic. The window leaves the delay line from
the RAM's read register and is registered again in each filter. Each filter
also keeps its own copy of its output's error register. The copies cost
about 1,100 flops over a single set.

The period count and the mode of each context's current period are flops,
read and written in cycle 1. The restart block clears the count. At the
first block of a period the mode is decided there from the count and the
block's own ``cma_periods`` and ``rde`` and kept for the context, and the
other blocks of the period take the kept mode. It travels with each block as
three one-hot bits. The count advances at a period end only when the
block's ``adapt_en`` is set. Every period end forms a record, whatever
``adapt_en``, because the record also carries the frequency estimate and
the frame state that the store applies at ``n + D``. When the period's last
block has ``adapt_en`` clear, ``pf_adapt_ctrl`` raises a flag beside the
step and ``pf_adapt_step`` loads zero into the record's delta in cycle 13.
The errors, gradients and step run as usual, and the gradient bank still
empties at the period end. ``dd_mode_o`` is the flag of the last block of
each context.

One ``pf_adapt_cma`` per output and adapted lane forms
``sat(rnd(y*(R - m), 6), 16)`` against the nearest of three ascending radii
``R``. The radii are worked out once per block from the snapshot:

- In CMA mode all three are ``cma_radius``, so the choice has no effect.
- Otherwise they are the format's rings, ``(r*L*L) >>> 8``, with the list
  padded to three by repeating its last ring.

The rings depend only on the configuration, so ``pf_adapt_radii`` forms them
while the block is still in the FFE, from the descriptor that ``pf_adapt``
sees at ``AT_FFE``. It registers ``L``, squares it, forms the four rings as a
shift and at most one add of the square each, and picks the format's list,
one stage each, then waits until ``AT_FOE``. The list is written into the
lane delay line beside the block's lanes and read back with them in cycle 0.
The rings a block uses are therefore those of its own snapshot, also when a
commit or a soft reset changes ``sym_level`` or the format between two
blocks of a context. A check compares them with the block's descriptor in
every simulation. In cycle 1 the CMA radius replaces them in CMA mode, so no
product of configuration fields is left in the adaptation's own stages.
The list adds 57 bits to the lane line, whose 192 bits filled three macro
tiles, so it takes a fourth.

Formed from the phase search's descriptor, as ``r*L`` in cycle 0 and times
``L`` in cycle 1, the rings missed 425 MHz by 188 ps in the synthesis of the
whole min build (``make gate-synth``), where synthesis built their adders as
ripple chains.

Ring ``k`` is taken over ring ``k+1`` when ``2m <= rad(k) + rad(k+1)``, which
keeps the smaller ring on a tie. Because the radii ascend, the first ``k``
that passes is the nearest ring. The unit forms the gains against all three
radii and the two comparisons in one stage and picks the gain in the next.
The 12 by 20-bit product is cut into four 12 by 5-bit products, one for
each piece of the gain, which are registered. The last stage adds them with
the rounding half and saturates. With two products split at the middle of
the gain, the product stage missed the clock by 54 ps
(``make synth-unit UNIT=pf_adapt``), mostly in the fanout of the gain
register. Merging the gains and the choice into one stage to make room
missed by 19 ps, because synthesis then shared one subtractor behind the
choice. With four pieces no path of the unit is among the 20 worst of
``pf_adapt``.

The Y error is zero in CMA mode and, for DP-BPSK, in every mode. The same
condition replaces the Y rows of the update by the constrained copies of the
X rows in cycle 12. ``pf_adapt_ctrl`` registers the choice as two flags per
output (decision-directed error, no error), and each filter makes the choice
in front of its own error register. ``mu_dd`` and ``mu_dd_half`` apply in
decision-directed mode and ``mu_cma`` and ``mu_cma_half`` in CMA and
radius-directed mode.

The decision-directed error (12 bits) is sign-extended to the 16 bits of the
CMA and radius-directed error ahead of the choice. Each 16 by 8-bit gradient
product is formed as two products, one per half of the error, and the two
are added back in the lane sum, because the whole product missed the clock
by 59 ps. The step factor ``(2 + half)*G`` has a stage of its own: with the
shift by ``mu + 1`` in the same stage it missed by 24 ps, and folding the
rounding into the orthogonality stage to save the cycle missed by 3 ps. The
stage registers ``G`` and ``3G``, and the half step picks between ``2G`` and
``3G`` after the register, from a kept copy of the flag per tap. With the
pick ahead of the register, synthesis of the whole engine moved it in front
of the carry chain, behind the flag's buffer tree of about 6,000 loads. The
record therefore leaves at ``t0 + 46``, two cycles inside
``UPDATE_DEADLINE``. Two more stages in the adaptation would still fit,
and a third would need a seventh 8-cycle period in the loop and a longer
``D`` on every share.

The gradient bank holds one set of ``4*TAPS`` complex 34-bit accumulators
per context in flops. Blocks of one context can arrive back to back, so the
bank is read in cycle 8 and written in cycle 9, and the sum register of
cycle 9 closes the loop:

- A block of the same context one cycle ahead is still being added when the
  read happens. Its sum is taken from the sum register instead, or zero when
  it ended a period.
- A block two or more cycles ahead has written the bank before the read.
- The restart block starts from zero whatever was read.

The context select therefore drives the bank read a cycle before the adder,
and the adder sees only registered inputs and a two-way choice.

