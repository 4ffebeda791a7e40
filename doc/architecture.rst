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
                                             ^             |         |         |
                                             |             +---------+---------+--> pf_adapt
                                             +-------------------------------------------+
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
     - taps and pending updates, FFE tails
     - taps (flops), pending updates (RAM), tails (flops)
   * - ``pf_ffe``, ``pf_ffe_lane``
     - 2x2 butterfly, one lane module per output symbol
     - none
   * - ``pf_adapt``, ``pf_adapt_cma``
     - CMA, radius-directed and decision-directed errors, gradient
       accumulation, updates
     - accumulators, period count, mode
   * - ``pf_foe``
     - fourth-power frequency estimate, CORDIC, phase ramp
     - average, phase accumulator, last symbol
   * - ``pf_bps``
     - blind phase search and unwrap per polarization
     - last sub-block sums, unwrapped phase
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
   * - FOE input (``AT_FOE``)
     - 10
     - descriptor, FFE outputs
   * - BPS input (``AT_BPS``)
     - 30
     - descriptor, FOE outputs, lane phases
   * - pilot input (``AT_PILOT``)
     - 44
     - descriptor, BPS outputs, adaptation feed
   * - demapper input (``AT_DEMAP``)
     - 47
     - descriptor, streams, pilot mask, lock
   * - egress queue write (``AT_EGRESS``)
     - 51
     - descriptor, LLR fields, count, lock
   * - tap update written (``UPDATE_DEADLINE``)
     - at most 60
     - ``pf_update_t``

Block ``n + D`` of a context is issued at least ``32*R = 64`` cycles after
block ``n``, even when the context owns every slot. An update written by cycle
``t0 + 60`` is therefore in the pending store before its target is issued.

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
  zero), data follows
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
  ``keep_gen_o[c]`` (the generation started by the last soft reset),
  ``commit_pending_o[c]``, ``reset_pending_o[c]`` (sampled, not yet applied),
  ``draining_o[c]``
- ``slot_o``, ``round_o`` (24 bits), ``group_owner_o[g]`` (4 bits),
  ``group_held_o``, ``group_draining_o``
- ``underrun_o[c]``, ``commit_reject_o[c]`` pulses

``pf_ctx_store``:

- ``issue_i`` (``pf_desc_t``) at 0, ``block_i`` (``in_block_t``) at 2
- ``update_i`` (``pf_update_t``) from ``pf_adapt``
- ``desc_o``, ``ext_o`` (``ext_block_t``), ``taps_o`` (``taps_t``) at
  ``AT_FFE``

``pf_ffe``: ``desc_i``, ``ext_i``, ``taps_i`` at ``AT_FFE``; ``desc_o``,
``y_o`` (``sym_block_t``) at ``AT_FOE``.

``pf_foe``: ``desc_i``, ``y_i`` at ``AT_FOE``; ``desc_o``, ``z_o``
(``sym_block_t``), ``phi_o`` (``lane_phase_t``) at ``AT_BPS``.

``pf_bps``: ``desc_i``, ``z_i``, ``phi_i`` at ``AT_BPS``; ``desc_o``, ``s_o``
(``sym_block_t``), ``feed_o`` (``pf_dd_feed_t``) at ``AT_PILOT``.

``pf_adapt``:

- ``ffe_desc_i``, ``ffe_ext_i`` at ``AT_FFE``
- ``y_desc_i``, ``y_i`` at ``AT_FOE`` (the FFE outputs)
- ``feed_desc_i``, ``feed_i`` at ``AT_PILOT``
- ``update_o`` (``pf_update_t``) by ``t0 + UPDATE_DEADLINE``
- ``dd_mode_o[c]`` the last block of ``c`` was past CMA mode (``LIVE`` bit 3)

``pf_pilot``: ``desc_i``, ``s_i`` at ``AT_PILOT``; ``desc_o``, ``w_o``
(``sym_block_t``, stream X in index 0), ``pilot_mask_o`` (``P`` bits),
``lock_o`` at ``AT_DEMAP``; ``locked_o[c]``, ``swapped_o[c]``,
``lock_acquired_o[c]``, ``lock_lost_o[c]``, ``slip_o[c]``.

``pf_demap``: ``desc_i``, ``w_i``, ``pilot_mask_i``, ``lock_i`` at
``AT_DEMAP``; ``desc_o``, ``llr_o`` (``OUT_DATA_W`` bits), ``count_o``,
``lock_o`` at ``AT_EGRESS``.

``pf_egress``:

- ``desc_i``, ``llr_i``, ``count_i``, ``lock_i`` at ``AT_EGRESS``
- ``owner_valid_i``, ``owner_ctx_i`` from ``pf_sched``, delayed inside by
  ``EGRESS_OWN_DELAY``
