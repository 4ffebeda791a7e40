Pontefract-DSP interface specification
======================================

The engine equalizes and carrier-recovers up to ``CONTEXTS`` independent
subcarriers (contexts) on one time-multiplexed datapath. Every clock cycle it
can take one block of one context: ``2P`` T/2-spaced samples per polarization
in, ``P`` symbols per polarization out, as soft decisions. This document states
everything that is visible at the ports and in the registers. A reference
model and a testbench can be written from it alone.

Each context's output depends only on its own input stream and on its own
configuration. Traffic, stalls, resets and reconfiguration of other contexts
never change a bit of it.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Legal values
     - Meaning
   * - ``P``
     - 32
     - 8, 16, 32
     - symbols per polarization per block
   * - ``CONTEXTS``
     - 8
     - 2 to 16
     - contexts with their own configuration and state
   * - ``TAPS``
     - 11
     - odd, 7 to 15
     - T/2-spaced taps of each of the four FFE filters
   * - ``PHASES``
     - 16
     - 8, 16, 32
     - test phases of the blind phase search
   * - ``INGRESS_DEPTH``
     - 4
     - fixed
     - ingress FIFO blocks per context
   * - ``EGRESS_DEPTH``
     - 4
     - fixed
     - egress queue blocks per context
   * - ``PENDING``
     - 8
     - fixed
     - records waiting per context
   * - ``M``
     - 6
     - fixed
     - update delay in 8-cycle periods (``D = M*groups`` blocks)
   * - ``S``
     - 4
     - fixed
     - adapted symbols per polarization per block

Builds set ``P``, ``CONTEXTS``, ``TAPS`` and ``PHASES`` through the package
defines ``PF_SYMS``, ``PF_CONTEXTS``, ``PF_TAPS`` and ``PF_PHASES``. The top's
parameters of the same names must match them. ``CTX_W`` is
``max(1, clog2(CONTEXTS))``.

Ports
-----

There is one clock and one reset. The APB port runs on the core clock. Every
output port is driven from flops, so no output depends on an input in the
same cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - core clock, 425 MHz on ASAP7
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop
       synchronizer, so the synchronized reset ends at the second rising edge
       of ``clk_i`` after ``rst_ni`` rises
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - ingress beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - high whenever the engine is out of reset
   * - ``s_axis_tdata_i``
     - in
     - ``64P``
     - one block of samples, layout below
   * - ``s_axis_tdest_i``
     - in
     - ``CTX_W``
     - context of the block
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - egress beat valid
   * - ``m_axis_tready_i``
     - in
     - ``CONTEXTS``
     - one ready bit per destination context
   * - ``m_axis_tdata_o``
     - out
     - ``40P``
     - up to ``8P`` LLR fields of 5 bits
   * - ``m_axis_tdest_o``
     - out
     - ``CTX_W``
     - context of the beat
   * - ``m_axis_tuser_o``
     - out
     - ``TUSER_W``
     - LLR count, sequence number, epoch, lock, restart
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - byte strobes for writes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - read data in the access phase of a read, zero otherwise
   * - ``pready_o``
     - out
     - 1
     - high out of reset, so every access takes no wait state
   * - ``pslverr_o``
     - out
     - 1
     - access phase to an unmapped address
   * - ``irq_o``
     - out
     - 1
     - level interrupt from a flop, high in the cycle after ``IRQ_PENDING``
       is non-zero, low in reset

Ingress stream
--------------

A beat is one block of one context. Sample ``s`` (0 to ``2P-1``, 0 earliest)
of polarization ``p`` (0 for X, 1 for Y) occupies ``s_axis_tdata_i`` bits
``16*(p*2P + s)`` upwards: the in-phase part in the low byte and the
quadrature part in the high byte, both two's complement. There is no TLAST or
TKEEP.

``s_axis_tready_o`` is high in every cycle out of reset, because the
channelizer upstream cannot be stalled and a full FIFO must not hold up other
contexts. A beat is accepted, or dropped as listed in the error table, in the
cycle in which ``s_axis_tvalid_i`` is high.

Every accepted beat of context ``c`` gets the context's next sequence number
(``SEQ_W`` = 16 bits, wrapping, reset to 0 by the global reset only). The
number comes back with the block's LLRs in TUSER. Dropped beats get no
number.

Arrival contract
~~~~~~~~~~~~~~~~

A context holding ``k`` slots may receive at most ``ceil(k*n/32) + 1`` beats in
any ``n`` consecutive cycles. Under this contract the four-block FIFO never
overflows, because the calendar serves every held group once in every eight
cycles.

When the share changes, each cycle counts with the smaller of the slot
counts of its own round and of the round before, or with its own round's
count when the context held no groups in the round before. A window whose
cycles count ``K`` slots in all may receive at most ``ceil(K/32) + 1`` beats.
The share applied at a round start already decides the beats of that cycle.

Calendar
--------

A round is 32 cycles and every cycle of it is a slot. The slot index is the
cycle count since reset release modulo 32, so the first cycle after the
synchronized reset is slot 0. The slots form eight groups: group
``g`` holds slots ``g``, ``g+8``, ``g+16`` and ``g+24``. A context's share is a
number of groups (0 to 8), so it holds ``k = 4*groups`` slots and is served up
to ``k*P/32`` symbols per clock. At most eight contexts hold slots at once.

In every slot the engine issues the head block of the slot's owner, if its
FIFO holds one. An owned slot with an empty FIFO is a bubble and counts an
underrun. A slot of a free or draining group is a bubble without a count.
Behind the issue point the pipeline never stalls.

Groups are assigned by commits only. A commit never moves another context's
groups:

- A context whose group count is unchanged keeps its groups.
- A context that grows keeps its groups and takes the lowest-numbered free
  groups.
- A context that shrinks releases its highest-numbered groups.
- A context that goes to zero groups starts draining, described under
  reconfiguration.

Signal processing
-----------------

This section defines the output bit-exactly. A block is processed with the
configuration snapshot taken when it was issued, so a commit affects exactly
the blocks issued after it.

Notation
~~~~~~~~

- ``rnd(x, n) = floor((x + 2^(n-1)) / 2^n)`` for ``n >= 1``, and
  ``rnd(x, 0) = x``. It is an arithmetic right shift with rounding half up.
- ``x >>> n`` is ``floor(x / 2^n)``.
- ``sat(x, w)`` clamps ``x`` to ``[-2^(w-1), 2^(w-1)-1]``.
- A complex value has real part ``re`` and imaginary part ``im``. Products
  are exact integers unless rounded explicitly.
- ``cos_t[m]`` and ``sin_t[m]``, ``m`` = 0 to 1023, are
  ``round(1024*cos(2*pi*m/1024))`` and ``round(1024*sin(2*pi*m/1024))``,
  rounded half away from zero. ``idx(phi) = phi >> 6`` turns a 16-bit phase
  in turns (65536 is one turn) into a table index.
- ``derot(z, m)`` rotates by minus the table angle:
  ``re = sat(rnd(z.re*cos_t[m] + z.im*sin_t[m], 10), 12)``,
  ``im = sat(rnd(z.im*cos_t[m] - z.re*sin_t[m], 10), 12)``.
