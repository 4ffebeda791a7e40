// Self-checking unit testbench of the phase search in all four formats.

module pf_bps_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Blocks = 1500;
  localparam int Ring = 32;
  localparam int WatchdogCycles = Blocks + 400;
  localparam int Sub = 8;
  localparam int Subs = (P >= Sub) ? P / Sub : 1;
  localparam int SubLen = P / Subs;
  localparam int Stride = P / ADAPT_SYMS;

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

  // Per-context state of the reference
  longint last_sum [CONTEXTS][POLS] [PHASES];
  longint unwrapped[CONTEXTS][POLS];

  typedef struct {
    sym_block_t s;
    pf_dd_feed_t feed;
    logic [SEQ_W-1:0] seq;
  } expected_t;

  function automatic expected_t reference(input pf_desc_t desc, input sym_block_t zin,
                                          input lane_phase_t phase);
    expected_t result;
    longint step;
    longint level;
    int c;
    c = int'(desc.ctx);
    step = half_turn(desc.cfg.format) ? 512 / PHASES : 256 / PHASES;
    level = longint'(desc.cfg.sym_level);
    result.seq = desc.seq;
    if (desc.restart) begin
      for (int p = 0; p < POLS; p++) begin
        unwrapped[c][p] = PHASES / 2;
        for (int b = 0; b < PHASES; b++) last_sum[c][p][b] = 0;
      end
    end
    for (int p = 0; p < POLS; p++) begin
      for (int j = 0; j < Subs; j++) begin
        longint sums[PHASES];
        longint windows[PHASES];
        longint best_window;
        longint partner;
        bit ambiguous;
        longint range;
        longint delta;
        longint mu;
        int best;

        // Test phases
        for (int b = 0; b < PHASES; b++) begin
          longint mb;
          mb = modulo(longint'(b - PHASES / 2) * step, 1024);
          sums[b] = 0;
          for (int k = j * SubLen; k < (j + 1) * SubLen; k++) begin
            value_t v;
            value_t r;
            v.re = longint'(zin[p][k].re);
            v.im = longint'(zin[p][k].im);
            r = derot(v, mb);
            sums[b] += distance(r, decide(desc.cfg.format, level, r));
          end
        end

        // Window and estimate
        best = 0;
        best_window = -1;
        for (int b = 0; b < PHASES; b++) begin
          windows[b] = last_sum[c][p][b] + sums[b];
          if (best_window < 0 || windows[b] < best_window) begin
            best_window = windows[b];
            best = b;
          end
          last_sum[c][p][b] = sums[b];
        end

        // Ambiguous DP-8-QAM windows step modulo a quarter turn
        partner = windows[(best+PHASES/2)%PHASES];
        ambiguous = (partner - best_window) <= (best_window >> 1);
        range = (desc.cfg.format == FMT_8QAM && ambiguous) ? PHASES / 2 : PHASES;
        delta = modulo(longint'(best) - unwrapped[c][p], range);
        if (delta >= range / 2) delta -= range;
        unwrapped[c][p] = modulo(unwrapped[c][p] + delta, 4 * PHASES);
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

  task automatic new_generation(input int c);
    ctx_format[c] = pf_format_e'(rand32() % 4);
    case (rand32() % 4)
      0: ctx_level[c] = 64 + int'(rand32() % 400);
      1: ctx_level[c] = 200;
      default: ctx_level[c] = 128;
    endcase
    ctx_angle[c] = 2.0 * Pi * uniform();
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

  initial begin
    desc_in = '0;
    z = '0;
    phi = '0;
    for (int c = 0; c < CONTEXTS; c++) ctx_started[c] = 1'b0;
    for (int f = 0; f < 4; f++) format_blocks[f] = 0;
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
        c = int'(rand32() % CONTEXTS);
        desc_in.valid = 1'b1;
        desc_in.seq = SEQ_W'(cyc);
        desc_in.ctx = CTX_W'(c);
        if (!ctx_started[c] || (rand32() % 64) == 0) begin
          new_generation(c);
          ctx_started[c]  = 1'b1;
          desc_in.restart = 1'b1;
        end
        desc_in.cfg.format = ctx_format[c];
        desc_in.cfg.sym_level = LEVEL_W'(ctx_level[c]);
        desc_in.cfg.foe_alpha = ALPHA_W'(rand32());
        // Kind 3 is a silent block, whose decisions sit exactly on zero
        kind = ((rand32() % 20) == 0) ? 2 : ((rand32() % 4) == 0) ? 1 : 0;
        if ((rand32() % 32) == 0) kind = 3;
        make_block(c, kind);
        format_blocks[ctx_format[c]]++;
        expect_q.push_back(reference(desc_in, z, phi));
      end else begin
        for (int p = 0; p < POLS; p++) begin
          for (int k = 0; k < P; k++) z[p][k] = cplx_t'(rand32());
        end
      end
    end
    if (expect_q.size() != 0) $fatal(1, "%0d blocks never came out", expect_q.size());
    for (int f = 0; f < 4; f++) begin
      if (format_blocks[f] == 0) $fatal(1, "format %0d never ran", f);
    end
    $display("PASS");
    $display("bps: %0d blocks checked, per format %0d %0d %0d %0d", checks, format_blocks[0],
             format_blocks[1], format_blocks[2], format_blocks[3]);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: BPS bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
