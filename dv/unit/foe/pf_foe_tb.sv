// Self-checking unit testbench of the derotation and the frequency estimate in all four formats.

module pf_foe_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Blocks = 4000;
  localparam int SegmentBlocks = 40;
  localparam int LongGap = 40;
  localparam int WarmBlocks = 64;
  localparam int WatchdogCycles = Blocks * (LongGap + 2) + 400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t desc_in;
  sym_block_t y;
  pf_desc_t desc_out;
  sym_block_t z;
  lane_phase_t phi;
  logic estimate_valid;
  logic [CTX_W-1:0] estimate_ctx;
  phase_t estimate;

  pf_foe u_foe (
      .clk_i (clk),
      .rst_ni(rst_n),
      .desc_i(desc_in),
      .y_i   (y),
      .desc_o(desc_out),
      .z_o   (z),
      .phi_o (phi)
  );

  pf_foe_est u_est (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .desc_i (desc_in),
      .y_i    (y),
      .valid_o(estimate_valid),
      .ctx_o  (estimate_ctx),
      .freq_o (estimate)
  );

  // REFERENCE ARITHMETIC
  function automatic longint rnd_sat(input longint x, input int shift);
    return sat12((x + (longint'(1) <<< (shift - 1))) >>> shift);
  endfunction

  // DP-16-QAM ring of one symbol: 0 inner, 1 middle, 2 outer
  function automatic int ring(input value_t a, input longint level);
    longint magnitude;
    magnitude = a.re * a.re + a.im * a.im;
    if (magnitude < 6 * level * level) return 0;
    return (magnitude < 14 * level * level) ? 1 : 2;
  endfunction

  function automatic longint round_shift(input longint a, input int alpha);
    return (alpha == 0) ? a : (a + (longint'(1) <<< (alpha - 1))) >>> alpha;
  endfunction

  function automatic value_t square(input value_t a, input int shift);
    value_t result;
    result.re = rnd_sat(a.re * a.re - a.im * a.im, shift);
    result.im = rnd_sat(2 * a.re * a.im, shift);
    return result;
  endfunction

  function automatic longint cordic(input longint x, input longint y);
    longint atan_t[14] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};
    longint a;
    longint xs;
    longint ys;
    a = 0;
    if (x < 0) begin
      x = -x;
      y = -y;
      a = 32768;
    end
    for (int i = 0; i < 14; i++) begin
      xs = x >>> i;
      ys = y >>> i;
      if (y >= 0) begin
        x = x + ys;
        y = y - xs;
        a = modulo(a + atan_t[i], 65536);
      end else begin
        x = x - ys;
        y = y + xs;
        a = modulo(a - atan_t[i], 65536);
      end
    end
    return (a >= 32768) ? a - 65536 : a;
  endfunction

  // Lane k of a pilot-masked block is left out when (cnt + k - qp) mod N is 0, 1 or 2
  function automatic bit pilot_lane(input pf_desc_t desc, input int k);
    longint offset;
    if (!desc.frame.locked || desc.cfg.pilot_period == '0) return 1'b0;
    offset = modulo(longint'(desc.frame_pos) + k - longint'(desc.frame.qp),
                    longint'(desc.cfg.pilot_period));
    return offset <= 2;
  endfunction

  // REFERENCE STATE
  longint avg_re[CONTEXTS];
  longint avg_im[CONTEXTS];
  longint blocks[CONTEXTS];
  value_t last[CONTEXTS][POLS];
  longint phase[CONTEXTS];

  int masked_lanes;
  int wrapped_lanes;  // masked by a pilot of the frame before lane 0
  int zero_means;
  int format_blocks[4];
  int warm_blocks;  // DP-8-QAM blocks with c_b <= 64
  int warm_held;  // of those, blocks whose angle was not 0
  int warm_last;  // DP-8-QAM block 63
  int warm_first;  // DP-8-QAM block 64

  // Estimate of one block, f_b in 16-bit turns per symbol
  function automatic phase_t reference_estimate(input pf_desc_t desc, input sym_block_t yin);
    longint stat_re;
    longint stat_im;
    longint mean_re;
    longint mean_im;
    longint angle;
    phase_t estimate;
    int shift;
    int sv;
    int sw;
    int c;
    c  = int'(desc.ctx);
    sv = (desc.cfg.format == FMT_16QAM) ? 8 : 6;
    sw = (desc.cfg.format == FMT_16QAM) ? 11 : 9;
    if (desc.restart) begin
      avg_re[c] = 0;
      avg_im[c] = 0;
      blocks[c] = 0;
      for (int o = 0; o < POLS; o++) last[c][o] = '{0, 0};
    end

    // Statistic, DP-BPSK from the square of both polarizations' v summed
    stat_re = 0;
    stat_im = 0;
    for (int k = 0; k < P; k++) begin
      value_t v[POLS];
      int pair_ring[POLS];
      bit pilot;
      pilot = pilot_lane(desc, k);
      if (pilot) masked_lanes++;
      if (pilot && modulo(
              longint'(desc.frame_pos) + k - longint'(desc.frame.qp),
              longint'(desc.cfg.pilot_period)
          ) > k)
        wrapped_lanes++;
      for (int o = 0; o < POLS; o++) begin
        value_t now;
        int now_ring;
        int before_ring;
        now.re = longint'(yin[o][k].re);
        now.im = longint'(yin[o][k].im);
        v[o].re = rnd_sat(now.re * last[c][o].re + now.im * last[c][o].im, sv);
        v[o].im = rnd_sat(now.im * last[c][o].re - now.re * last[c][o].im, sv);
        now_ring = ring(now, longint'(desc.cfg.sym_level));
        before_ring = ring(last[c][o], longint'(desc.cfg.sym_level));
        // -1 for a pair with a middle-ring point, else the number of outer points
        pair_ring[o] = (now_ring == 1 || before_ring == 1) ? -1 : now_ring / 2 + before_ring / 2;
        last[c][o] = now;
      end
      if (pilot) continue;
      if (desc.cfg.format == FMT_BPSK) begin
        value_t pair;
        value_t w;
        pair.re = sat12(v[0].re + v[1].re);
        pair.im = sat12(v[0].im + v[1].im);
        w = square(pair, sw);
        stat_re += w.re;
        stat_im += w.im;
      end else begin
        for (int o = 0; o < POLS; o++) begin
          value_t w;
          value_t q;
          w = square(v[o], sw);
          q = square(w, sw);
          // DP-16-QAM takes inner and outer ring pairs only
          if (desc.cfg.format == FMT_16QAM && pair_ring[o] < 0) q = '{0, 0};
          // DP-8-QAM takes inner pairs only
          if (desc.cfg.format == FMT_8QAM && v[o].re * v[o].re + v[o].im * v[o].im >= (1 << 19))
            q = '{0, 0};
          stat_re += q.re;
          stat_im += q.im;
        end
      end
    end

    // Average, mean and angle
    avg_re[c] = avg_re[c] - round_shift(avg_re[c], int'(desc.cfg.foe_alpha)) + stat_re;
    avg_im[c] = avg_im[c] - round_shift(avg_im[c], int'(desc.cfg.foe_alpha)) + stat_im;
    if (blocks[c] < (1 << 15)) blocks[c]++;
    shift = 0;
    while ((longint'(2) <<< shift) <= blocks[c]) shift++;
    if (shift > int'(desc.cfg.foe_alpha) || desc.cfg.format != FMT_16QAM)
      shift = int'(desc.cfg.foe_alpha);
    mean_re = round_shift(avg_re[c], shift);
    mean_im = round_shift(avg_im[c], shift);
    format_blocks[desc.cfg.format]++;
    if (mean_re == 0 && mean_im == 0) begin
      zero_means++;
      angle = 0;
    end else begin
      angle = cordic(mean_re, mean_im);
    end
    estimate = PHASE_W'(angle >>> ((desc.cfg.format == FMT_BPSK) ? 1 : 2));

    // DP-8-QAM holds the estimate at 0 while c_b <= 64
    if (desc.cfg.format == FMT_8QAM) begin
      if (blocks[c] == WarmBlocks) warm_last++;
      if (blocks[c] == WarmBlocks + 1) warm_first++;
      if (blocks[c] <= WarmBlocks) begin
        warm_blocks++;
        if (estimate != '0) warm_held++;
        estimate = '0;
      end
    end
    return estimate;
  endfunction

  // Derotation of one block by its applied frequency
  function automatic void reference_derotation(input pf_desc_t desc, input sym_block_t yin,
                                               output sym_block_t zout, output lane_phase_t pout);
    longint g;
    int c;
    c = int'(desc.ctx);
    g = desc.cfg.foe_en ? longint'(desc.freq) : 0;
    if (desc.restart) phase[c] = 0;
    for (int k = 0; k < P; k++) begin
      longint phi_k;
      phi_k   = modulo(phase[c] + longint'(k + 1) * g, 65536);
      pout[k] = PHASE_W'(phi_k);
      for (int o = 0; o < POLS; o++) begin
        value_t now;
        value_t out;
        now.re = longint'(yin[o][k].re);
        now.im = longint'(yin[o][k].im);
        out = derot(now, phi_k >> 6);
        zout[o][k].re = SYM_W'(out.re);
        zout[o][k].im = SYM_W'(out.im);
      end
    end
    phase[c] = modulo(phase[c] + longint'(P) * g, 65536);
  endfunction

  // STIMULUS STATE
  pf_format_e ctx_format[CONTEXTS];
  int ctx_level[CONTEXTS];
  int ctx_alpha[CONTEXTS];
  int ctx_period[CONTEXTS];
  int ctx_count[CONTEXTS];  // frame position of the next block
  pf_frame_t ctx_frame[CONTEXTS];
  phase_t ctx_freq[CONTEXTS];  // applied frequency
  phase_t ctx_last_estimate[CONTEXTS];
  bit ctx_foe_en[CONTEXTS];
  real ctx_angle[CONTEXTS];
  real ctx_offset[CONTEXTS];
  bit ctx_started[CONTEXTS];

  // Noisy points of the context's format under a frequency offset, raw values or zeros
  task automatic make_block(input int c, input int kind);
    for (int k = 0; k < P; k++) begin
      for (int o = 0; o < POLS; o++) begin
        real re;
        real im;
        real noise;
        re = real'(point(ctx_format[c] == FMT_8QAM || ctx_format[c] == FMT_16QAM, ctx_level[c]));
        im = (ctx_format[c] == FMT_BPSK) ? 0.0 :
            real'(point(ctx_format[c] == FMT_16QAM, ctx_level[c]));
        noise = real'(ctx_level[c]) * 0.1;
        re += noise * (uniform() - 0.5);
        im += noise * (uniform() - 0.5);
        y[o][k].re = SYM_W'(sat12(round_away(re * $cos(ctx_angle[c]) - im * $sin(ctx_angle[c]))));
        y[o][k].im = SYM_W'(sat12(round_away(re * $sin(ctx_angle[c]) + im * $cos(ctx_angle[c]))));
        if (kind == 1) y[o][k] = cplx_t'(rand32());
        if (kind == 2) y[o][k] = '0;
      end
      ctx_angle[c] += ctx_offset[c];
    end
  endtask

  task automatic new_generation(input int c);
    ctx_format[c] = pf_format_e'(rand32() % 4);
    ctx_level[c]  = ((rand32() % 4) == 0) ? 64 + int'(rand32() % 300) : 128;
    ctx_alpha[c]  = ((rand32() % 2) == 0) ? int'(rand32() % 16) : 4 + int'(rand32() % 5);
    ctx_period[c] = ((rand32() % 4) == 0) ? 0 : rand_range(PERIOD_MIN, PERIOD_MAX);
    ctx_count[c]  = 0;
    ctx_frame[c]  = '0;
    ctx_freq[c]   = '0;
    ctx_angle[c]  = 2.0 * Pi * uniform();
    ctx_offset[c] = 0.2 * (uniform() - 0.5);
  endtask

  // A record applied ahead of this block: new frequency and frame state
  task automatic apply_record(input int c);
    case (rand32() % 4)
      0: ctx_freq[c] = phase_t'(rand32());
      1: ctx_freq[c] = phase_t'(rand_range(-400, 400));
      default: ctx_freq[c] = ctx_last_estimate[c];
    endcase
    if (ctx_period[c] != 0) begin
      ctx_frame[c].locked = (rand32() % 4) != 0;
      ctx_frame[c].qp = PERIOD_W'(rand32() % 32'(ctx_period[c]));
    end
  endtask

  // CHECK
  typedef struct {
    int cycle;
    logic [SEQ_W-1:0] seq;
    sym_block_t z;
    lane_phase_t phi;
  } derotation_t;

  typedef struct {
    int cycle;
    logic [CTX_W-1:0] ctx;
    phase_t freq;
  } estimate_t;

  derotation_t derotation_q[$];
  estimate_t estimate_q[$];
  int derotation_checks;
  int estimate_checks;
  int cycle;

  task automatic check_derotation();
    derotation_t e;
    if (derotation_q.size() == 0) $fatal(1, "cycle %0d: derotation output without input", cycle);
    e = derotation_q.pop_front();
    if (cycle - e.cycle != LAT_FOE)
      $fatal(
          1, "block %0d: derotation after %0d cycles, expected %0d", e.seq, cycle - e.cycle, LAT_FOE
      );
    if (desc_out.seq !== e.seq) $fatal(1, "block %0d: descriptor out of order", e.seq);
    if (phi !== e.phi) begin
      for (int k = 0; k < P; k++) begin
        if (phi[k] !== e.phi[k]) $display("  phi[%0d] = %0d, expected %0d", k, phi[k], e.phi[k]);
      end
      $fatal(1, "block %0d: lane phases differ", e.seq);
    end
    if (z !== e.z) $fatal(1, "block %0d: derotated symbols differ", e.seq);
    derotation_checks++;
  endtask

  task automatic check_estimate();
    estimate_t e;
    if (estimate_q.size() == 0) $fatal(1, "cycle %0d: estimate without input", cycle);
    e = estimate_q.pop_front();
    if (cycle - e.cycle != LAT_FOE_EST)
      $fatal(
          1,
          "cycle %0d: estimate after %0d cycles, expected %0d",
          cycle,
          cycle - e.cycle,
          LAT_FOE_EST
      );
    if (estimate_ctx !== e.ctx)
      $fatal(1, "cycle %0d: estimate of context %0d, expected %0d", cycle, estimate_ctx, e.ctx);
    if (estimate !== e.freq)
      $fatal(
          1,
          "cycle %0d: context %0d estimate %0d, expected %0d",
          cycle,
          e.ctx,
          $signed(
              estimate
          ),
          $signed(
              e.freq
          )
      );
    estimate_checks++;
  endtask

  // SCHEDULE
  // Each segment picks a pattern: random contexts with short gaps, one context back to back,
  // contexts in turn back to back, or random contexts with long gaps.
  int pattern;
  int gap;
  int turn;
  int turn_contexts;
  int last_ctx;
  int back_to_back;
  int interleaved;
  int restarts;
  int foe_off_blocks;
  int ctx_prev_cycle [CONTEXTS];

  function automatic pf_desc_t junk_desc();
    pf_desc_t desc;
    for (int i = 0; i < $bits(pf_desc_t); i++) desc[i] = rand32() % 2 == 1;
    desc.valid = 1'b0;
    return desc;
  endfunction

  function automatic int pick_context();
    case (pattern)
      1: return last_ctx;
      2: begin
        turn = (turn + 1) % turn_contexts;
        return turn;
      end
      default: return ((rand32() % 3) == 0) ? 0 : int'(rand32() % CONTEXTS);
    endcase
  endfunction

  function automatic int pick_gap();
    case (pattern)
      1, 2: return 0;
      3: return int'(rand32() % LongGap);
      default: return ((rand32() % 3) == 0) ? int'(rand32() % 4) : 0;
    endcase
  endfunction

  initial begin
    int seed;
    int issued;
    seed_random(32'h5eed_0f0e);
    if ($value$plusargs("seed=%d", seed)) seed_random(32'h5eed_0f0e ^ (32'(seed) * 32'h9E37_79B9));

    desc_in = '0;
    y = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_started[c] = 1'b0;
      ctx_foe_en[c] = 1'b1;
      ctx_last_estimate[c] = '0;
      ctx_prev_cycle[c] = -100;
    end
    for (int f = 0; f < 4; f++) format_blocks[f] = 0;
    masked_lanes = 0;
    wrapped_lanes = 0;
    zero_means = 0;
    warm_blocks = 0;
    warm_held = 0;
    warm_last = 0;
    warm_first = 0;
    derotation_checks = 0;
    estimate_checks = 0;
    back_to_back = 0;
    interleaved = 0;
    restarts = 0;
    foe_off_blocks = 0;
    last_ctx = 0;
    turn = 0;
    turn_contexts = CONTEXTS;
    pattern = 0;
    gap = 0;
    issued = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (
        cycle = 0; issued < Blocks || derotation_q.size() != 0 || estimate_q.size() != 0; cycle++
    ) begin
      @(negedge clk);
      if (desc_out.valid) check_derotation();
      if (estimate_valid) check_estimate();

      // Idle cycles carry junk that no state may take
      desc_in = junk_desc();
      for (int o = 0; o < POLS; o++) begin
        for (int k = 0; k < P; k++) y[o][k] = cplx_t'(rand32());
      end
      if (issued >= Blocks) continue;
      if (gap > 0) begin
        gap--;
        continue;
      end

      if (issued % SegmentBlocks == 0) begin
        pattern = int'(rand32() % 4);
        turn_contexts = rand_range(2, CONTEXTS);
      end
      begin
        int c;
        phase_t freq;
        c = pick_context();
        desc_in = '0;
        desc_in.valid = 1'b1;
        desc_in.seq = SEQ_W'(issued);
        desc_in.ctx = CTX_W'(c);
        if (!ctx_started[c] || (rand32() % 64) == 0) begin
          new_generation(c);
          ctx_started[c]  = 1'b1;
          desc_in.restart = 1'b1;
          restarts++;
        end else if ((rand32() % 6) == 0) begin
          apply_record(c);
        end
        if ((rand32() % (ctx_foe_en[c] ? 80 : 10)) == 0) ctx_foe_en[c] = !ctx_foe_en[c];
        desc_in.freq = ctx_freq[c];
        desc_in.frame = ctx_frame[c];
        desc_in.frame_pos = PERIOD_W'(ctx_count[c]);
        desc_in.cfg.format = ctx_format[c];
        desc_in.cfg.sym_level = LEVEL_W'(ctx_level[c]);
        desc_in.cfg.foe_alpha = ALPHA_W'(ctx_alpha[c]);
        desc_in.cfg.pilot_period = PERIOD_W'(ctx_period[c]);
        desc_in.cfg.foe_en = ctx_foe_en[c];
        if (ctx_period[c] != 0) ctx_count[c] = (ctx_count[c] + P) % ctx_period[c];
        case (rand32() % 24)
          0: make_block(c, 1);
          1: make_block(c, 2);
          default: make_block(c, 0);
        endcase

        if (!desc_in.cfg.foe_en && desc_in.freq != '0) foe_off_blocks++;
        if (cycle - ctx_prev_cycle[c] == 1) back_to_back++;
        if (cycle - ctx_prev_cycle[c] == 2 && last_ctx != c) interleaved++;
        ctx_prev_cycle[c] = cycle;
        last_ctx = c;

        begin
          derotation_t d;
          d.cycle = cycle;
          d.seq   = desc_in.seq;
          reference_derotation(desc_in, y, d.z, d.phi);
          derotation_q.push_back(d);
        end
        freq = reference_estimate(desc_in, y);
        ctx_last_estimate[c] = freq;
        estimate_q.push_back('{cycle: cycle, ctx: CTX_W'(c), freq: freq});
        issued++;
        gap = pick_gap();
      end
    end

    @(negedge clk);
    if (desc_out.valid || estimate_valid) $fatal(1, "output after the last block");
    for (int f = 0; f < 4; f++) begin
      if (format_blocks[f] == 0) $fatal(1, "format %0d never ran", f);
    end
    if (masked_lanes == 0 || wrapped_lanes == 0)
      $fatal(1, "no pilot lane or no wrapped pilot pair masked");
    if (zero_means == 0) $fatal(1, "no zero mean");
    if (warm_held == 0) $fatal(1, "no DP-8-QAM estimate held at 0 before block 64");
    if (warm_last == 0 || warm_first == 0)
      $fatal(1, "no DP-8-QAM generation ran through blocks 63 and 64");
    if (foe_off_blocks == 0) $fatal(1, "no block with foe_en clear and a frequency applied");
    if (back_to_back == 0 || interleaved == 0) $fatal(1, "no back-to-back or interleaved blocks");
    $display("PASS");
    $display("foe: %0d derotations and %0d estimates checked, per format %0d %0d %0d %0d",
             derotation_checks, estimate_checks, format_blocks[0], format_blocks[1],
             format_blocks[2], format_blocks[3]);
    $display(
        "foe: %0d restarts, %0d back to back, %0d interleaved, %0d foe_en clear, %0d pilot lanes (%0d wrapped), %0d zero means",
        restarts, back_to_back, interleaved, foe_off_blocks, masked_lanes, wrapped_lanes,
        zero_means);
    $display("foe: %0d DP-8-QAM blocks held at 0 (%0d with an angle), %0d reached block 64",
             warm_blocks, warm_held, warm_first);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: FOE bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