- ``rot(z, m, w)`` rotates by plus the table angle:
  ``re = sat(rnd(z.re*cos_t[m] - z.im*sin_t[m], 10), w)``,
  ``im = sat(rnd(z.im*cos_t[m] + z.re*sin_t[m], 10), w)``.
- ``quad(z)`` is 0 for ``re >= 0, im >= 0``, 1 for ``re < 0, im >= 0``, 2 for
  ``re < 0, im < 0`` and 3 for ``re >= 0, im < 0``. A +90 degree rotation adds
  one modulo 4.

Per-context state and restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each context carries a generation. The global reset, a soft reset and a
commit that changes ``format``, ``groups``, ``pilot_period``, ``upd_log2``,
``foe_alpha`` or ``sym_level`` start a new generation. A new ``foe_alpha``
restarts because the frequency average holds ``foe_alpha`` fraction bits, so
its mean would leave the CORDIC's range after a large decrease. A new
``sym_level`` restarts because a converged decision-directed or
radius-directed loop does not follow a level that grows by more than about
half: every symbol then falls on the inner decision level, and the gain
settles short of the new level. The first block issued in a new generation is the
restart block (TUSER restart bit set). Every stage starts the restart block
from the initial state listed with that stage. ``n``, the block index, is the
block's sequence number minus that of its generation's restart block, modulo
2^16.

The restart block also writes its initial taps, applied frequency and
frame copy back as the context's own. The blocks after it therefore keep
the initial taps, an applied frequency ``F`` of 0 and a frame copy that is
not locked until the generation's first record applies (tap updates).
Records formed in older generations are discarded.

FFE
~~~

Per polarization ``i`` the extended input ``x_i`` has ``2P + TAPS - 1``
samples: the last ``TAPS-1`` samples of the context's previous block (zeros
for the restart block) followed by the block's ``2P`` samples. With
``c = (TAPS-1)/2`` and ``off = c mod 2``, output ``o`` (X, Y) at symbol ``k``
(0 to ``P-1``) is::

  acc   = sum over i in {X,Y}, t = 0..TAPS-1 of  h[o][i][t] * x_i[2k + t + off]
  y_o[k] = sat(rnd(acc.re, 8), 12) + j*sat(rnd(acc.im, 8), 12)

``h[o][i][t]`` are the multiplier taps: the stored 22-bit taps ``H`` shifted
right by 10 (``H >>> 10``, 12 bits). The initial stored taps are
``H[X][X][c] = H[Y][Y][c] = 2^20`` (1.0) and zero elsewhere. Symbol ``k`` of
the output lines up with input sample ``2k - 2*floor(c/2)``, so the channel
generator must place symbol centers on even samples.

Tap updates
~~~~~~~~~~~

The update delay is ``D = M*groups = 6*groups`` blocks (6 to 48, and 0
without groups), fixed per generation. An update period is ``U = 2^upd_log2`` blocks. Every block ``n``
that ends a period (``(n+1) mod U = 0``) forms a record, whatever
``adapt_en``. The record holds:

- ``delta``, the tap update formed below when the block's ``adapt_en`` is
  set, and zero in every component when it is clear;
- ``freq``, the frequency estimate ``f_n`` after block ``n`` (frequency
  offset), whatever ``foe_en``;
- ``frame``, the pilot state that block ``n`` leaves behind (frequency
  offset).

The record of block ``n`` applies exactly when block ``n + D`` of the same
generation is issued, and block ``n + D`` already uses the new values. The
stored taps become ``H = sat(H + delta, 22)`` component by component, the
applied frequency ``F`` becomes ``freq`` and the frame copy becomes
``frame``. Every other block takes the values left by the last record
applied before it, or the restart block's state before the generation's
first record.

A commit is legal only if ``U * PENDING >= D``. The shortest period is
therefore 1 block at one group, 2 blocks at two groups, 4 blocks at three to
five groups and 8 blocks at six to eight groups, and the reset value
``upd_log2`` = 4 is legal at every share.

An update sums ``4U`` gradient terms, so the step per symbol follows
``mu + upd_log2``. The recommended steps under the formats are for
``upd_log2`` = 4.

The tap loop lags by about ``D + U/2`` blocks. The settings below for one
and for seven or eight groups come from floating-point channel runs at
``D = 6*groups`` (``make channel-ranges-float``, three seeds), with DP-QPSK
at ``L`` = 32 ADC units and 14 dB SNR, DP-16-QAM at ``L`` = 20 ADC units and
24 dB SNR, 10 and 50 ps DGD, and the polarization state turning at a constant
rate of 10 or 100 kHz about a fixed random axis of the Poincare sphere. No
row is given for two to six groups, which were not run. The recommended
settings under the formats (``upd_log2`` = 4) are legal there. On one group a period of 16 blocks does not
follow 100 kHz rotation, so we use ``upd_log2`` = 2 and keep the step per
symbol by lowering ``mu_cma`` and ``mu_dd`` by two. ``cma_periods`` = 64
there gave fewer slips and no lock loss, where 256 lost lock on two of four
DP-QPSK seeds. On eight groups the DP-16-QAM decision-directed step of
``2^-3`` halved the BER after warm-up against ``1.5*2^-4``, and a CMA step
of ``2^-7`` left the BER near 5e-2.

.. list-table::
   :header-rows: 1

   * - Format
     - groups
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
     - 7
     - 4
     - 7
     - 3, half bit set
     - 64
   * - DP-16-QAM
     - 8
     - 4
     - 8, half bit set
     - 3
     - 64

The seven-group row is the setting that a format commit to DP-16-QAM on a
settled DP-QPSK context takes (``format_reconfig_28``). The floating-point
model relocks there after 17,408 to 23,296 symbols on three seeds and then
leaves 1 to 3 bit errors in the last 16,864 symbols, which the verification
plan lists as a miss.

The adapted symbols of a block are ``k_s = s*P/S``, ``s`` = 0 to ``S-1``. For
each, and each output ``o``, an error ``e_o`` is formed (16-bit complex in
CMA and radius-directed mode, 12-bit in decision-directed mode) and the
gradient accumulates::

  G[o][i][t] += e_o * conj(x_i[2k_s + t + off])

with ``re = e.re*x.re + e.im*x.im`` and ``im = e.im*x.re - e.re*x.im``, exact
to 34 bits (``S*U`` terms of at most 2^23 each, with ``U`` at most 64). The
accumulator starts empty at the restart block and after every block that
ends a period, whatever ``adapt_en``. At the end of a period::

  delta[o][i][t] = sat(rnd((2 + half)*G[o][i][t], mu + 1), 22)

where ``mu`` and ``half`` follow the period's mode (below) and are those of
the block ending the period (``mu_dd`` and ``mu_dd_half`` in
decision-directed mode, ``mu_cma`` and ``mu_cma_half`` in the other two).
The step is ``2^-mu`` with ``half`` clear and ``1.5*2^-mu`` with it set. ``(2 + half)*G`` is exact (35 bits), so
with ``half`` clear ``delta`` equals ``sat(rnd(G, mu), 22)``.