- ``keep_gen_i[c]`` from ``pf_sched``: blocks in flight older than it are
  dropped, and blocks queued when it moves are dropped at the head
- the ``m_axis_*`` ports of the top
- ``queue_empty_o[c]``, ``overflow_o[c]``, ``reset_drop_o[c]`` (2 bits),
  ``transfer_o[c]``

``pf_regs``:

- the APB ports and ``irq_o`` of the top
- ``req_o[c]``, ``commit_ack_i[c]``, ``reset_ack_i[c]``
- ``active_cfg_i[c]``, ``live_i[c]`` (``pf_ctx_live_t``)
- ``event_i[c]`` (``pf_ctx_event_t``), ``bad_tdest_i``
- ``slot_i``, ``round_i``, ``group_owner_i``, ``group_held_i``,
  ``group_draining_i``

Adaptation
----------

``pf_adapt`` sees each block three times: the FFE input at ``AT_FFE``, the
FFE output at ``AT_FOE`` and the phase search feed at ``AT_PILOT``. We keep
only what the adapted lanes need (``TAPS`` input samples per lane and input,
one output symbol per lane and output) and write it into two RAM delay lines
that share one write pointer. They are read back so that all three parts of a
block meet in one pipeline. Its cycles count from ``AT_PILOT``. Each read
port counts its own pointer in step with the write pointer, because an
address formed by subtraction fanned out to every macro tile and missed the
clock.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - block index and period end, ``L*L``
   * - 1
     - period count and mode, ring radii of the block
   * - 0 to 5
     - modulus errors (``pf_adapt_cma``) and decision-directed errors
       (``pf_rotate`` and two registers) side by side
   * - 6
     - error of each output chosen by the mode
   * - 7
     - products with the input windows
   * - 8
     - sum over the adapted lanes, gradient bank read
   * - 9
     - accumulate into the context's gradient, bank write
   * - 10, 11
     - step-size shift, rounding and saturation
   * - 12
     - orthogonality constraint, update registered at ``t0 + 57``

The period count and the mode flag of each context are flops, read and
written in cycle 1. The mode is decided there from the count and the block's
own ``cma_periods`` and ``rde``, and travels with the block as three one-hot
bits. ``dd_mode_o`` is the flag of the last block of each context.

One ``pf_adapt_cma`` per output and adapted lane forms
``sat(rnd(y*(R - m), 6), 12)`` against the nearest of three ascending radii
``R``. The radii are worked out once per block from the snapshot:

- In CMA mode all three are ``cma_radius``, so the choice has no effect.
- Otherwise they are the format's rings, ``(r*L*L) >>> 8``, with the list
  padded to three by repeating its last ring.

Ring ``k`` is taken over ring ``k+1`` when ``2m <= rad(k) + rad(k+1)``, which
keeps the smaller ring on a tie. Because the radii ascend, the first ``k``
that passes is the nearest ring. The unit forms the gains against all three
radii and the two comparisons in one stage and picks the gain in the next.
The 12 by 20-bit product is split at the middle of the gain into two
products, which are added in the rounding stage.

The Y error is zero in CMA mode and, for DP-BPSK, in every mode. The same
condition replaces the Y rows of the update by the constrained copies of the
X rows in cycle 12. ``mu_cma`` applies in CMA mode and ``mu_dd`` otherwise.

The gradient bank holds one set of ``4*TAPS`` complex 30-bit accumulators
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

Timing of the unit alone is measured with ``make synth-unit UNIT=pf_adapt``
(default build, ASAP7 slow corner, 425 MHz, before placement). The
constraints put 40% of the period on every port, so we judge the internal
paths.

.. list-table::
   :header-rows: 1

   * - RTL
     - Worst setup slack
     - Cells
     - Area (um2)
   * - before the changes above (DP-QPSK only)
     - -1,103 ps
     - 296,445
     - 50,616
   * - all four formats, before restructuring
     - -1,071 ps
     - 304,741
     - 52,050
   * - restructured
     - -108 ps
     - 308,763
     - 53,430

Before restructuring, the RAM read addresses (formed from the write pointer
and fanned out to every macro tile), the gain and product stages of
``pf_adapt_cma`` and the context select ahead of the accumulator failed. The
remaining failures are:

- the phasor register to the products inside ``pf_rotate`` (-108 ps), which
  is shared with other units,
- the ``sym_level`` input port into ``L*L`` (-54 ps), which only the port
  delay of the constraints makes late,
- one bit of a split product in ``pf_adapt_cma`` (-5 ps).
