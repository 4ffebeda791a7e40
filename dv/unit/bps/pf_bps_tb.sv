// Self-checking unit testbench of the phase search in all four formats.

module pf_bps_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Blocks = 6000;
  localparam int Ring = 32;
  localparam int WatchdogCycles = Blocks + 400;
  localparam int Sub = 8;
  localparam int Subs = (P >= Sub) ? P / Sub : 1;
  localparam int SubLen = P / Subs;
  localparam int Stride = P / ADAPT_SYMS;
  localparam int Half = PHASES / 2;

  // Twin rule of DP-8-QAM windows that hold one outer pair
  localparam int TwinNear = 13 * PHASES / 64;
  localparam int TwinStep = 13 * PHASES / 128 + 1;
  localparam int TwinInner = 6;  // most inner decisions at bh for the rule
  localparam real TwinAngle = 0.6435011087932844;  // 2 atan(1/3)
  localparam real TwinPhases = TwinAngle * real'(PHASES) / Pi;  // image distance in test phases

  // Sub-block compositions of the twin stimulus
  localparam int CompSilent = 0;
  localparam int CompPair = 1;
  localparam int CompBoth = 2;
  localparam int CompInner = 3;
  localparam int CompDiagonal = 4;
  localparam int CompFull = 5;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t    desc_in;
  sym_block_t  z;
  lane_phase_t phi;
  pf_desc_t    desc_out;
  sym_block_t  s;
  pf_dd_feed_t feed;

  pf_bps u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .desc_i(desc_in),
      .z_i   (z),
      .phi_i (phi),
      .desc_o(desc_out),
      .s_o   (s),
      .feed_o(feed)
  );

  // REFERENCE
  typedef struct packed {
    bit pair_b;  // a decision is (3L, -L) or (-3L, L)
    bit pair_a;  // a decision is (3L, L) or (-3L, -L)
  } pairs_t;

  // Sums, pair flags and inner decision counts over test phases, of a sub-block or a window
  typedef struct {
    longint value[PHASES];
    pairs_t pairs[PHASES];
    int     inner[PHASES];
  } scores_t;

  typedef struct {
    longint u;  // unwrap after the window
    longint delta;  // step taken
    int best;
    bit ambiguous;
    bit single;  // exactly one pair flag at bh
    int inner;  // inner decisions at bh
    bit one_pair;
    int side;  // +1 for pair B, -1 for pair A
    int twin;  // K, the distance to bt
    bit far;  // bt is t2
    longint e;
    bit fired;
    bit hold;
    bit gated;  // the inner count alone kept the rule off
  } step_t;

  function automatic longint nearest(input longint x, input longint level, input bit four);
    longint magnitude;
    magnitude = (four && ((x < 0 ? -x : x) > 2 * level)) ? 3 * level : level;
    return (x >= 0) ? magnitude : -magnitude;
  endfunction

  function automatic value_t decide(input pf_format_e format, input longint level, input value_t r);
    value_t d;
    d.re = nearest(r.re, level, format == FMT_8QAM || format == FMT_16QAM);
    d.im = (format == FMT_BPSK) ? 0 : nearest(r.im, level, format == FMT_16QAM);
    return d;
  endfunction

  function automatic longint capped(input longint x);
    longint a;
    a = ((x < 0) ? -x : x) >> 3;
    return (a > 31) ? 31 : a;
  endfunction

  function automatic longint distance(input value_t r, input value_t d);
    return capped(r.re - d.re) ** 2 + capped(r.im - d.im) ** 2;
  endfunction

  function automatic scores_t sub_scores(input pf_format_e format, input longint level,
                                         input sym_block_t zin, input int p, input int j);
    scores_t result;
    longint  step;
    step = half_turn(format) ? 512 / PHASES : 256 / PHASES;
    for (int b = 0; b < PHASES; b++) begin
      longint mb;
      mb = modulo(longint'(b - PHASES / 2) * step, 1024);
      result.value[b] = 0;
      result.pairs[b] = '0;
      result.inner[b] = 0;
      for (int k = j * SubLen; k < (j + 1) * SubLen; k++) begin
        value_t v;
        value_t r;
        value_t d;
        v.re = longint'(zin[p][k].re);
        v.im = longint'(zin[p][k].im);
        r = derot(v, mb);
        d = decide(format, level, r);
        result.value[b] += distance(r, d);

        // Outer decisions by pair
        if (format == FMT_8QAM && (d.re == 3 * level || d.re == -3 * level)) begin
          if ((d.re > 0) == (d.im > 0)) result.pairs[b].pair_a = 1'b1;
          else result.pairs[b].pair_b = 1'b1;
        end
        if (format == FMT_8QAM && (d.re == level || d.re == -level)) result.inner[b]++;
      end
    end
    return result;
  endfunction

  function automatic scores_t window_of(input scores_t previous, input scores_t current);
    scores_t window;
    for (int b = 0; b < PHASES; b++) begin
      window.value[b] = previous.value[b] + current.value[b];
      window.pairs[b] = previous.pairs[b] | current.pairs[b];
      window.inner[b] = previous.inner[b] + current.inner[b];
    end
    return window;
  endfunction

  function automatic longint wrapped(input longint x, input longint range);
    longint delta;
    delta = modulo(x, range);
    return (delta >= range / 2) ? delta - range : delta;
  endfunction

  // A first-rule step towards the image side goes to bt, or holds when bt is beyond u
  function automatic longint twin_delta(input longint delta, input int side, input int twin);
    if (side * delta < TwinStep) return delta;
    return (side * delta >= twin) ? delta - side * twin : 0;
  endfunction

  function automatic step_t unwrap_step(input pf_format_e format, input scores_t window,
                                        input longint u);
    step_t result;
    longint best_value;
    pairs_t flags;
    int t1;
    int t2;

    // Estimate, lowest test phase on a tie
    result.best = 0;
    for (int b = 1; b < PHASES; b++) begin
      if (window.value[b] < window.value[result.best]) result.best = b;
    end
    best_value = window.value[result.best];

    // Ambiguous DP-8-QAM windows step modulo a quarter turn
    result.ambiguous = (window.value[(result.best+Half)%PHASES] - best_value) <= (best_value >> 1);
    if (format == FMT_8QAM && result.ambiguous) result.delta = wrapped(result.best - u, Half);
    else result.delta = wrapped(result.best - u, PHASES);

    // One outer pair and few inner decisions at bh
    flags = window.pairs[result.best];
    result.single = flags.pair_a != flags.pair_b;
    result.inner = window.inner[result.best];
    result.one_pair = result.single && result.inner <= TwinInner;

    // Twin test phases
    result.side = flags.pair_b ? 1 : -1;
    t1 = int'(modulo(result.best - result.side * TwinNear, PHASES));
    t2 = int'(modulo(result.best - result.side * (TwinNear + 1), PHASES));
    result.far = window.value[t2] < window.value[t1];
    result.twin = result.far ? TwinNear + 1 : TwinNear;
    result.e = result.side * result.delta;

    result.fired = format == FMT_8QAM && !result.ambiguous && result.one_pair &&
        result.e >= TwinStep;
    result.hold = result.fired && result.e < result.twin;
    result.gated = format == FMT_8QAM && !result.ambiguous && result.single &&
        result.inner > TwinInner && result.e >= TwinStep;
    if (result.fired) result.delta = twin_delta(result.delta, result.side, result.twin);
    result.u = modulo(u + result.delta, 4 * PHASES);
    return result;
  endfunction

  // Per-context state of the reference
  scores_t tail_state[CONTEXTS][POLS];
  longint  unwrapped [CONTEXTS][POLS];

  typedef struct {
    sym_block_t s;
    pf_dd_feed_t feed;
    logic [SEQ_W-1:0] seq;
  } expected_t;

  // COVERAGE
  int fired_at[2][Half+1];  // [pair B][e]
  int stepped[2][2];  // [pair B][bt is t2]
  int held[2][2];
  int below_step[2];
  int opposite_b;
  int both_pairs[2];  // [step is positive]
  int no_pair;
  int ambiguous_pair;
  int first_fired;
  int first_tail;
  int restart_fired;
  int restart_cleared;
  int gate_on[2];  // [pair B], fired with TwinInner inner decisions at bh
  int gate_off[2];  // kept off by one more
  int split_on;  // both sub-blocks hold inner decisions at bh
  int split_off;
  int carried_counts;
  int restart_counts;

  // The what-if steps count only windows whose step the pair flags, the inner counts or the
  // ambiguity decide
  function automatic void count_window(
      input pf_format_e format, input int j, input bit restart, input longint u,
      input scores_t stale, input scores_t current, input scores_t window, input step_t step);
    pairs_t flags;
    int pair_b;
    int earlier_inner;
    if (format != FMT_8QAM) return;
    flags = window.pairs[step.best];
    pair_b = (step.side > 0) ? 1 : 0;
    earlier_inner = window.inner[step.best] - current.inner[step.best];

    if (step.fired) begin
      fired_at[pair_b][step.e]++;
      if (step.hold) held[pair_b][step.far]++;
      else stepped[pair_b][step.far]++;
      if (j == 0 && restart) restart_fired++;
      if (j == 0 && !restart) first_fired++;
    end
    if (!step.ambiguous && step.one_pair) begin
      if (step.e == TwinStep - 1) below_step[pair_b]++;
      if (pair_b == 1 && step.delta == -Half) opposite_b++;
    end
    if (!step.ambiguous && flags.pair_a && flags.pair_b && step.delta >= TwinStep) both_pairs[1]++;
    if (!step.ambiguous && flags.pair_a && flags.pair_b && step.delta <= -TwinStep) both_pairs[0]++;
    if (!flags.pair_a && !flags.pair_b) no_pair++;

    // Inner-point gate at its limit
    if (step.fired && step.inner == TwinInner) begin
      gate_on[pair_b]++;
      if (earlier_inner > 0 && current.inner[step.best] > 0) split_on++;
    end
    if (step.gated && step.inner == TwinInner + 1) begin
      gate_off[pair_b]++;
      if (earlier_inner > 0 && current.inner[step.best] > 0) split_off++;
    end

    // Twin rule on an ambiguous window's first-rule step
    if (step.ambiguous && step.one_pair) begin
      longint first;
      first = wrapped(step.best - u, PHASES);
      if (step.side * first >= TwinStep && modulo(
              u + twin_delta(first, step.side, step.twin), 4 * PHASES
          ) != step.u)
        ambiguous_pair++;
    end

    // First window without the tail's flags or counts, or a restart window with the stale ones
    if (j == 0) begin
      scores_t other;
      step_t   other_step;
      other = window;
      for (int b = 0; b < PHASES; b++) begin
        other.pairs[b] = restart ? stale.pairs[b] | current.pairs[b] : current.pairs[b];
      end
      other_step = unwrap_step(format, other, u);
      if (other_step.u != step.u) begin
        if (restart) restart_cleared++;
        else first_tail++;
      end

      other = window;
      for (int b = 0; b < PHASES; b++) begin
        other.inner[b] = restart ? stale.inner[b] + current.inner[b] : current.inner[b];
      end
      other_step = unwrap_step(format, other, u);
      if (other_step.u != step.u) begin
        if (restart) restart_counts++;
        else carried_counts++;
      end
    end
  endfunction

  function automatic expected_t reference(input pf_desc_t desc, input sym_block_t zin,
                                          input lane_phase_t phase);
    expected_t result;
    scores_t stale[POLS];
    longint step;
    longint level;
    int c;
    c = int'(desc.ctx);
    step = half_turn(desc.cfg.format) ? 512 / PHASES : 256 / PHASES;
    level = longint'(desc.cfg.sym_level);
    result.seq = desc.seq;
    for (int p = 0; p < POLS; p++) stale[p] = tail_state[c][p];
    if (desc.restart) begin
      for (int p = 0; p < POLS; p++) begin
        unwrapped[c][p] = PHASES / 2;
        for (int b = 0; b < PHASES; b++) begin
          tail_state[c][p].value[b] = 0;
          tail_state[c][p].pairs[b] = '0;
          tail_state[c][p].inner[b] = 0;
        end
      end
    end
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < Subs; j++) begin
        scores_t current;
        scores_t window;
        step_t   window_step;
        longint  mu;

        // Window, estimate and unwrap
        current = sub_scores(desc.cfg.format, level, zin, p, j);
        window = window_of(tail_state[c][p], current);
        window_step = unwrap_step(desc.cfg.format, window, unwrapped[c][p]);
        count_window(desc.cfg.format, j, desc.restart, unwrapped[c][p], stale[p], current, window,
                     window_step);
        tail_state[c][p] = current;
        unwrapped[c][p] = window_step.u;
        mu = modulo(modulo(unwrapped[c][p] - PHASES / 2, 4 * PHASES) * step, 1024);

        // Output and decisions
        for (int k = j * SubLen; k < (j + 1) * SubLen; k++) begin
          value_t v;
          value_t out;
          value_t d;
          v.re = longint'(zin[p][k].re);
          v.im = longint'(zin[p][k].im);
          out = derot(v, mu);
          d = decide(desc.cfg.format, level, out);
          result.s[p][k].re = SYM_W'(out.re);
          result.s[p][k].im = SYM_W'(out.im);
          if (k % Stride == 0) begin
            result.feed.sym[p][k/Stride] = result.s[p][k];
            result.feed.dec[p][k/Stride].re = DEC_W'(d.re);
            result.feed.dec[p][k/Stride].im = DEC_W'(d.im);
            result.feed.theta[p][k/Stride] = PHASE_W'(modulo(longint'(phase[k]) + mu * 64, 65536));
          end
        end
      end
    end
    return result;
  endfunction

  // STIMULUS
  pf_format_e ctx_format   [CONTEXTS];
  int         ctx_level    [CONTEXTS];
  real        ctx_angle    [CONTEXTS];
  bit         ctx_started  [CONTEXTS];
  int         format_blocks[       4];

  // Noisy points of the context's format under a drifting phase, or raw random values
  task automatic make_block(input int c, input int kind);
    real angle;
    for (int p = 0; p < POLS; p++) begin
      for (int k = 0; k < P; k++) begin
        real x;
        real y;
        real noise;
        x = real'(point(ctx_format[c] == FMT_8QAM || ctx_format[c] == FMT_16QAM, ctx_level[c]));
        y = (ctx_format[c] == FMT_BPSK) ? 0.0 :
            real'(point(ctx_format[c] == FMT_16QAM, ctx_level[c]));
        noise = real'(ctx_level[c]) * ((kind == 1) ? 0.6 : 0.15);
        x += noise * (uniform() - 0.5);
        y += noise * (uniform() - 0.5);
        angle = ctx_angle[c] + 0.002 * real'(k) + 0.3 * real'(p);
        z[p][k].re = SYM_W'(sat12(round_away(x * $cos(angle) - y * $sin(angle))));
        z[p][k].im = SYM_W'(sat12(round_away(x * $sin(angle) + y * $cos(angle))));
        if (kind == 2) z[p][k] = cplx_t'(rand32());
        if (kind == 3) z[p][k] = '0;
      end
    end
    ctx_angle[c] += 0.002 * real'(P) + 0.05 * (uniform() - 0.5);
    for (int k = 0; k < P; k++) phi[k] = phase_t'(rand32());
  endtask

  // DP-8-QAM twin runs: a jump to a chosen step from u, then blocks at the same carrier
  int twin_left[CONTEXTS];  // blocks left in the run
  bit twin_pending[CONTEXTS];  // a silent block went out and the jump comes next
  real twin_carrier[CONTEXTS][POLS];
  int twin_comp[CONTEXTS][POLS];
  bit twin_pair_b[CONTEXTS][POLS];  // outer points from pair B
  int twin_inner[CONTEXTS][POLS];  // inner points per sub-block
  bit twin_gate[CONTEXTS][POLS];  // inner points drawn around the gate's limit
  int twin_last_inner[CONTEXTS][POLS];  // inner points of the sub-block before

  task automatic twin_sub_block(input int c, input int p, input int j, input int comp,
                                input bit pair_b, input int inner);
    real level;
    bit  is_inner[SubLen];
    int  placed;
    int  outer;
    level = real'(ctx_level[c]);
    for (int k = 0; k < SubLen; k++) is_inner[k] = (comp == CompInner);
    placed = 0;
    while (placed < inner && comp != CompInner) begin
      int k;
      k = int'(rand32() % SubLen);
      if (!is_inner[k]) begin
        is_inner[k] = 1'b1;
        placed++;
      end
    end

    outer = 0;
    for (int k = 0; k < SubLen; k++) begin
      real x;
      real y;
      real angle;
      logic [31:0] bits;
      bits = rand32();
      if (is_inner[k] || (comp == CompDiagonal && k % 2 == 0)) begin
        x = bits[0] ? level : -level;
        y = bits[1] ? level : -level;
      end else if (comp == CompDiagonal) begin
        x = 2.5 * level;
        y = 2.5 * level;
      end else if (comp == CompFull) begin
        // The larger component's distance is capped at bh and at its partner, so both score alike
        real magnitude;
        magnitude = (8.0 * level < 1800.0) ? 8.0 * level : 1800.0;
        x = magnitude * 3.0 / $sqrt(10.0);
        y = (pair_b ? -magnitude : magnitude) / $sqrt(10.0);
      end else begin
        // Both pairs alternate, so each is present
        x = 3.0 * level;
        y = ((comp == CompBoth) ? outer % 2 == 1 : pair_b) ? -level : level;
        outer++;
      end
      if (bits[2] && !is_inner[k]) begin
        x = -x;
        y = -y;
      end
      x += 0.1 * level * (uniform() - 0.5);
      y += 0.1 * level * (uniform() - 0.5);
      angle = twin_carrier[c][p];
      z[p][j*SubLen+k].re = SYM_W'(sat12(round_away(x * $cos(angle) - y * $sin(angle))));
      z[p][j*SubLen+k].im = SYM_W'(sat12(round_away(x * $sin(angle) + y * $cos(angle))));
      if (comp == CompSilent) z[p][j*SubLen+k] = '0;
    end

    // Silent symbols are decided as inner points at every test phase
    case (comp)
      CompSilent, CompInner: twin_last_inner[c][p] = SubLen;
      CompDiagonal: twin_last_inner[c][p] = SubLen / 2;
      default: twin_last_inner[c][p] = inner;
    endcase
  endtask

  // Half the sub-blocks of a gate run bring the window to the limit or one above it
  function automatic int gate_inner(input int c, input int p);
    int count;
    if ((rand32() % 2) == 0) return int'(rand32() % SubLen);
    count = TwinInner + int'(rand32() % 2) - twin_last_inner[c][p];
    if (count < 0) return 0;
    return (count < SubLen) ? count : SubLen - 1;
  endfunction

  task automatic twin_variant(input int c, input int p, input int j);
    case (rand32() % 5)
      0: twin_sub_block(c, p, j, CompSilent, 1'b0, 0);
      1: twin_sub_block(c, p, j, CompInner, 1'b0, 0);
      2: twin_sub_block(c, p, j, CompBoth, 1'b0, int'(rand32() % 4));
      3: twin_sub_block(c, p, j, CompPair, twin_pair_b[c][p], int'(rand32() % 4));
      default: twin_sub_block(c, p, j, CompPair, !twin_pair_b[c][p], 0);
    endcase
  endtask

  // New carrier of a polarization, placed so that its window steps e test phases from u
  task automatic twin_jump(input int c, input int p, input longint u);
    int  side;
    int  e;
    int  best;
    real offset;
    side = ((rand32() % 2) == 1) ? 1 : -1;
    if ((rand32() % 8) == 0) e = int'(rand32() % TwinStep);
    else e = TwinStep + int'(rand32() % (Half - TwinStep + 1));
    best = int'(modulo(u + side * e, PHASES));
    case (rand32() % 8)
      0, 1, 2, 3: begin
        // Image on a test phase and the carrier between t1 and t2, nearer the chosen bt.
        // The image must stay nearer its test phase than the carrier is to either twin.
        real frac;
        real low;
        real high;
        real f;
        bit  far;
        far = (rand32() % 2) == 1;
        frac = TwinPhases - real'(TwinNear);
        low = far ? 0.5 : frac / 2.0;
        high = far ? (1.0 + frac) / 2.0 : 0.5;
        f = low + (high - low) * (0.25 + 0.5 * uniform());
        offset = real'(side) * (frac - f);
        twin_carrier[c][p] = (real'(best - Half) + offset) * Pi / real'(PHASES) -
            real'(side) * TwinAngle;
        twin_comp[c][p] = CompPair;
        twin_pair_b[c][p] = side < 0;
        twin_inner[c][p] = ((rand32() % 4) == 0) ? 1 + int'(rand32() % 3) : 0;
        twin_gate[c][p] = 1'b0;
      end
      4, 5: begin
        // Carrier itself on the test phase
        offset = 0.2 * (uniform() - 0.5);
        twin_carrier[c][p] = (real'(best - Half) + offset) * Pi / real'(PHASES);
        twin_comp[c][p] = ((rand32() % 2) == 1) ? CompBoth : CompPair;
        twin_pair_b[c][p] = side > 0;
        twin_inner[c][p] = (twin_comp[c][p] == CompBoth) ? int'(rand32() % 4) :
            1 + int'(rand32() % 3);
        twin_gate[c][p] = twin_comp[c][p] == CompPair && (rand32() % 2) == 0;
      end
      6: begin
        offset = 0.2 * (uniform() - 0.5);
        twin_carrier[c][p] = (real'(best - Half) + offset) * Pi / real'(PHASES);
        twin_comp[c][p] = CompDiagonal;
        twin_pair_b[c][p] = 1'b0;
        twin_inner[c][p] = 0;
        twin_gate[c][p] = 1'b0;
      end
      default: begin
        offset = uniform() - 0.5;
        twin_carrier[c][p] = (real'(best - Half) + offset) * Pi / real'(PHASES);
        twin_comp[c][p] = CompFull;
        twin_pair_b[c][p] = side > 0;
        twin_inner[c][p] = 0;
        twin_gate[c][p] = 1'b0;
      end
    endcase
  endtask

  // Carrier on a test phase at which the tail holds the other pair and the first window would
  // take the twin rule without the tail's flags. Each candidate is tried on the reference, and
  // the sub-block that passes stays in place.
  task automatic twin_mixed(input int c, input int p, input longint u, output bit placed);
    int start;
    placed = 1'b0;
    start  = int'(rand32() % (2 * PHASES));
    for (int n = 0; n < 2 * PHASES; n++) begin
      int side;
      int e;
      int best;
      pairs_t flags;
      scores_t current;
      scores_t window;
      step_t step;
      side = ((start + n) % 2 == 1) ? 1 : -1;
      e = TwinStep + ((start + n) / 2) % (Half - TwinStep + 1);
      best = int'(modulo(u + side * e, PHASES));
      flags = tail_state[c][p].pairs[best];
      if (side > 0 ? !flags.pair_a : !flags.pair_b) continue;

      twin_carrier[c][p] = (real'(best - Half) + 0.2 * (uniform() - 0.5)) * Pi / real'(PHASES);
      twin_comp[c][p] = CompPair;
      twin_pair_b[c][p] = side > 0;
      twin_inner[c][p] = 0;
      twin_gate[c][p] = 1'b0;
      twin_sub_block(c, p, 0, CompPair, side > 0, 0);
      current = sub_scores(FMT_8QAM, longint'(ctx_level[c]), z, p, 0);
      window = window_of(tail_state[c][p], current);
      step = unwrap_step(FMT_8QAM, window, u);
      window.pairs = current.pairs;
      placed = unwrap_step(FMT_8QAM, window, u).u != step.u;
      if (placed) return;
    end
    twin_jump(c, p, u);
  endtask

  // A run starts on a restart, right after the block before, or after a silent sub-block, which
  // scores alike at every test phase
  task automatic twin_block(input int c, input bit restart);
    bit jump;
    bit lead;
    jump = 1'b0;
    lead = 1'b0;
    if (restart || twin_left[c] == 0) begin
      twin_left[c] = 2 + int'(rand32() % 3);
      jump = 1'b1;
      lead = !restart && (rand32() % 4) == 0;
      twin_pending[c] = 1'b0;
    end else if (twin_pending[c]) begin
      jump = 1'b1;
      twin_pending[c] = 1'b0;
    end

    // One sub-block per block: the silent block goes out alone
    if (lead && Subs == 1) begin
      for (int p = 0; p < POLS; p++) twin_sub_block(c, p, 0, CompSilent, 1'b0, 0);
      twin_pending[c] = 1'b1;
    end else begin
      for (int p = 0; p < POLS; p++) begin
        int first;
        bit placed;
        first = 0;
        if (restart) twin_last_inner[c][p] = 0;
        if (jump) begin
          longint u;
          u = restart ? PHASES / 2 : unwrapped[c][p];
          if (lead) begin
            scores_t silent;
            step_t   silent_step;
            twin_sub_block(c, p, 0, CompSilent, 1'b0, 0);
            silent = sub_scores(FMT_8QAM, longint'(ctx_level[c]), z, p, 0);
            silent_step = unwrap_step(FMT_8QAM, window_of(tail_state[c][p], silent), u);
            u = silent_step.u;
            first = 1;
          end
          if (!restart && !lead) begin
            twin_mixed(c, p, u, placed);
            if (placed) first = 1;
          end else begin
            twin_jump(c, p, u);
          end
        end
        for (int j = first; j < Subs; j++) begin
          if (!jump && j == 0 && (rand32() % 4) == 0) begin
            twin_sub_block(c, p, j, CompSilent, 1'b0, 0);
          end else if (j == first || (rand32() % 4) != 0) begin
            twin_sub_block(c, p, j, twin_comp[c][p], twin_pair_b[c][p],
                           twin_gate[c][p] ? gate_inner(c, p) : twin_inner[c][p]);
          end else begin
            twin_variant(c, p, j);
          end
        end
      end
    end
    twin_left[c]--;
    ctx_angle[c] = twin_carrier[c][0];
    for (int k = 0; k < P; k++) phi[k] = phase_t'(rand32());
  endtask

  task automatic new_generation(input int c);
    if (!(ctx_started[c] && ctx_format[c] == FMT_8QAM && (rand32() % 4) == 0)) begin
      ctx_format[c] = ((rand32() % 2) == 0) ? pf_format_e'(rand32() % 4) : FMT_8QAM;
    end
    case (rand32() % 4)
      0: ctx_level[c] = 64 + int'(rand32() % 400);
      1: ctx_level[c] = 200;
      default: ctx_level[c] = 128;
    endcase
    ctx_angle[c] = 2.0 * Pi * uniform();
    twin_left[c] = 0;
    twin_pending[c] = 1'b0;
  endtask

  // CHECK
  expected_t expect_q[$];
  int        checks;

  task automatic compare(input expected_t e);
    if (desc_out.seq !== e.seq) $fatal(1, "block %0d: descriptor out of order", e.seq);
    if (s !== e.s) begin
      for (int p = 0; p < POLS; p++) begin
        for (int k = 0; k < P; k++) begin
          if (s[p][k] !== e.s[p][k]) begin
            $display("  s[%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", p, k, s[p][k].re,
                     s[p][k].im, e.s[p][k].re, e.s[p][k].im);
          end
        end
      end
      $fatal(1, "block %0d: phase search output differs", e.seq);
    end
    if (feed !== e.feed) begin
      for (int p = 0; p < POLS; p++) begin
        for (int a = 0; a < ADAPT_SYMS; a++) begin
          $display("  feed[%0d][%0d]: dec (%0d, %0d) theta %0d, expected (%0d, %0d) theta %0d", p,
                   a, feed.dec[p][a].re, feed.dec[p][a].im, feed.theta[p][a], e.feed.dec[p][a].re,
                   e.feed.dec[p][a].im, e.feed.theta[p][a]);
        end
      end
      $fatal(1, "block %0d: decision-directed feed differs", e.seq);
    end
    checks++;
  endtask

  task automatic check_reach();
    for (int f = 0; f < 4; f++) begin
      if (format_blocks[f] == 0) $fatal(1, "format %0d never ran", f);
    end
    for (int pair_b = 0; pair_b < 2; pair_b++) begin
      for (int e = TwinStep; e <= Half; e++) begin
        // Pair B never steps a full half of the range up, which the first rule maps to -Half
        if (fired_at[pair_b][e] == 0 && !(pair_b == 1 && e == Half))
          $fatal(1, "twin rule of pair %s never fired at e = %0d", pair_b ? "B" : "A", e);
      end
      if (stepped[pair_b][0] == 0 || stepped[pair_b][1] == 0)
        $fatal(1, "pair %s never stepped to t1 and to t2", pair_b ? "B" : "A");
      if (held[pair_b][1] == 0 || (TwinStep < TwinNear && held[pair_b][0] == 0))
        $fatal(1, "pair %s never held with bt at t1 and at t2", pair_b ? "B" : "A");
      if (below_step[pair_b] == 0)
        $fatal(1, "pair %s never one test phase short of the twin step", pair_b ? "B" : "A");
      if (both_pairs[pair_b] == 0)
        $fatal(1, "no clear window with both pairs stepped %s", pair_b ? "up" : "down");
    end
    if (opposite_b == 0) $fatal(1, "no pair B window a half range from u");
    if (no_pair == 0) $fatal(1, "no DP-8-QAM window without an outer pair");
    if (ambiguous_pair == 0)
      $fatal(1, "no ambiguous one-pair window that the twin rule would move");
    if (first_fired == 0 || first_tail == 0)
      $fatal(1, "twin rule never fired in a first window, or its tail flags never mattered");
    if (restart_fired == 0 || restart_cleared == 0)
      $fatal(1, "twin rule never fired after a restart, or the cleared flags never mattered");
    for (int pair_b = 0; pair_b < 2; pair_b++) begin
      if (gate_on[pair_b] == 0 || gate_off[pair_b] == 0)
        $fatal(
            1,
            "pair %s never passed the gate at %0d or never stopped at %0d",
            pair_b ? "B" : "A",
            TwinInner,
            TwinInner + 1
        );
    end
    if (split_on == 0 || split_off == 0)
      $fatal(1, "inner decisions of both sub-blocks never met at the gate's limit");
    if (carried_counts == 0) $fatal(1, "the tail's inner counts never decided a first window");
    if (restart_counts == 0) $fatal(1, "a restart never cleared inner counts that mattered");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) seed_random(32'h5eed_0b95 ^ (32'(seed) * 32'h9E37_79B9));
    desc_in = '0;
    z = '0;
    phi = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_started[c]  = 1'b0;
      twin_left[c]    = 0;
      twin_pending[c] = 1'b0;
      for (int p = 0; p < POLS; p++) begin
        twin_gate[c][p] = 1'b0;
        twin_last_inner[c][p] = 0;
      end
    end
    for (int f = 0; f < 4; f++) format_blocks[f] = 0;
    for (int pair_b = 0; pair_b < 2; pair_b++) begin
      for (int e = 0; e <= Half; e++) fired_at[pair_b][e] = 0;
      for (int far = 0; far < 2; far++) begin
        stepped[pair_b][far] = 0;
        held[pair_b][far] = 0;
      end
      below_step[pair_b] = 0;
      both_pairs[pair_b] = 0;
    end
    opposite_b = 0;
    no_pair = 0;
    ambiguous_pair = 0;
    first_fired = 0;
    first_tail = 0;
    restart_fired = 0;
    restart_cleared = 0;
    for (int pair_b = 0; pair_b < 2; pair_b++) begin
      gate_on[pair_b]  = 0;
      gate_off[pair_b] = 0;
    end
    split_on = 0;
    split_off = 0;
    carried_counts = 0;
    restart_counts = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < Blocks + LAT_BPS + 2; cyc++) begin
      @(negedge clk);
      if (desc_out.valid) begin
        if (expect_q.size() == 0) $fatal(1, "cycle %0d: output without input", cyc);
        compare(expect_q.pop_front());
      end

      desc_in = '0;
      if (cyc < Blocks && (rand32() % 6) != 0) begin
        int c;
        int kind;
        bit twin;
        c = int'(rand32() % CONTEXTS);
        desc_in.valid = 1'b1;
        desc_in.seq = SEQ_W'(cyc);
        desc_in.ctx = CTX_W'(c);
        if (!ctx_started[c] || (rand32() % ((ctx_format[c] == FMT_8QAM) ? 24 : 64)) == 0) begin
          new_generation(c);
          ctx_started[c]  = 1'b1;
          desc_in.restart = 1'b1;
        end
        desc_in.cfg.format = ctx_format[c];
        desc_in.cfg.sym_level = LEVEL_W'(ctx_level[c]);
        desc_in.cfg.foe_alpha = ALPHA_W'(rand32());
        twin = ctx_format[c] == FMT_8QAM && (twin_left[c] > 0 || (rand32() % 3) != 0);

        // The window after a silent lead holds 8 inner decisions and never passes the gate, so
        // two twin runs in three start on a restart of the same configuration instead.
        if (twin && twin_left[c] == 0 && (rand32() % 3) != 0) desc_in.restart = 1'b1;
        if (twin) begin
          twin_block(c, desc_in.restart);
        end else begin
          // Kind 3 is a silent block, whose decisions sit exactly on zero
          kind = ((rand32() % 20) == 0) ? 2 : ((rand32() % 4) == 0) ? 1 : 0;
          if ((rand32() % 32) == 0) kind = 3;
          make_block(c, kind);
        end
        format_blocks[ctx_format[c]]++;
        expect_q.push_back(reference(desc_in, z, phi));
      end else begin
        for (int p = 0; p < POLS; p++) begin
          for (int k = 0; k < P; k++) z[p][k] = cplx_t'(rand32());
        end
      end
    end
    if (expect_q.size() != 0) $fatal(1, "%0d blocks never came out", expect_q.size());
    $display("bps: %0d blocks checked, per format %0d %0d %0d %0d", checks, format_blocks[0],
             format_blocks[1], format_blocks[2], format_blocks[3]);
    for (int pair_b = 0; pair_b < 2; pair_b++) begin
      $write("bps: pair %s twin steps by e:", pair_b ? "B" : "A");
      for (int e = TwinStep; e <= Half; e++) $write(" %0d", fired_at[pair_b][e]);
      $display(", to t1 %0d, to t2 %0d, held at t1 %0d, at t2 %0d, short %0d, both pairs %0d",
               stepped[pair_b][0], stepped[pair_b][1], held[pair_b][0], held[pair_b][1],
               below_step[pair_b], both_pairs[pair_b]);
    end
    $display(
        "bps: %0d no pair, %0d ambiguous one-pair, %0d opposite, first windows %0d fired %0d on the tail, restarts %0d fired %0d on the clear",
        no_pair, ambiguous_pair, opposite_b, first_fired, first_tail, restart_fired,
        restart_cleared);
    $display(
        "bps: gate at %0d inner on A %0d B %0d, off A %0d B %0d, split on %0d off %0d, tail counts %0d, restart counts %0d",
        TwinInner, gate_on[0], gate_on[1], gate_off[0], gate_off[1], split_on, split_off,
        carried_counts, restart_counts);
    check_reach();
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: BPS bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