Each update period has one mode, decided at its first block (the block
with ``n mod U = 0``) from that block's own ``cma_periods`` and ``rde``. The
count is the number of blocks of the generation issued before it that ended
a period with ``adapt_en`` set (saturating at 4095), a running count cleared
by the restart block. The period is in CMA mode when the count is below
``cma_periods``. Otherwise it is in radius-directed mode when ``rde`` is set
and in decision-directed mode when it is clear. Every block of the period
takes that mode, so one update never mixes the errors of two modes. A commit
of ``rde`` or ``cma_periods`` therefore applies from the first period that
starts at or after its first block, while a commit of a step field already
sets the step of the period in which it lands. A mode is decided for every
period, whatever ``adapt_en``. The count holds while ``adapt_en`` is clear,
so a context whose adaptation was off since its restart starts in CMA mode
when ``adapt_en`` is set. A context that had formed ``cma_periods`` updates
before the pause resumes in its own mode on the taps it has, and a soft
reset acquires again. Raising ``cma_periods`` above the count returns the
context to CMA mode from the next period.

The radius-directed error is formed like the CMA error and
has its scale, so radius-directed mode takes the CMA step. For the same radial deviation it is 4 to 36 times the
decision-directed error on the three 16-QAM rings at the recommended level,
so a step chosen for decisions would make it unstable.

CMA error, for output X only: ``m = (y.re^2 + y.im^2) >>> 8``,
``e = sat(rnd(y*(cma_radius - m), 6), 16)`` component by component. In CMA mode
the Y-output error is zero, and at the end of the period the Y updates follow
the X updates by the orthogonality constraint::

  delta[Y][Y][t] =  conj(delta[X][X][TAPS-1-t])
  delta[Y][X][t] = -conj(delta[X][Y][TAPS-1-t])

Negation saturates to 22 bits.

Radius-directed error, for both outputs: with ``m`` as above, the ring
``r`` is the entry of the format's ring list below whose radius
``rad(r) = (r*L*L) >>> 8`` is nearest to ``m`` (smallest ``|rad(r) - m|``), the
smaller ring on a tie,
and ``e = sat(rnd(y*(rad(r) - m), 6), 16)`` component by component. ``L`` is
``sym_level``. The ring lists, in units of ``L^2``, are 1 for DP-BPSK, 2 for
DP-QPSK, 2 and 10 for DP-8-QAM, and 2, 10 and 18 for DP-16-QAM.

Decision-directed error, for both outputs: with the blind phase search output
``s`` of that symbol, its decision ``d`` and the total phase ``theta`` applied
to it (below), ``eps = d - s`` (exact) and ``e = rot(eps, idx(theta), 12)``.

For DP-BPSK the orthogonality constraint holds in every mode: the Y-output
error is zero and the Y updates follow the X updates as in CMA mode. A CMA or
radius cost cannot separate two BPSK streams sent on an elliptical
polarization state, and a decision-directed Y output left free can converge
on the X stream.

Frequency offset
~~~~~~~~~~~~~~~~

The statistic of block ``b`` uses the FFE outputs and the context's last FFE
output of the previous block (``y_o[-1]``, zero for the restart block)::

  v_o = sat(rnd(y_o[k] * conj(y_o[k-1]), sv), 12)   component by component
  w_o = sat(rnd(v_o * v_o, sw), 12)
  q_o = sat(rnd(w_o * w_o, sw), 12)
  S_b = sum over o, k of q_o

DP-8-QAM counts ``q_o`` only for an inner pair, where
``v_o.re^2 + v_o.im^2 < 2^19`` (taken on the saturated ``v_o``), and adds 0
for every other lane. Two inner points at the recommended ``sym_level`` of
128 give ``|v_o|^2 = 2^18``, and a pair with an outer point gives at least
five times that.

DP-16-QAM counts ``q_o`` only for a pair whose two points both sit on the
inner or the outer ring, and adds 0 for every other lane. The ring of a
symbol is taken from ``m = y.re^2 + y.im^2`` (exact) and ``L = sym_level``:
inner for ``m < 6*L*L``, outer for ``m >= 14*L*L`` and middle otherwise.
The pair of lane ``k`` is ``y_o[k]`` and ``y_o[k-1]``, and ``y_o[-1]`` is
the context's last FFE output of the previous block (zero, so inner, for
the restart block).

The inner and outer points lie at odd multiples of 45 degrees, so every kept
pair has ``v^4`` on the positive real axis and the statistic has no
self-noise from the modulation. The pairs keep the format's shifts, so a
pair of outer points weighs most. At the recommended ``sym_level`` of 128,
two outer points give ``|q_o|`` = 205, an inner and an outer point 3, and
two inner points 0. We tried scaling the outer ring to the inner one, so
that every kept pair weighs the same, and at the accuracy reference point
the floating-point model lost lock, because the inner points carry the
lowest SNR.

Once the context's frame is locked, every format leaves out the lanes whose
pair holds a pilot, and they add 0. The pilots are fixed symbols, so the
crosstalk that lagging taps leave between the outputs does not average out
on them as it does on data. With Y sending ``(C, -C)``, output X sees
``(a + b)C`` and then ``(a - b)C``, and the pilot pair's ``v`` turns by
about ``2 Im(b/a)``. At 100 kHz SOP rotation we measured 12 degrees on both
outputs of a 16-QAM context, and that pair of outer points carried a fifth
of the statistic.

The frame state reaches the estimator in the records, so it lags by the
update delay like the taps. Every record carries the pilot state that its
block leaves behind (after its last lane): ``locked`` when that state is
LOCKED, and the pilot position ``qp``. A block takes the frame copy of the
last record applied at or before it, in its generation, and is pilot-masked
when that copy is locked. Before the first record of a generation the copy
is not locked, and with pilots off (``N = pilot_period = 0``) no block is
pilot-masked. In a pilot-masked block, lane ``k`` is left out (in both
outputs, and for DP-BPSK in the pair sum) when ``(cnt + k - qp) mod N`` is
0, 1 or 2. ``cnt`` is the frame position of the block's first lane, the
count of symbols since the restart block modulo ``N`` that the pilot unit
uses, kept as a running count (the block index ``n`` wraps at 2^16, so
``(n*P) mod N`` is not the same). Records are formed whatever ``adapt_en``,
so the frame copy follows the pilot state ``D`` to ``D + U - 1`` blocks
behind also while adaptation is off.

The frame copy only selects the lanes left out of the statistic. The pilot
unit runs on its own state (pilots, frame lock and slips), so a lock, a loss
of lock or a slip correction acts on the output from the lane in which it
happens.

DP-BPSK squares the sum of both outputs' ``v`` at the same ``k``::

  V = sat(v_x + v_y, 12)                             component by component
  W = sat(rnd(V * V, sw), 12)
  S_b = sum over k of W

The shifts and the power depend on the format. DP-BPSK removes the
modulation with the second power and the other formats with the fourth. The
larger ``sv`` keeps the 16-QAM outer points from clipping at the recommended
``sym_level`` of 128.

The inner points of the 4 by 2 grid form a QPSK ring, so an inner pair has
``v^4`` on the positive real axis. The inner pairs are a quarter of the
lanes, and their fourth power has no self-noise, where the second power of
the whole grid has a self-noise about three times its mean. The estimate's
range for DP-8-QAM is an eighth of a turn per symbol, the same as for the
quarter-turn formats.

