// Self-checking unit testbench of the adaptation engine against the period-end record rules.

module pf_adapt_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int RandomBlocks = 2400;
  localparam int MaxDistance = 20;
  localparam int DistanceRepeats = 24;
  localparam int Drain = 80;
  localparam int LargestRuns = 4;
  localparam int LargestPeriod = 1 << UPD_LOG2_MAX;  // blocks
  localparam int LargestSpacing = 3;  // cycles between its blocks, at most
  localparam int ScriptedLog2[2] = '{2, 3};
  localparam int ScriptedPeriods = 25;  // over the three generations of a run
  localparam bit AdaptPattern[8] = '{1, 0, 0, 1, 0, 1, 1, 0};  // adapt_en per period
  localparam int ScriptedSpacing = 3;
  localparam int MaxCycles = RandomBlocks + MaxDistance * MaxDistance * DistanceRepeats
      + LargestRuns * LargestPeriod * LargestSpacing
      + 2 * ScriptedPeriods * (1 << ScriptedLog2[1]) * ScriptedSpacing + 14 * Drain;
  localparam int WatchdogCycles = MaxCycles + 400;
  localparam int Lead = AT_RECORD + 1;  // cycles from issue to the last input of a block

  localparam int ModeCma = 0;
  localparam int ModeRde = 1;
  localparam int ModeDd = 2;

  localparam longint CmaErrorHigh = (longint'(1) <<< (CMA_ERR_W - 1)) - 1;
  localparam longint ErrorHigh = (longint'(1) <<< (ERR_W - 1)) - 1;

  // CLOCK AND RESET
  // The reset falls at time 1, so that the simulator, which starts every
  // register unknown, sees an edge before the first clock.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  initial #1 rst_n = 1'b0;

  // DUT
  pf_desc_t ffe_desc;
  ext_block_t ffe_ext;
  pf_desc_t y_desc;
  sym_block_t y;
  pf_desc_t feed_desc;
  pf_dd_feed_t feed;
  pf_update_t update;
  pf_frame_t frame;
  phase_t freq;
  logic [CONTEXTS-1:0] past_cma;

  pf_adapt u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ffe_desc_i (ffe_desc),
      .ffe_ext_i  (ffe_ext),
      .y_desc_i   (y_desc),
      .y_i        (y),
      .feed_desc_i(feed_desc),
      .feed_i     (feed),
      .frame_i    (frame),
      .freq_i     (freq),
      .update_o   (update),
      .dd_mode_o  (past_cma)
  );

  // ARITHMETIC OF THE SPECIFICATION
  function automatic longint rnd(input longint x, input int n);
    if (n == 0) return x;
    return (x + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  function automatic longint sat(input longint x, input int w);
    longint high;
    high = (longint'(1) <<< (w - 1)) - 1;
    if (x > high) return high;
    if (x < -high - 1) return -high - 1;
    return x;
  endfunction

  function automatic longint ring_radius(input int ring, input longint level);
    return (longint'(ring) * level * level) >>> 8;
  endfunction

  // Ring list of the format in units of L^2
  function automatic int ring_count(input pf_format_e format);
    case (format)
      FMT_8QAM:  return 2;
      FMT_16QAM: return 3;
      default:   return 1;
    endcase
  endfunction

  function automatic int ring_number(input pf_format_e format, input int entry);
    if (format == FMT_BPSK) return 1;
    return (entry == 0) ? 2 : (entry == 1) ? 10 : 18;
  endfunction

  // STATISTICS
  int ties[2];  // between the first and second, and the second and third ring
  int chosen[3];
  int updates_by_mode[3];
  int bpsk_updates_past_cma;
  int saturated_errors;
  int wide_errors;  // past 12 bits, short of saturation
  int half_updates[3];
  longint largest_gradient;
  int kept_rde;  // blocks whose own rde differs from their period's
  int kept_cma;  // blocks whose own cma_periods would give another mode
  int resumed_in_cma;  // CMA updates after more than cma_periods periods with adapt_en clear
  int idle_records;  // adapt_en clear at the period end
  int idle_discarded;  // of those, with a nonzero gradient left in the bank
  int adapt_switched_on;  // period ends whose adapt_en differs from the previous one's
  int adapt_switched_off;
  int longest_record;  // cycles from issue

  // ERRORS
  // Radius-directed error with the nearest ring, the smaller on a tie. With
  // one radius given it is the CMA error.
  task automatic ring_error(input cplx_t value, input longint radii[3], input int count,
                            output longint re, output longint im);
    longint m;
    longint radius;
    longint best;
    int best_entry;
    m = (longint'(value.re) * value.re + longint'(value.im) * value.im) >>> 8;
    best_entry = 0;
    best = (m > radii[0]) ? m - radii[0] : radii[0] - m;
    for (int entry = 1; entry < count; entry++) begin
      longint distance;
      distance = (m > radii[entry]) ? m - radii[entry] : radii[entry] - m;
      if (distance == best && radii[entry] != radii[best_entry]) ties[entry-1]++;
      if (distance < best) begin
        best = distance;
        best_entry = entry;
      end
    end
    if (count > 1) chosen[best_entry]++;
    radius = radii[best_entry];
    re = sat(rnd(longint'(value.re) * (radius - m), CMA_ERR_SHIFT), CMA_ERR_W);
    im = sat(rnd(longint'(value.im) * (radius - m), CMA_ERR_SHIFT), CMA_ERR_W);
    if (re == CmaErrorHigh || re == -CmaErrorHigh - 1) saturated_errors++;
    else if (re > ErrorHigh || re < -ErrorHigh - 1) wide_errors++;
  endtask

  task automatic dd_error(input cplx_t s, input cdec_t d, input phase_t theta, output longint re,
                          output longint im);
    longint eps_re;
    longint eps_im;
    int index;
    eps_re = longint'(d.re) - longint'(s.re);
    eps_im = longint'(d.im) - longint'(s.im);
    index = int'(theta >> 6);
    re = sat(rnd(eps_re * cos_t(index) - eps_im * sin_t(index), 10), ERR_W);
    im = sat(rnd(eps_im * cos_t(index) + eps_re * sin_t(index), 10), ERR_W);
  endtask

  // Nearest point per component; the magnitude is 3L above 2L on 4-level axes
  function automatic logic signed [DEC_W-1:0] nearest(input sym_t value, input longint level,
                                                      input bit four_levels);
    longint magnitude;
    magnitude = level;
    if (four_levels && ((value > 2 * level) || (-longint'(value) > 2 * level))) begin
      magnitude = 3 * level;
    end
    return DEC_W'((value >= 0) ? magnitude : -magnitude);
  endfunction

  // Update component: step 2^-mu, or 1.5 * 2^-mu with half set
  function automatic logic signed [TAP_STORE_W-1:0] update_step(input longint gradient,
                                                                input int mu, input bit half);
    return TAP_STORE_W'(sat(rnd((half ? 3 : 2) * gradient, mu + 1), TAP_STORE_W));
  endfunction

  // CONTEXT STATE OF THE REFERENCE
  typedef struct {
    bit started;
    int gen;
    int seq;
    int restart_seq;
    int periods;
    int idle_periods;  // period ends with adapt_en clear since the last update
    bit past_cma;  // mode of the current period
    bit period_rde;
    bit held;  // no random restart or setting change
    bit clipped;  // largest inputs and outputs
    bit restart_next;
    bit last_adapt;  // adapt_en of the last period end
    bit any_end;  // a period of this generation has ended
    pf_cfg_t cfg;
    longint g_re[POLS][POLS][TAPS];
    longint g_im[POLS][POLS][TAPS];
  } context_t;

  context_t context_state[CONTEXTS];

  typedef struct {
    int issue;
    pf_update_t update;
  } expected_t;

  expected_t expected[$];

  // STIMULUS
  pf_desc_t desc_at[MaxCycles + Lead];
  ext_block_t ext_at[MaxCycles + Lead];
  sym_block_t y_at[MaxCycles + Lead];
  pf_dd_feed_t feed_at[MaxCycles + Lead];
  pf_frame_t frame_at[MaxCycles + Lead];
  phase_t freq_at[MaxCycles + Lead];
  int issued;
  int cycles_used;

  // A symbol with (re^2 + im^2) >>> 8 equal to target where one can be found quickly
  function automatic cplx_t symbol_at(input longint target);
    longint power;
    longint low_re;
    longint high_re;
    cplx_t  value;
    if (target < 0) target = 0;
    power = 256 * target;
    if (power > 2 * 2047 * 2047) power = 2 * 2047 * 2047;
    low_re  = (power > 2047 * 2047) ? longint'($ceil($sqrt(real'(power - 2047 * 2047)))) : 0;
    high_re = longint'($floor($sqrt(real'(power))));
    if (high_re > 2047) high_re = 2047;
    value = '0;
    for (int attempt = 0; attempt < 16; attempt++) begin
      longint re;
      longint im;
      re = low_re + longint'(rand32() % 32'(high_re - low_re + 1));
      im = longint'($ceil($sqrt(real'(power - re * re))));
      while (im > 0 && re * re + (im - 1) * (im - 1) >= power) im--;
      while (re * re + im * im < power) im++;
      if (im > 2047) continue;
      value.re = SYM_W'((rand32() % 2 == 0) ? re : -re);
      value.im = SYM_W'((rand32() % 2 == 0) ? im : -im);
      if (((re * re + im * im) >>> 8) == target) break;
    end
    return value;
  endfunction

  // FFE output lane aimed at a ring, a tie between rings, or anywhere
  function automatic cplx_t ring_symbol(input pf_cfg_t cfg);
    longint radii[3];
    longint level;
    int kind;
    level = longint'(cfg.sym_level);
    for (int entry = 0; entry < 3; entry++) begin
      radii[entry] = ring_radius(ring_number(cfg.format, entry), level);
    end
    kind = rand_range(0, 9);
    if (kind < 3) return symbol_at((radii[0] + radii[1] + rand_range(-1, 1)) / 2);
    if (kind < 6) return symbol_at((radii[1] + radii[2] + rand_range(-1, 1)) / 2);
    if (kind < 8) return symbol_at(radii[rand_range(0, 2)] + rand_range(-3, 3));
    return cplx_t'(rand32());
  endfunction

  // Mostly steps that keep the larger updates short of saturation
  function automatic logic [MU_W-1:0] new_mu();
    return MU_W'((rand32() % 8 == 0) ? rand_range(0, 31) : rand_range(0, 12));
  endfunction

  task automatic new_settings(inout pf_cfg_t cfg);
    cfg.mu_cma = new_mu();
    cfg.mu_cma_half = rand32() % 2 == 0;
    cfg.mu_dd = new_mu();
    cfg.mu_dd_half = rand32() % 2 == 0;
    cfg.rde = rand32() % 2 == 0;
    cfg.adapt_en = rand32() % 8 != 0;
    cfg.cma_periods = CMA_PERIODS_W'(rand_range(0, 3));
    cfg.cma_radius = RADIUS_W'((rand32() % 8 == 0) ? rand32() : 32'(rand_range(0, 2000)));
    cfg.sym_level = LEVEL_W'((rand32() % 8 == 0) ? rand32() : 32'(rand_range(1, 300)));
    cfg.foe_en = rand32() % 2 == 0;
  endtask

  // A share whose update delay the period length covers, U * PENDING >= D
  function automatic int legal_groups(input int upd_log2);
    int most;
    most = (PENDING << upd_log2) / UPDATE_PERIODS;
    if (most > GROUPS) most = GROUPS;
    return rand_range(1, most);
  endfunction

  // The shortest period that a share allows
  function automatic int shortest_log2(input int groups);
    int upd_log2;
    upd_log2 = 0;
    while ((PENDING << upd_log2) < int'(update_delay(SHARE_W'(groups)))) upd_log2++;
    return upd_log2;
  endfunction

  task automatic set_share(inout pf_cfg_t cfg, input int groups);
    cfg.groups = SHARE_W'(groups);
    cfg.delay  = DELAY_W'(update_delay(cfg.groups));
  endtask

  task automatic new_generation(input int ctx);
    pf_cfg_t cfg;
    cfg = CFG_RESET;
    cfg.format = pf_format_e'(rand32() % 4);
    set_share(cfg, rand_range(1, GROUPS));
    cfg.upd_log2 = UPD_LOG2_W'(rand_range(shortest_log2(int'(cfg.groups)), 3));
    new_settings(cfg);
    context_state[ctx].cfg = cfg;
    context_state[ctx].gen = (context_state[ctx].gen + 1) % (1 << GEN_W);
    context_state[ctx].seq = (context_state[ctx].seq + rand_range(1, 5)) % (1 << SEQ_W);
    context_state[ctx].restart_seq = context_state[ctx].seq;
    context_state[ctx].periods = 0;
    context_state[ctx].idle_periods = 0;
    context_state[ctx].any_end = 1'b0;
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          context_state[ctx].g_re[o][i][t] = 0;
          context_state[ctx].g_im[o][i][t] = 0;
        end
      end
    end
  endtask

  // A whole CMA period of the longest length with clipped errors: y = 2047 + j2047 and a radius
  // of 0 give the error -32768 - j32768, and x = -128 - j128 on input X makes every term 2^23.
  task automatic largest_generation(input int ctx);
    new_generation(ctx);
    context_state[ctx].cfg.upd_log2 = UPD_LOG2_W'(UPD_LOG2_MAX);
    set_share(context_state[ctx].cfg, legal_groups(UPD_LOG2_MAX));
    context_state[ctx].cfg.cma_periods = CMA_PERIODS_W'(1);
    context_state[ctx].cfg.cma_radius = '0;
    context_state[ctx].cfg.adapt_en = 1'b1;
    context_state[ctx].held = 1'b1;
    context_state[ctx].clipped = 1'b1;
    context_state[ctx].restart_next = 1'b1;
  endtask

  // A generation whose settings change only where the caller commits them
  task automatic scripted_generation(input int ctx, input int upd_log2, input int cma_periods,
                                     input bit rde, input bit adapt_en);
    new_generation(ctx);
    context_state[ctx].cfg.upd_log2 = UPD_LOG2_W'(upd_log2);
    set_share(context_state[ctx].cfg, legal_groups(upd_log2));
    context_state[ctx].cfg.cma_periods = CMA_PERIODS_W'(cma_periods);
    context_state[ctx].cfg.rde = rde;
    context_state[ctx].cfg.adapt_en = adapt_en;
    context_state[ctx].held = 1'b1;
    context_state[ctx].restart_next = 1'b1;
  endtask

  // Issues one block of a context in the given cycle and runs the reference on it
  task automatic issue_block(input int cycle, input int ctx);
    pf_desc_t desc;
    pf_cfg_t cfg;
    bit restart;
    int n;
    int mode;
    longint radii[3];
    int count;
    pf_update_t result;

    restart = context_state[ctx].restart_next || !context_state[ctx].started
        || (!context_state[ctx].held && rand32() % 64 == 0);
    if (restart) begin
      if (!context_state[ctx].restart_next) new_generation(ctx);
      context_state[ctx].restart_next = 1'b0;
      context_state[ctx].started = 1'b1;
    end else begin
      context_state[ctx].seq = (context_state[ctx].seq + 1) % (1 << SEQ_W);
      if (!context_state[ctx].held && rand32() % 16 == 0) new_settings(context_state[ctx].cfg);
    end
    cfg = context_state[ctx].cfg;

    desc = '0;
    desc.valid = 1'b1;
    desc.ctx = CTX_W'(ctx);
    desc.seq = SEQ_W'(context_state[ctx].seq);
    desc.epoch = EPOCH_W'(rand32());
    desc.gen = GEN_W'(context_state[ctx].gen);
    desc.restart = restart;
    desc.cfg = cfg;
    desc_at[cycle] = desc;

    for (int i = 0; i < POLS; i++) begin
      for (int s = 0; s < SAMPLES + TAIL; s++) begin
        if (context_state[ctx].clipped && i == 0) begin
          ext_at[cycle][i][s] = csample_t'{re: -128, im: -128};
        end else begin
          ext_at[cycle][i][s] = csample_t'(rand32());
        end
      end
    end
    for (int o = 0; o < POLS; o++) begin
      for (int k = 0; k < P; k++) begin
        y_at[cycle][o][k] = context_state[ctx].clipped ? cplx_t'{re: 2047, im: 2047} :
            ring_symbol(cfg);
      end
    end
    for (int o = 0; o < POLS; o++) begin
      for (int a = 0; a < ADAPT_SYMS; a++) begin
        cplx_t s;
        s = cplx_t'(rand32());
        if (rand32() % 4 != 0) begin
          s.re = s.re >>> 2;
          s.im = s.im >>> 2;
        end
        feed_at[cycle].sym[o][a] = s;
        feed_at[cycle].dec[o][a].re =
            nearest(s.re, longint'(cfg.sym_level), cfg.format inside {FMT_8QAM, FMT_16QAM});
        feed_at[cycle].dec[o][a].im =
            nearest(s.im, longint'(cfg.sym_level), cfg.format == FMT_16QAM);
        if (cfg.format == FMT_BPSK) feed_at[cycle].dec[o][a].im = '0;
        feed_at[cycle].theta[o][a] = phase_t'(rand32());
      end
    end
    frame_at[cycle] = pf_frame_t'(rand32());
    freq_at[cycle] = phase_t'(rand32());

    // Mode of the period, decided at its first block
    n = (context_state[ctx].seq - context_state[ctx].restart_seq + (1 << SEQ_W)) % (1 << SEQ_W);
    if (n % (1 << cfg.upd_log2) == 0) begin
      context_state[ctx].past_cma   = context_state[ctx].periods >= int'(cfg.cma_periods);
      context_state[ctx].period_rde = cfg.rde;
    end else begin
      if (context_state[ctx].past_cma && context_state[ctx].period_rde != cfg.rde) kept_rde++;
      if (context_state[ctx].past_cma != (context_state[ctx].periods >= int'(cfg.cma_periods))) begin
        kept_cma++;
      end
    end
    mode = !context_state[ctx].past_cma ? ModeCma :
        context_state[ctx].period_rde ? ModeRde : ModeDd;
    if (mode == ModeCma) begin
      radii[0] = longint'(cfg.cma_radius);
      count = 1;
    end else begin
      for (int entry = 0; entry < 3; entry++) begin
        radii[entry] = ring_radius(ring_number(cfg.format, entry), longint'(cfg.sym_level));
      end
      count = ring_count(cfg.format);
    end

    // Gradient
    for (int a = 0; a < ADAPT_SYMS; a++) begin
      int k;
      longint e_re[POLS];
      longint e_im[POLS];
      k = a * P / ADAPT_SYMS;
      for (int o = 0; o < POLS; o++) begin
        if (mode == ModeDd) begin
          dd_error(feed_at[cycle].sym[o][a], feed_at[cycle].dec[o][a], feed_at[cycle].theta[o][a],
                   e_re[o], e_im[o]);
        end else begin
          ring_error(y_at[cycle][o][k], radii, count, e_re[o], e_im[o]);
        end
      end
      if (mode == ModeCma || cfg.format == FMT_BPSK) begin
        e_re[1] = 0;
        e_im[1] = 0;
      end
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            csample_t x;
            x = ext_at[cycle][i][2*k+t+((TAPS-1)/2)%2];
            context_state[ctx].g_re[o][i][t] += e_re[o] * x.re + e_im[o] * x.im;
            context_state[ctx].g_im[o][i][t] += e_im[o] * x.re - e_re[o] * x.im;
          end
        end
      end
    end

    // Period end, counted only with adapt_en set, and a record either way
    if ((n + 1) % (1 << cfg.upd_log2) == 0) begin
      bit gradient_left;
      gradient_left = 1'b0;
      if (context_state[ctx].any_end && context_state[ctx].last_adapt != cfg.adapt_en) begin
        if (cfg.adapt_en) adapt_switched_on++;
        else adapt_switched_off++;
      end
      context_state[ctx].any_end = 1'b1;
      context_state[ctx].last_adapt = cfg.adapt_en;
      if (!cfg.adapt_en) begin
        context_state[ctx].idle_periods++;
      end else begin
        if (mode == ModeCma && context_state[ctx].idle_periods > int'(cfg.cma_periods)) begin
          resumed_in_cma++;
        end
        context_state[ctx].idle_periods = 0;
        if (context_state[ctx].periods < 4095) context_state[ctx].periods++;
      end
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            longint g_re;
            longint g_im;
            g_re = context_state[ctx].g_re[o][i][t];
            g_im = context_state[ctx].g_im[o][i][t];
            if (g_re > largest_gradient) largest_gradient = g_re;
            if (-g_re > largest_gradient) largest_gradient = -g_re;
            if (g_im > largest_gradient) largest_gradient = g_im;
            if (-g_im > largest_gradient) largest_gradient = -g_im;
            if (g_re != 0 || g_im != 0) gradient_left = 1'b1;
          end
        end
      end
      result = '0;
      result.valid = 1'b1;
      result.ctx = CTX_W'(ctx);
      result.gen = desc.gen;
      result.target = SEQ_W'(desc.seq + SEQ_W'(cfg.delay));
      result.frame = frame_at[cycle];
      result.freq = freq_at[cycle];
      if (!cfg.adapt_en) begin
        idle_records++;
        if (gradient_left) idle_discarded++;
      end else begin
        int mu;
        bit half;
        mu   = (mode == ModeDd) ? int'(cfg.mu_dd) : int'(cfg.mu_cma);
        half = (mode == ModeDd) ? cfg.mu_dd_half : cfg.mu_cma_half;
        if (half) half_updates[mode]++;
        for (int o = 0; o < POLS; o++) begin
          for (int i = 0; i < POLS; i++) begin
            for (int t = 0; t < TAPS; t++) begin
              result.delta[o][i][t].re = update_step(context_state[ctx].g_re[o][i][t], mu, half);
              result.delta[o][i][t].im = update_step(context_state[ctx].g_im[o][i][t], mu, half);
            end
          end
        end
        if (mode == ModeCma || cfg.format == FMT_BPSK) begin
          for (int t = 0; t < TAPS; t++) begin
            ctap_t xx;
            ctap_t xy;
            xx = result.delta[0][0][TAPS-1-t];
            xy = result.delta[0][1][TAPS-1-t];
            result.delta[1][1][t].re = xx.re;
            result.delta[1][1][t].im = TAP_STORE_W'(sat(-longint'(xx.im), TAP_STORE_W));
            result.delta[1][0][t].re = TAP_STORE_W'(sat(-longint'(xy.re), TAP_STORE_W));
            result.delta[1][0][t].im = xy.im;
          end
        end
        updates_by_mode[mode]++;
        if (cfg.format == FMT_BPSK && mode != ModeCma) bpsk_updates_past_cma++;
      end
      expected.push_back('{issue: cycle, update: result});
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            context_state[ctx].g_re[o][i][t] = 0;
            context_state[ctx].g_im[o][i][t] = 0;
          end
        end
      end
    end
    issued++;
  endtask

  // Random contexts with bubbles, then one context at each distance with
  // others or bubbles between, each phase followed by a drain
  int drain_ends[$];
  logic [CONTEXTS-1:0] drain_modes[$];
  logic [CONTEXTS-1:0] drain_started[$];

  task automatic end_phase(inout int cycle);
    logic [CONTEXTS-1:0] modes;
    logic [CONTEXTS-1:0] started;
    for (int c = 0; c < CONTEXTS; c++) begin
      modes[c]   = context_state[c].past_cma;
      started[c] = context_state[c].started;
    end
    cycle += Drain;
    drain_ends.push_back(cycle);
    drain_modes.push_back(modes);
    drain_started.push_back(started);
  endtask

  // One block of the scripted context, then up to two cycles of others or
  // bubbles. A gap of none puts two of its blocks back to back.
  task automatic scripted_block(inout int cycle, input int focus);
    issue_block(cycle, focus);
    cycle++;
    for (int gap = rand_range(0, ScriptedSpacing - 1); gap > 0; gap--) begin
      if (CONTEXTS > 1 && rand32() % 3 != 0) begin
        issue_block(cycle, (focus + rand_range(1, CONTEXTS - 1)) % CONTEXTS);
      end
      cycle++;
    end
  endtask

  // Commits inside update periods. The first generation commits rde and
  // cma_periods, each of which must wait for the next period, and clears
  // adapt_en. The second starts with adapt_en clear, runs more than
  // cma_periods periods and then sets it, so its first updates are CMA.
  // The third switches adapt_en at period starts only.
  task automatic scripted_run(inout int cycle, input int focus, input int upd_log2);
    int length;
    int middle;
    length = 1 << upd_log2;
    middle = length / 2;

    scripted_generation(focus, upd_log2, 2, 1'b1, 1'b1);
    for (int n = 0; n < 7 * length; n++) begin
      if (n == 2 * length + 1) context_state[focus].cfg.rde = 1'b0;
      if (n == 3 * length + middle) context_state[focus].cfg.cma_periods = CMA_PERIODS_W'(6);
      if (n == 4 * length + 1) context_state[focus].cfg.cma_periods = CMA_PERIODS_W'(1);
      if (n == 5 * length - 1) context_state[focus].cfg.rde = 1'b1;
      if (n == 5 * length + middle) context_state[focus].cfg.adapt_en = 1'b0;
      scripted_block(cycle, focus);
    end
    end_phase(cycle);

    scripted_generation(focus, upd_log2, 2, 1'b0, 1'b0);
    for (int n = 0; n < 10 * length; n++) begin
      if (n == 6 * length) end_phase(cycle);
      if (n == 6 * length + middle) context_state[focus].cfg.adapt_en = 1'b1;
      scripted_block(cycle, focus);
    end
    end_phase(cycle);

    scripted_generation(focus, upd_log2, 1, 1'b0, AdaptPattern[0]);
    for (int n = 0; n < $size(AdaptPattern) * length; n++) begin
      if (n % length == 0) context_state[focus].cfg.adapt_en = AdaptPattern[n/length];
      scripted_block(cycle, focus);
    end
    end_phase(cycle);
    context_state[focus].held = 1'b0;
  endtask

  task automatic build_stimulus();
    int cycle;
    cycle = 0;
    for (int c = 0; c < MaxCycles + Lead; c++) desc_at[c] = '0;
    for (int b = 0; b < RandomBlocks; b++) begin
      if (rand32() % 4 != 0) issue_block(cycle, rand_range(0, CONTEXTS - 1));
      cycle++;
    end
    end_phase(cycle);
    for (int distance = 1; distance <= MaxDistance; distance++) begin
      int focus;
      focus = rand_range(0, CONTEXTS - 1);
      for (int r = 0; r < DistanceRepeats; r++) begin
        issue_block(cycle, focus);
        cycle++;
        for (int gap = 1; gap < distance; gap++) begin
          if (rand32() % 3 != 0)
            issue_block(cycle, (focus + rand_range(1, CONTEXTS - 1)) % CONTEXTS);
          cycle++;
        end
      end
      if (distance % 5 == 0) end_phase(cycle);
    end
    for (int run = 0; run < LargestRuns; run++) begin
      int focus;
      focus = rand_range(0, CONTEXTS - 1);
      largest_generation(focus);
      for (int b = 0; b < LargestPeriod; b++) begin
        issue_block(cycle, focus);
        cycle += rand_range(1, LargestSpacing);
      end
      context_state[focus].held = 1'b0;
      context_state[focus].clipped = 1'b0;
    end
    end_phase(cycle);
    for (int run = 0; run < 2; run++) begin
      scripted_run(cycle, rand_range(0, CONTEXTS - 1), ScriptedLog2[run]);
    end
    cycles_used = cycle;
  endtask

  // RUN
  int checks;

  task automatic check_update(input int cycle);
    expected_t head;
    if (!update.valid) begin
      if (expected.size() > 0 && cycle - expected[0].issue > int'(UPDATE_DEADLINE)) begin
        $fatal(1, "cycle %0d: record of the block issued at %0d missed the deadline", cycle,
               expected[0].issue);
      end
      return;
    end
    if (expected.size() == 0) $fatal(1, "cycle %0d: unexpected record", cycle);
    head = expected.pop_front();
    if (cycle - head.issue > int'(UPDATE_DEADLINE)) begin
      $fatal(1, "cycle %0d: record of the block issued at %0d is late", cycle, head.issue);
    end
    if (cycle - head.issue > longest_record) longest_record = cycle - head.issue;
    if (update.frame !== head.update.frame) begin
      $fatal(1, "cycle %0d: record frame state (%0d, %0d), expected (%0d, %0d)", cycle,
             update.frame.locked, update.frame.qp, head.update.frame.locked, head.update.frame.qp);
    end
    if (update.freq !== head.update.freq) begin
      $fatal(1, "cycle %0d: record frequency %0d, expected %0d of the block issued at %0d", cycle,
             update.freq, head.update.freq, head.issue);
    end
    if (update.ctx !== head.update.ctx || update.gen !== head.update.gen
        || update.target !== head.update.target) begin
      $fatal(1, "cycle %0d: record header (%0d, %0d, %0d), expected (%0d, %0d, %0d)", cycle,
             update.ctx, update.gen, update.target, head.update.ctx, head.update.gen,
             head.update.target);
    end
    if (update.delta !== head.update.delta) begin
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            ctap_t seen;
            ctap_t wanted;
            seen   = update.delta[o][i][t];
            wanted = head.update.delta[o][i][t];
            if (seen !== wanted) begin
              // Widened first, because Verilator prints a member of a local packed struct
              // together with the bits above it.
              $display("  delta[%0d][%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", o, i, t,
                       longint'(seen.re), longint'(seen.im), longint'(wanted.re),
                       longint'(wanted.im));
            end
          end
        end
      end
      $fatal(1, "cycle %0d: record of context %0d issued at %0d differs", cycle, head.update.ctx,
             head.issue);
    end
    checks++;
  endtask

  // After a drain every context shows the mode of its last block
  task automatic check_modes(input int cycle, input logic [CONTEXTS-1:0] modes,
                             input logic [CONTEXTS-1:0] started);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (started[c] && past_cma[c] !== modes[c]) begin
        $fatal(1, "cycle %0d: context %0d past-CMA flag is %0b, expected %0b", cycle, c,
               past_cma[c], modes[c]);
      end
    end
  endtask

  initial begin
    seed_random(32'h2545_f491);
    for (int c = 0; c < CONTEXTS; c++) begin
      context_state[c].started = 1'b0;
      context_state[c].held = 1'b0;
      context_state[c].clipped = 1'b0;
      context_state[c].restart_next = 1'b0;
      context_state[c].gen = 0;
      context_state[c].seq = int'(rand32() % 65536);
    end
    build_stimulus();

    ffe_desc = '0;
    ffe_ext = '0;
    y_desc = '0;
    y = '0;
    feed_desc = '0;
    feed = '0;
    frame = '0;
    freq = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < cycles_used + Lead + UPDATE_DEADLINE; cycle++) begin
      @(negedge clk);
      check_update(cycle);
      if (drain_ends.size() > 0 && cycle == drain_ends[0] - 1) begin
        check_modes(cycle, drain_modes.pop_front(), drain_started.pop_front());
        void'(drain_ends.pop_front());
      end

      ffe_desc = '0;
      y_desc = '0;
      feed_desc = '0;
      if (cycle >= AT_FFE && cycle - AT_FFE < cycles_used && desc_at[cycle-AT_FFE].valid) begin
        ffe_desc = desc_at[cycle-AT_FFE];
        ffe_ext  = ext_at[cycle-AT_FFE];
      end
      if (cycle >= AT_FOE && cycle - AT_FOE < cycles_used && desc_at[cycle-AT_FOE].valid) begin
        y_desc = desc_at[cycle-AT_FOE];
        y = y_at[cycle-AT_FOE];
      end
      if (cycle >= AT_PILOT && cycle - AT_PILOT < cycles_used && desc_at[cycle-AT_PILOT].valid) begin
        feed_desc = desc_at[cycle-AT_PILOT];
        feed = feed_at[cycle-AT_PILOT];
      end
      // The pilot state and the estimate after a block arrive LAT_PILOT cycles
      // after its feed. Other cycles carry noise, which no record may take.
      frame = pf_frame_t'(rand32());
      freq  = phase_t'(rand32());
      if (cycle >= AT_RECORD && cycle - AT_RECORD < cycles_used
          && desc_at[cycle-AT_RECORD].valid) begin
        frame = frame_at[cycle-AT_RECORD];
        freq  = freq_at[cycle-AT_RECORD];
      end
    end
    if (drain_ends.size() != 0) $fatal(1, "%0d drain checks never ran", drain_ends.size());
    if (expected.size() != 0) $fatal(1, "%0d records never arrived", expected.size());

    $display(
        "adapt: %0d blocks, %0d records, updates CMA %0d, RDE %0d, DD %0d, %0d past CMA on DP-BPSK",
        issued, checks, updates_by_mode[ModeCma], updates_by_mode[ModeRde],
        updates_by_mode[ModeDd], bpsk_updates_past_cma);
    $display("adapt: %0d records with adapt_en clear, %0d of them dropped a gradient",
             idle_records, idle_discarded);
    $display("adapt: adapt_en switched on %0d and off %0d times between period ends",
             adapt_switched_on, adapt_switched_off);
    $display("adapt: latest record %0d cycles after issue, deadline %0d", longest_record,
             UPDATE_DEADLINE);
    $display("adapt: ring ties %0d and %0d, rings chosen %0d %0d %0d", ties[0], ties[1], chosen[0],
             chosen[1], chosen[2]);
    $display("adapt: %0d saturated and %0d wide errors, half steps (CMA %0d, RDE %0d, DD %0d)",
             saturated_errors, wide_errors, half_updates[ModeCma], half_updates[ModeRde],
             half_updates[ModeDd]);
    $display("adapt: largest gradient component %0d", largest_gradient);
    $display("adapt: %0d blocks kept their period's rde, %0d its CMA choice, %0d resumed in CMA",
             kept_rde, kept_cma, resumed_in_cma);
    if (ties[0] == 0 || ties[1] == 0) $fatal(1, "a ring tie was never reached");
    if (chosen[0] == 0 || chosen[1] == 0 || chosen[2] == 0) $fatal(1, "a ring was never chosen");
    if (updates_by_mode[ModeRde] == 0 || updates_by_mode[ModeDd] == 0) begin
      $fatal(1, "a mode formed no update");
    end
    if (bpsk_updates_past_cma == 0) $fatal(1, "no DP-BPSK update past CMA");
    if (saturated_errors == 0) $fatal(1, "no saturated error");
    if (wide_errors == 0) $fatal(1, "no error past 12 bits");
    if (half_updates[ModeCma] == 0 || half_updates[ModeRde] == 0 || half_updates[ModeDd] == 0) begin
      $fatal(1, "a mode formed no update with a half step");
    end
    if (largest_gradient < (longint'(1) <<< 31)) begin
      $fatal(1, "the largest gradient was never reached");
    end
    if (kept_rde == 0 || kept_cma == 0) begin
      $fatal(1, "no commit of rde or cma_periods inside a period");
    end
    if (resumed_in_cma == 0) $fatal(1, "adapt_en was never set after its CMA periods had passed");
    if (idle_discarded == 0) $fatal(1, "no record with adapt_en clear dropped a gradient");
    if (adapt_switched_on == 0 || adapt_switched_off == 0) begin
      $fatal(1, "adapt_en was never switched between period ends");
    end
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles + 200) @(posedge clk);
    $fatal(1, "watchdog: adaptation bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