A unitary mix of two real streams ``a`` and ``b`` on the two outputs leaves
``v_x + v_y`` unchanged, apart from noise and rounding: it is
``(a_k a_(k-1) + b_k b_(k-1))`` times the phase step in every case. CMA
cannot separate two BPSK streams sent on an elliptical polarization state,
and each mixed output (``(a + jb)/sqrt(2)``) has no second-power tone of its
own, so the DP-BPSK statistic must not be formed per output.

.. list-table::
   :header-rows: 1

   * - Format
     - ``sv``
     - ``sw``
     - Statistic
     - ``f_b``
   * - DP-BPSK
     - 6
     - 9
     - sum of ``W``
     - ``a_b >>> 1``
   * - DP-QPSK
     - 6
     - 9
     - sum of ``q``
     - ``a_b >>> 2``
   * - DP-8-QAM
     - 6
     - 9
     - sum of ``q`` of inner pairs
     - ``a_b >>> 2``
   * - DP-16-QAM
     - 8
     - 11
     - sum of ``q`` of inner and outer ring pairs
     - ``a_b >>> 2``

The average carries ``foe_alpha`` fraction bits, so a small statistic is
not lost. Its shift is rounded, in the loop and in the mean, so neither
carries the half step that a floor would leave::

  A_b = A_(b-1) - rnd(A_(b-1), foe_alpha) + S_b        component by component, 34 bits
  M_b = rnd(A_b, s_b)

For DP-16-QAM ``s_b = min(foe_alpha, floor(log2(c_b)))`` with
``c_b = min(b + 1, 2^15)``, where ``b`` counts the blocks from the restart
block (0). For the other formats ``s_b = foe_alpha``.

The average runs on across the first pilot-masked block in every format, so
it forgets the biased pilot pairs of the blocks before the lock only at its
own rate.

The DP-16-QAM statistic is carried by about a sixteenth of the lanes, so until
``2^foe_alpha`` blocks are in the average, ``A >>> foe_alpha`` would be a
small vector whose angle moves in steps of tens of 16-bit turns per symbol.
The shift ``s_b`` keeps its ``M`` near the scale of one block's statistic
from the restart block on. ``A`` is zero before the restart block.

The angle ``a_b`` of ``M_b`` is
found by the vectoring CORDIC below, and is 0 when both components of
``M_b`` are 0. The frequency ``f_b`` (16-bit turns per symbol) is taken from
the angle as the table above gives, whatever ``foe_en``.

For DP-8-QAM ``f_b`` is 0 while ``b < 64`` (``c_b <= 64``). Its statistic
counts the inner pairs only, so the first blocks' mean is a few units and
its angle swings by a few hundred turns per symbol from block to block. A
record holds the estimate of its block for a whole update period and more,
and in our runs an early swing of 200 turns per symbol applied over 16
blocks put bit errors into a context that locked at block 46 on a channel
without frequency offset.

CORDIC, on 23-bit signed ``X = M.re``, ``Y = M.im`` and 16-bit angle ``a``:

- If ``X < 0``: ``X = -X``, ``Y = -Y``, ``a = 32768``. Else ``a = 0``.
- For ``i`` = 0 to 13: if ``Y >= 0`` then ``X, Y = X + (Y >>> i), Y - (X >>> i)``
  and ``a = a + atan_t[i]``, else ``X, Y = X - (Y >>> i), Y + (X >>> i)`` and
  ``a = a - atan_t[i]``, all modulo 2^16 for ``a``.
- ``atan_t`` = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1.

``a`` is read as signed.

The estimate reaches the derotation in the records. The record of a block
``n`` that ends a period carries ``f_n`` and applies at block ``n + D``
(tap updates). The applied frequency ``F_b`` of block ``b`` is the ``freq``
of the last record applied at or before it in its generation, and 0 for the
restart block and every block before the generation's first record. Block
``b`` is derotated by ``g_b = F_b`` when its ``foe_en`` is set and by
``g_b = 0`` when it is clear. The phase accumulator ``Phi`` (16 bits, zero
for the restart block) gives symbol ``k`` of block ``b`` the phase
``phi[k] = Phi + (k+1)*g_b`` and then advances by ``P*g_b``, both modulo
2^16. The FOE output is ``z_o[k] = derot(y_o[k], idx(phi[k]))``.

The statistic is taken from the FFE output before derotation, so ``f_b``
does not depend on the frequency applied. A block with ``foe_en`` clear
has a zero ramp: it is rotated by the held ``Phi``, which does not advance.
When a commit sets ``foe_en``, the first block issued with it is derotated
by the ``F`` already applied, from that held ``Phi``.

Blind phase search
~~~~~~~~~~~~~~~~~~

Each polarization is searched on its own, because the CMA leaves an
arbitrary phase between the outputs. The test phases cover the format's
symmetry angle: a quarter turn for DP-QPSK and DP-16-QAM, a half turn for
DP-BPSK and DP-8-QAM. The step ``st`` is ``256/PHASES`` table units for the
quarter-turn formats and ``512/PHASES`` for the half-turn formats. Test phase
``b`` (0 to ``PHASES-1``) has table index
``mb = ((b - PHASES/2) * st) mod 1024``. For each symbol and test
phase, ``r = derot(z, mb)``, its decision ``d(r)`` is taken (format section)
and the distance is::

  dist = min(|r.re - d.re| >> 3, 31)^2 + min(|r.im - d.im| >> 3, 31)^2

Sub-block ``j`` is symbols ``8j`` to ``8j+7`` of the block, and ``D_j[b]`` is
the sum of their distances. The window of sub-block ``j`` is
``W_j[b] = D_(j-1)[b] + D_j[b]``, where ``D_(-1)`` is the last sub-block sum of
the context's previous block (zero for the restart block). The estimate
``bh_j`` is the ``b`` with the smallest ``W_j[b]``, the lowest such ``b`` on a
tie.

Unwrap keeps ``u`` per polarization, modulo ``4*PHASES``, with initial value
``PHASES/2``. For each sub-block in order::

  delta = (bh_j - u) mod PHASES;  if delta >= PHASES/2: delta -= PHASES
  u     = (u + delta) mod 4*PHASES

The inner points of DP-8-QAM form a QPSK ring, so a window of inner points
scores alike at ``bh_j`` and a quarter turn away, at the partner
``bh_j' = (bh_j + PHASES/2) mod PHASES``. The window is ambiguous when
``W_j[bh_j'] - W_j[bh_j] <= W_j[bh_j] >> 1``. For DP-8-QAM an ambiguous window
steps to whichever of the two is nearer ``u``::

  delta = (bh_j - u) mod (PHASES/2);  if delta >= PHASES/4: delta -= PHASES/2
  u     = (u + delta) mod 4*PHASES

Every other window, and every window of the other formats, takes the first
rule.

The outer points of DP-8-QAM have an image. A rotation by ``2*atan(1/3)``
(36.87 degrees, ``0.2048*PHASES`` test phases) turns the pair ``(3L, L)``,
``(-3L, -L)`` (pair A) exactly onto the pair ``(3L, -L)``, ``(-3L, L)``
(pair B), and the opposite rotation turns pair B onto pair A. A window whose
outer points all belong to one pair, with few inner points, therefore scores
nearly as well at the image as at the carrier. With ``derot`` turning by
minus the test phase, the other of the two lies ``0.2048*PHASES`` test phases
below a test phase ``b`` at which the window's outer points are decided as
pair B, and as far above one where they are decided as pair A. That other
phase is the twin of ``b``.

The window's flags at a test phase ``b`` come from the decisions ``d(r)`` at
``b`` of the symbols of its two sub-blocks, those of ``D_(-1)`` for the first
window of a block. The restart block's first window has only its own eight.
``A[b]`` is set when a decision is ``(3L, L)`` or ``(-3L, -L)``, and ``B[b]``
when one is ``(3L, -L)`` or ``(-3L, L)``. ``I[b]`` counts the inner decisions
(``|d.re| = L``). The window holds one outer pair at ``bh_j`` when exactly
one of ``A[bh_j]`` and ``B[bh_j]`` is set and ``I[bh_j] <= 6``. With more inner points the window
tells the carrier from the image by itself. The pair's side is ``g = +1`` for
pair B and ``g = -1`` for pair A, and its twin test phases are::

  t1 = (bh_j - g*TWIN_NEAR) mod PHASES
  t2 = (bh_j - g*(TWIN_NEAR + 1)) mod PHASES
  bt = t2 if W_j[t2] < W_j[t1], else t1
  K  = TWIN_NEAR + 1 if bt = t2, else TWIN_NEAR

.. list-table::
   :header-rows: 1

   * - ``PHASES``
     - ``TWIN_NEAR``
     - ``TWIN_STEP``
   * - 8
     - 1
     - 1
   * - 16
     - 3
     - 2
   * - 32
     - 6
     - 4

``TWIN_NEAR`` is ``floor(13*PHASES/64)`` and ``TWIN_STEP`` is
``floor(13*PHASES/128) + 1``. ``t1`` and ``t2`` are the two test phases
nearest the twin, and ``TWIN_STEP`` is the least step towards the image side
at which the twin lies nearer ``u`` than ``bh_j``. A DP-8-QAM window that is
not ambiguous and holds one outer pair at ``bh_j`` takes ``delta`` from the
first rule and then::

  e = g*delta
  if e >= TWIN_STEP:
      delta = delta - g*K  if e >= K,  else 0
  u = (u + delta) mod 4*PHASES

The window steps to ``bt`` instead of ``bh_j``, by the first rule applied to
``bt``, or holds ``u`` where ``bt`` lies on the far side of it. Holding keeps
a true move of the carrier, taken for an image, from reaching that window's
own image on the other side. Every other window keeps the step of the rules
above.

Each context keeps, per polarization, the last sub-block's ``A``, ``B`` and
``I`` for every test phase with its sums, and a new generation clears them.
A decision takes ``+L`` for an imaginary part of exactly 0, so such an
outer point counts towards pair A for a positive real part and towards
pair B for a negative one. At
``PHASES`` = 8 an inner point turned by the image's angle can be decided as
an outer point of the other pair, and the window then does not hold one
pair at the image.

The sub-block's phase in table units is
``mu_j = (((u - PHASES/2) mod 4*PHASES) * st) mod 1024`` and its output is
``s = derot(z, mu_j)``, with decision ``d(s)``. The total phase used by the
decision-directed error is ``theta = phi[k] + mu_j*64`` modulo 2^16.

Pilots, frame lock and slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``pilot_period = N`` (40 to 256, or 0 for none) every frame of ``N``
symbols begins with two pilot symbols per polarization. With ``C`` the
format's corner point (format section), polarization X sends ``(C, C)`` and
polarization Y sends ``(C, -C)``. The overhead is ``2/N``, 5% at 40 and 0.8%
at 256. The two polarizations differ by more than a rotation, so a swap of
the outputs is detected.

The context counts symbols since the restart block modulo ``N``. Lane ``k`` of
a block is at frame position ``pos = (count + k) mod N``. The lock state
machine runs once per lane, in lane order, on the blind phase search outputs
``s_X``, ``s_Y``. Its initial state is HUNT with hunt count zero, no swap,
rotations zero, and no pending pilot.

Pilot detection works on the sector ``sec(z)`` of a symbol. For the
quarter-turn formats ``sec(z) = quad(z)``. For the half-turn formats
``sec(z)`` is 0 for ``re >= 0`` and 2 for ``re < 0``, so every sector and
every rotation below is 0 or 2 and a slip is a half turn. Below, "quadrant"
means sector.

HUNT. Each frame position has a score (0 to 15) and the last quadrant pair
seen there. The hunt count ``h`` is the number of lanes processed since HUNT
was entered. If ``h < N`` the position is new: its quadrant pair is stored
and its score set to 0. Otherwise a hit is ``sec(s_X)`` and ``sec(s_Y)``
both equal to the stored pair. A hit adds one to the score (saturating at 15)
and a miss sets it to 0. The quadrant pair is then stored. When the score
reaches 8 the state becomes VERIFY from the next lane on, and the pilot
position ``qp`` is that position, or the position before it
(``pos-1`` mod ``N``) if that one holds a score of at least 7. Old scores are
never used, because every position is new again when HUNT is entered.

Taking the position before finds the pair in either order. Each position first scores
in the frame after the one in which HUNT began, so when HUNT begins on the
second pilot, that pilot reaches 8 one lane after the first pilot reached 7.
After a restart this is the pair at positions ``N-1`` and 0.

VERIFY. At position ``qp`` the quadrants ``a0_X``, ``a0_Y`` are recorded. At
position ``qp+1`` (mod ``N``), if ``a0`` was recorded in this state, with
``pr_o = (sec(s_o) - a0_o) mod 4``:

- ``pr_X = 0`` and ``pr_Y = 2``: no swap.
- ``pr_X = 2`` and ``pr_Y = 0``: swap.
- otherwise HUNT is entered from the next lane on.

On success the state becomes LOCKED from the next lane on, with the swap flag
as found and the rotation of each stream set to its ``a0`` (the ``a0`` of
output Y for stream X when swapped). The lock-acquired event is raised.

LOCKED. Streams are ``(w_X, w_Y) = (s_X, s_Y)``, or ``(s_Y, s_X)`` when
swapped. At position ``qp`` the quadrants ``a0`` of both streams are recorded.
At position ``qp+1`` the frame is good when
``(sec(w_X) - a0_X) mod 4 = 0`` and ``(sec(w_Y) - a0_Y) mod 4 = 2``. A bad
frame adds one to the bad-frame count and the fourth consecutive bad frame
enters HUNT from the next lane on (lock-lost event). A good frame clears the
count and, for each stream whose ``a0`` differs from its rotation, checks the
slip candidate. If the candidate equals ``a0`` it becomes the rotation from the
next lane on and the candidate is cleared. Otherwise ``a0`` becomes the
candidate. A good frame whose ``a0`` equals the rotation clears that
stream's candidate. A bad frame leaves the candidates alone. A frame that
corrects one or both streams raises one slip event. A pilot pair may
straddle two blocks.

Entering HUNT clears the swap flag, rotations, candidates and bad-frame
count.

Output of each lane: streams ``w`` rotated by minus their rotation times 90
degrees. Rotation 1 maps ``(re, im)`` to ``(im, -re)``, 2 to ``(-re, -im)``
and 3 to ``(-im, re)``, with negation saturating to 12 bits. In HUNT and
VERIFY the streams are ``s`` unchanged. A lane processed in LOCKED at
position ``qp`` or ``qp+1`` is a pilot and is removed from the output.

A slip is corrected at the second good frame after it, so every 90-degree
step is corrected within two pilot periods, including one landing on a
pilot. With pilots off there is no lock, no removal and no slip correction,
and the slip target does not apply.

In the half-turn formats a 90-degree step is not a symmetry of the
constellation. It puts the best test phase at the edge of the half-turn
search range, and the unwrap follows it by a quarter turn one way or the
other, depending on the sub-blocks around the step. If the unwrap turns with
the step, nothing is left to correct and no slip is counted. If it turns
against it, the stream is left a half turn off, which is a slip of the
format and is corrected as above. Either way the output is right again
within two pilot periods.

Formats and soft decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~

``L`` is the context's ``sym_level``. Bits are listed in their output order.
An LLR is positive for bit 0.

.. list-table::
   :header-rows: 1

   * - Format
     - Points
     - Labels
     - Metrics ``lam`` of ``s`` (``x = s.re``, ``y = s.im``)
     - Symmetry
   * - DP-BPSK
     - ``x`` in ``{-L, L}``
     - b0: ``+L`` is 0
     - ``x``
     - half turn
   * - DP-QPSK
     - ``{-L, L}`` squared
     - b0 from ``x``, b1 from ``y``, ``+L`` is 0
     - ``x``, ``y``
     - quarter turn
   * - DP-8-QAM
     - ``x`` in ``{-3L, -L, L, 3L}``, ``y`` in ``{-L, L}``
     - b0 b1 from ``x``, b2 from ``y``
     - ``g0(x)``, ``g1(x)``, ``y``
     - half turn
   * - DP-16-QAM
     - ``{-3L, -L, L, 3L}`` squared
     - b0 b1 from ``x``, b2 b3 from ``y``
     - ``g0(x)``, ``g1(x)``, ``g0(y)``, ``g1(y)``
     - quarter turn

The 4-level labels are Gray: ``+3L`` is 01, ``+L`` is 00, ``-L`` is 10,
``-3L`` is 11. The max-log metrics, in units of ``4L/sigma^2``, are
``g0(x) = x`` for ``|x| <= 2L``, ``2(x - L)`` above ``2L`` and ``2(x + L)``
below ``-2L``, and ``g1(x) = 2L - |x|``. Decisions ``d(r)`` take the nearest
point per component: the sign is positive for a component at or above 0,
and the magnitude is ``3L`` only when the component's magnitude exceeds
``2L``. The decision therefore always agrees with the LLR signs. For DP-BPSK the decision's imaginary part is 0. The corner point
``C`` is ``L`` for DP-BPSK, ``L + jL`` for DP-QPSK, ``3L + jL`` for DP-8-QAM
and ``3L + j3L`` for DP-16-QAM. Every build implements all four formats
(``BUILD1`` formats field 0xF).

DP-8-QAM is the rectangular 4 by 2 grid with Gray labels. We chose it over
the star and circular 8-point sets because its labels split into an
in-phase and a quadrature part, so the exact max-log metrics are the 16-QAM
ones on the in-phase axis and the QPSK one on the quadrature axis, and
decisions, pilots and the radius-directed rings reuse the other formats'
logic. Its minimum distance is about 1 dB worse than the best 8-point set at
equal power. It is only half-turn symmetric, so its phase search, unwrap and
slip steps are half turns, as for DP-BPSK.

.. list-table:: DP-8-QAM points and labels (b0 b1 b2)
   :header-rows: 1

   * - ``y`` \ ``x``
     - ``-3L``
     - ``-L``
     - ``+L``
     - ``+3L``
   * - ``+L``
     - 110
     - 100
     - 000
     - 010
   * - ``-L``
     - 111
     - 101
     - 001
     - 011

Recommended settings give the FFE output the scale that the fixed shifts
above assume. The CMA radius is ``E|a|^4 / E|a|^2`` in the units of ``m``.
The steps are for an input whose constellation level ``L`` is 32 ADC units
(RMS per real component of 22.6, 32, 55.4 and 71.6 for the four formats) and
for ``upd_log2`` = 4, which is legal at every share. Every format also takes
``cma_periods`` = 64, ``foe_alpha`` = 10 (8 out of reset) and ``foe_en`` set, with ``rde``
set or clear (clear for DP-BPSK).

.. list-table::
   :header-rows: 1

   * - Format
     - ``sym_level``
     - ``cma_radius``
     - ``mu_cma``
     - ``mu_dd``
   * - DP-BPSK
     - 128
     - 64
     - 4
     - 3
   * - DP-QPSK
     - 128
     - 128
     - 4
     - 3
   * - DP-8-QAM
     - 128
     - 555
     - 7
     - 5
   * - DP-16-QAM
     - 128
     - 845
     - 8
     - 6

The relative tap step grows with the input power, so both steps are lowered
by about one for each 3 dB of input power below that level. At ``L`` = 20
ADC units (4 dB lower) DP-16-QAM takes ``mu_cma`` = 7 and ``mu_dd`` = 4.
Following a polarization state that turns at 100 kHz on a share of 4 slots
needs a shorter update period, described under tap updates.

LLR codes
~~~~~~~~~

For each metric, ``t = lam * llr_scale`` and ``q = t >>> 8``. The code is
``sat(q, 5)``, or ``sat(q, 4)`` sign-extended to 5 bits when ``llr_width4``
is set. A code ``c`` stands for the value ``c + 1/2``, so there is no zero
level and the sign bit always equals the hard decision.

Egress stream
-------------

A beat carries the LLRs of one block. Fields are packed from bit 0, five
bits each: for each non-pilot lane ``k`` in order, stream X then stream Y,
bits in the order above. Unused fields are zero.

.. list-table:: TUSER layout, LSB first
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - count
     - ``clog2(8P+1)``
     - number of LLR fields
   * - seq
     - 16
     - sequence number of the block's ingress beat
   * - epoch
     - 8
     - the context's configuration epoch at issue
   * - lock
     - 1
     - LOCKED after the block's last lane
   * - restart
     - 1
     - the block is a restart block

Ready and ownership
~~~~~~~~~~~~~~~~~~~

The sink drives one ready bit per context. A ready bit is a level that
reflects the sink's buffer space and must never depend on
``m_axis_tvalid_o``. The engine registers the ready bits at every clock
edge, and the beat it presents in cycle ``t`` is chosen from registered state
only: the queue contents at the start of cycle ``t`` and the ready bits of
cycle ``t - 1``. No output port depends combinationally on an input port.

Egress cycles are owned. Cycle ``t`` belongs to the context that owned issue
slot ``t - L``, where ``L`` is the ``LATENCY`` register, by the calendar that
was in force at that slot. In each cycle:

1. If the owner's queue holds a block and its ready bit of cycle ``t - 1`` is
   high, the owner's head block is presented.
2. Otherwise the next context in round-robin order after the last one
   presented by this rule, whose queue holds a block and whose ready bit of
   cycle ``t - 1`` is high, is presented. A beat counts as presented by
   this rule whether or not it transfers. After the global reset the search
   starts at context 0, and a soft reset does not move it.
3. Otherwise, if the owner's queue holds a block, it is presented.
4. Otherwise ``m_axis_tvalid_o`` is low.

For these rules a queue holds a block in cycle ``t`` when the block was
written to the queue in cycle ``t - 1`` or earlier and every block written
to that queue before it has left it in cycle ``t - 1`` or earlier, by a
transfer or a soft-reset drop. A block dropped on arrival is never written.
A held block stays held until it transfers, also in the cycle in which a
soft reset reaches the egress queues. From the next cycle on, the blocks
written before the soft reset are no longer held, and they are dropped at
the head one per cycle.

A beat transfers in a cycle in which ``m_axis_tvalid_o`` and the ready bit
of ``m_axis_tdest_o`` in that same cycle are both high. A beat that does not
transfer stays at the head of its queue, so a ready bit that falls in the
cycle after it was sampled costs that context one cycle and loses nothing.
TDEST and TDATA can change while TVALID is high without a transfer, which
departs from the AXI4-Stream rule on purpose. Each context's beats leave in
sequence-number order.

A context whose ready bit is high in each of its own egress cycles and in the
cycle before each of them never overflows, whatever the other contexts do.
Its head block is then presented by rule 1 and transfers in every cycle it
owns, which matches the rate at which its blocks arrive.

When a finished block finds its context's queue full it is dropped and
counted, and the overflow flag is set. Fullness is judged on the occupancy
at the start of the cycle. Processing continues, so the context's loops stay
exact and later blocks are bit-identical to an unstalled run.

Reconfiguration and reset
-------------------------

Software writes the shadow registers of a context and writes 1 to its
``CONTROL.commit``. Requests and shadow writes whose access phase falls in a
slot up to 23 are sampled at the end of slot 23 and applied at the next round
start (slot 0). Later ones wait for the round after. At the round start the
pending commits are applied in context order against the free groups. A
commit is rejected whole, with the commit-reject flag and no other effect,
when a field is illegal or too few groups are free. A rejected commit leaves
a soft reset requested with it to apply alone. An applied commit copies
the sampled shadow to the active registers, increments the epoch and, for a
restarting change, the generation. Blocks issued from that round start on use
the new configuration.

A commit to zero groups drains the context. Its FIFO is flushed (counted as
drops) and no block is issued, but its groups stay reserved, and so do the
egress cycles they own, until no block of the context is in flight and its
egress queue is empty at the start of a slot 23. They are released at the
round start that follows. A context without held or reserved groups does
not drain, and a draining context that commits zero groups again goes on
draining. A draining context may commit a share again and then takes back
its reserved groups as if it held them. If its drain ends in the round of that
commit, the groups are released first and the commit takes the
lowest-numbered free groups. ``LIVE.draining`` shows the state. A commit of another context
cannot take reserved groups.

``CONTROL.soft_reset`` is sampled and applied the same way. It flushes the
context's FIFO, increments epoch and generation, and drops the context's
older blocks at egress, both queued and still in the pipeline (counted as
reset drops). Other contexts are not affected. A commit and a soft reset
applied together act as one restarting commit that also flushes.

A flush empties the FIFO in the round-start cycle that applies it, and a beat
that arrives in that cycle is judged on the empty FIFO. It is accepted when
the context holds groups from that round start on, as the first beat of the
new generation, and dropped otherwise. The flushed context issues nothing in
that cycle, so a slot 0 that it owns counts an underrun.

A block is dropped at egress as a reset drop exactly when it was issued
before a soft reset of its context that has since been applied. A block
issued in slot 31 just before the round start that applies the reset was
issued before it.
The rule holds for any number of restarting commits and soft resets,
with the 4-bit generation wrapping, so a commit never drops a block at
egress, whether in flight or queued. The reset reaches the egress queues in
the first cycle of the round that applies it. An arrival is judged in the
cycle it arrives, and a queued block from the next cycle on.

The global reset clears all state, sets every register to its reset value
and leaves every context without groups. While the synchronized reset is
asserted ``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``pready_o`` are low.
The first cycle after it ends already accepts a beat and an APB access. An
access phase held while the synchronized reset is asserted waits and
completes in the first cycle after it, with the read data, the write or the
error of that cycle. There is one clock domain, so there is no partial reset.

Registers
---------

Registers are 32 bits wide on word addresses. Reserved bits read 0 and
ignore writes. Writes honor ``pstrb_i`` bytes. An access to an address not
listed, or to a context at or above ``CONTEXTS``, returns ``PSLVERR``, reads
0 and writes nothing. Writes to read-only registers are ignored.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x50460001
     - block identifier and version
   * - 0x004
     - BUILD0
     - RO
     - build
     - [7:0] P, [15:8] CONTEXTS, [23:16] TAPS, [31:24] PHASES
   * - 0x008
     - BUILD1
     - RO
     - build
     - [3:0] EGRESS_DEPTH, [7:4] INGRESS_DEPTH, [11:8] PENDING, [15:12] M,
       [19:16] S, [23:20] formats implemented (bit per format code)
   * - 0x00C
     - LATENCY
     - RO
     - 42
     - [7:0] egress ownership delay ``L`` in cycles
   * - 0x010
     - ROUND
     - RO
     - 0
     - [4:0] slot index of the access phase, [31:8] round count
   * - 0x014
     - GROUP_OWNER
     - RO
     - 0
     - [4g+3:4g] owner of group ``g``: the draining context for a reserved
       group, and 0 for a free group, which GROUP_STATE tells apart from
       context 0
   * - 0x018
     - GROUP_STATE
     - RO
     - 0
     - [7:0] group held, [15:8] group reserved by a draining context (a
       reserved group shows in [15:8] only)
   * - 0x01C
     - GLOBAL_STATUS
     - W1C
     - 0
     - [0] beat with TDEST at or above CONTEXTS
   * - 0x020
     - GLOBAL_IRQ_MASK
     - RW
     - 0
     - [0] interrupt enable for GLOBAL_STATUS[0]
   * - 0x024
     - IRQ_PENDING
     - RO
     - 0
     - [15:0] context ``c`` has a masked status bit set, [31] global
   * - 0x028
     - BAD_TDEST_COUNT
     - RC
     - 0
     - [15:0] dropped beats with a bad TDEST

Context registers
~~~~~~~~~~~~~~~~~

Context ``c`` has its registers at ``0x100 + 0x80*c`` plus the offset below.
The CFG registers are the shadow copy. ACT_CFG registers read the active
copy with the same layout.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CFG0
     - RW
     - 0x10000001
     - [1:0] format (0 DP-BPSK, 1 DP-QPSK, 2 DP-8-QAM, 3 DP-16-QAM),
       [7:4] groups, [16:8] pilot_period, [20] llr_width4, [31:24] llr_scale
   * - 0x04
     - CFG1
     - RW
     - 0x00408C44
     - [2:0] upd_log2, [3] mu_cma_half, [8:4] mu_cma, [9] mu_dd_half,
       [14:10] mu_dd, [15] adapt_en, [27:16] cma_periods, [28] rde
   * - 0x08
     - CFG2
     - RW
     - 0x00800080
     - [15:0] cma_radius, [26:16] sym_level
   * - 0x0C
     - CFG3
     - RW
     - 0x00000018
     - [3:0] foe_alpha, [4] foe_en
   * - 0x10
     - CONTROL
     - RW
     - 0
     - write [0] 1 to request a commit, [1] 1 to request a soft reset, read
       [0] commit pending, [1] soft reset pending
   * - 0x14
     - STATUS
     - W1C
     - 0
     - [0] ingress drop, [1] underrun, [2] egress overflow, [3] commit
       rejected, [4] lock acquired, [5] lock lost, [6] slip corrected, [7]
       reset drop
   * - 0x18
     - IRQ_MASK
     - RW
     - 0
     - [7:0] enables of the STATUS bits
   * - 0x1C
     - LIVE
     - RO
     - 0
     - [0] draining, [1] locked, [2] swapped, [3] the mode of the context's last processed block was past CMA (decision- or radius-directed, whatever adapt_en),
       [15:8] epoch, [19:16] generation, [30:24] update delay ``D`` (0 while
       the context holds no groups or drains)
   * - 0x20 to 0x2C
     - ACT_CFG0 to ACT_CFG3
     - RO
     - as CFG
     - active configuration
   * - 0x30
     - CNT_DROP
     - RC
     - 0
     - [15:0] dropped and flushed ingress beats
   * - 0x34
     - CNT_UNDERRUN
     - RC
     - 0
     - [15:0] owned slots with an empty FIFO
   * - 0x38
     - CNT_OVERFLOW
     - RC
     - 0
     - [15:0] blocks dropped at a full egress queue
   * - 0x3C
     - CNT_SLIP
     - RC
     - 0
     - [15:0] corrected slips
   * - 0x40
     - CNT_LOSS
     - RC
     - 0
     - [15:0] lock losses
   * - 0x44
     - CNT_RESET_DROP
     - RC
     - 0
     - [15:0] blocks dropped by a soft reset at egress
   * - 0x48
     - CNT_BLOCKS
     - RC
     - 0
     - [31:0] beats transferred, wrapping

The 16-bit counters saturate at 0xFFFF. An RC register is cleared by any
write to it. ``IRQ_PENDING`` is the OR of the STATUS bits under their masks,
and ``irq_o`` in cycle ``t + 1`` is high exactly when ``IRQ_PENDING`` is
not zero in cycle ``t``.

A read returns the register as it stands in the access phase that completes
it. A counter or flag takes its event at the end of cycle ``t + d``, so a
read sees it from cycle ``t + d + 1`` on:

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle ``t``
     - ``d``
   * - ingress drop, flush, bad TDEST
     - the beat's or the flush's cycle
     - 1
   * - underrun
     - the owned slot
     - 1
   * - commit rejected
     - the round start that rejects it
     - 1
   * - transfer, egress overflow, reset drop
     - the transfer's cycle, the cycle in which the finished block meets its
       full queue, or the drop's cycle
     - 2
   * - lock acquired, lock lost, slip corrected
     - the issue cycle of the block in which it happens
     - 36

Legal values for a commit: any format, ``groups`` up to
8, ``pilot_period`` 0 or 40 to 256, ``upd_log2`` up to 6, and
``2^upd_log2 * PENDING >= 6*groups``. The reset values give a QPSK context
without groups.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Ingress beat and scheduler read on one FIFO in one cycle
     - Both happen. Fullness is judged after the block issued in that cycle
       leaves, so a beat meets a full FIFO only when no block leaves it. A
       beat is never issued in the cycle it arrives.
   * - Commit or soft reset request at the sample point
     - An access phase in slot 23 or earlier is sampled, one in slot 24 or
       later waits a round.
   * - Two commits in one round
     - Applied in context order. A later context sees the groups that
       earlier ones released and took.
   * - Shadow write while a commit is pending
     - The shadow value at the sample point is committed.
   * - A second commit or soft-reset request while one is pending
     - Before the sample point, no effect, and one is applied. After it, a
       new request for the round after.
   * - Due record and newly formed record of one context in one cycle
     - Both take effect. The due record is applied to the block being issued
       and the new one waits for its own target.
   * - Demapper write and egress read on a full queue
     - The finished block is dropped, judged on the occupancy at the start of
       the cycle.
   * - Sticky status set and write-one-to-clear in one cycle
     - The bit stays set.
   * - Counter increment and read in one cycle
     - The read returns the value before the increment.
   * - Counter increment and clear in one cycle
     - The counter becomes the increment of that cycle, so no event is lost.
   * - Soft reset with blocks of the context in flight
     - Blocks issued before it are dropped at egress and counted, queued or
       not.
   * - Restarting commits with blocks of the context in flight or queued
     - No block is dropped at egress, however many commits apply and
       whatever generation the context reaches. A soft reset later drops
       every block issued before it, including blocks queued across many
       commits behind a stalled sink.
   * - Owner and round-robin candidate in one egress cycle
     - The owner wins when its queue holds a block and its ready bit of the
       cycle before is high.
   * - Ready bit high in cycle ``t - 1`` and low in cycle ``t`` for the
       context presented in cycle ``t``
     - No transfer. The beat stays at the head of its queue and is chosen
       again by the rules of cycle ``t + 1``.
   * - Soft reset with a beat of the context presented
     - A beat presented in the cycle in which the soft reset reaches the
       egress queues transfers if its ready bit is high in that cycle. From
       the next cycle on the context's older blocks are dropped at the head,
       one per cycle, and counted. A dropped block is never presented after
       the cycle in which its drop is decided.
   * - Draining groups requested by another commit
     - The other commit is rejected.

Errors
------

No error is fatal. Every case below is dropped, counted and flagged as
listed.

.. list-table::
   :header-rows: 1

   * - Case
     - Dropped
     - Counter
     - Flag
   * - TDEST at or above CONTEXTS
     - the beat
     - BAD_TDEST_COUNT
     - GLOBAL_STATUS[0]
   * - Beat for a context without groups or draining
     - the beat
     - CNT_DROP
     - STATUS[0]
   * - Beat for a full FIFO
     - the beat
     - CNT_DROP
     - STATUS[0]
   * - FIFO flushed by soft reset or drain
     - the queued beats
     - CNT_DROP
     - STATUS[0]
   * - Owned slot with an empty FIFO
     - nothing
     - CNT_UNDERRUN
     - STATUS[1]
   * - Finished block at a full egress queue
     - the block
     - CNT_OVERFLOW
     - STATUS[2]
   * - Illegal commit or too few free groups
     - the commit
     - none
     - STATUS[3]
   * - Lock lost
     - nothing
     - CNT_LOSS
     - STATUS[5]
   * - Slip corrected
     - nothing
     - CNT_SLIP
     - STATUS[6]
   * - Block issued before an applied soft reset at egress
     - the block
     - CNT_RESET_DROP
     - STATUS[7]
   * - Unmapped APB address
     - the access
     - none
     - ``PSLVERR``
