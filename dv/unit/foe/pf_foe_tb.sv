// Self-checking unit testbench of the frequency estimator in all four formats.

module pf_foe_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Blocks = 1500;
  localparam int WatchdogCycles = Blocks + 400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t    desc_in;
  sym_block_t  y;
  pf_desc_t    desc_out;
  sym_block_t  z;
  lane_phase_t phi;

  pf_foe u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .desc_i(desc_in),
      .y_i   (y),
      .desc_o(desc_out),
      .z_o   (z),
      .phi_o (phi)
  );

  // REFERENCE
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

  // Per-context state of the reference
  longint avg_re[CONTEXTS];
  longint avg_im[CONTEXTS];
  longint phase [CONTEXTS];
  longint blocks[CONTEXTS];
  value_t last  [CONTEXTS] [POLS];

  typedef struct {
    sym_block_t z;
    lane_phase_t phi;
    logic [SEQ_W-1:0] seq;
  } expected_t;

  function automatic expected_t reference(input pf_desc_t desc, input sym_block_t yin);
    expected_t result;
    longint stat_re;
    longint stat_im;
    longint freq;
    int sv;
    int sw;
    int c;
    c = int'(desc.ctx);
    sv = (desc.cfg.format == FMT_16QAM) ? 8 : 6;
    sw = (desc.cfg.format == FMT_16QAM) ? 11 : 9;
    result.seq = desc.seq;
    if (desc.restart) begin
      avg_re[c] = 0;
      avg_im[c] = 0;
      phase[c]  = 0;
      blocks[c] = 0;
      for (int o = 0; o < POLS; o++) last[c][o] = '{0, 0};
    end

    // Statistic, DP-BPSK from the square of both polarizations' v summed
    stat_re = 0;
    stat_im = 0;
    for (int k = 0; k < P; k++) begin
      value_t v[POLS];
      int pair_ring[POLS];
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

    // Average, angle, ramp
    avg_re[c] = avg_re[c] - round_shift(avg_re[c], int'(desc.cfg.foe_alpha)) + stat_re;
    avg_im[c] = avg_im[c] - round_shift(avg_im[c], int'(desc.cfg.foe_alpha)) + stat_im;
    if (blocks[c] < (1 << 15)) blocks[c]++;
    freq = 0;
    if (desc.cfg.foe_en) begin
      longint mean_re;
      longint mean_im;
      int shift;
      shift = 0;
      while ((longint'(2) <<< shift) <= blocks[c]) shift++;
      if (shift > int'(desc.cfg.foe_alpha) || desc.cfg.format != FMT_16QAM)
        shift = int'(desc.cfg.foe_alpha);
      mean_re = round_shift(avg_re[c], shift);
      mean_im = round_shift(avg_im[c], shift);
      if (mean_re != 0 || mean_im != 0) begin
        freq = cordic(mean_re, mean_im) >>> ((desc.cfg.format == FMT_BPSK) ? 1 : 2);
      end
    end
    for (int k = 0; k < P; k++) begin
      longint phi_k;
      phi_k = modulo(phase[c] + longint'(k + 1) * freq, 65536);
      result.phi[k] = PHASE_W'(phi_k);
      for (int o = 0; o < POLS; o++) begin
        value_t now;
        value_t out;
        now.re = longint'(yin[o][k].re);
        now.im = longint'(yin[o][k].im);
        out = derot(now, phi_k >> 6);
        result.z[o][k].re = SYM_W'(out.re);
        result.z[o][k].im = SYM_W'(out.im);
      end
    end
    phase[c] = modulo(phase[c] + longint'(P) * freq, 65536);
    return result;
  endfunction

  // STIMULUS
  pf_format_e ctx_format   [CONTEXTS];
  int         ctx_level    [CONTEXTS];
  real        ctx_angle    [CONTEXTS];
  real        ctx_offset   [CONTEXTS];
  bit         ctx_started  [CONTEXTS];
  int         format_blocks[       4];

  // Noisy points of the context's format under a frequency offset, or raw random values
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
        if (kind == 2) y[o][k] = cplx_t'(rand32());
      end
      ctx_angle[c] += ctx_offset[c];
    end
  endtask

  task automatic new_generation(input int c);
    ctx_format[c] = pf_format_e'(rand32() % 4);
    ctx_level[c]  = ((rand32() % 4) == 0) ? 64 + int'(rand32() % 300) : 128;
    ctx_angle[c]  = 2.0 * Pi * uniform();
    ctx_offset[c] = 0.2 * (uniform() - 0.5);
  endtask

  // CHECK
  expected_t expect_q[$];
  int        checks;

  task automatic compare(input expected_t e);
    if (desc_out.seq !== e.seq) $fatal(1, "block %0d: descriptor out of order", e.seq);
    if (phi !== e.phi) begin
      for (int k = 0; k < P; k++) begin
        if (phi[k] !== e.phi[k]) $display("  phi[%0d] = %0d, expected %0d", k, phi[k], e.phi[k]);
      end
      $fatal(1, "block %0d: lane phases differ", e.seq);
    end
    if (z !== e.z) $fatal(1, "block %0d: derotated symbols differ", e.seq);
    checks++;
  endtask

  initial begin
    desc_in = '0;
    y = '0;
    for (int c = 0; c < CONTEXTS; c++) ctx_started[c] = 1'b0;
    for (int f = 0; f < 4; f++) format_blocks[f] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < Blocks + LAT_FOE + 2; cyc++) begin
      @(negedge clk);
      if (desc_out.valid) begin
        if (expect_q.size() == 0) $fatal(1, "cycle %0d: output without input", cyc);
        compare(expect_q.pop_front());
      end

      desc_in = '0;
      if (cyc < Blocks && (rand32() % 6) != 0) begin
        int c;
        c = ((rand32() % 3) == 0) ? 0 : int'(rand32() % CONTEXTS);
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
        desc_in.cfg.foe_alpha = ALPHA_W'(rand32() % 9);
        desc_in.cfg.foe_en = (rand32() % 16) != 0;
        make_block(c, ((rand32() % 20) == 0) ? 2 : 0);
        format_blocks[ctx_format[c]]++;
        expect_q.push_back(reference(desc_in, y));
      end else begin
        for (int o = 0; o < POLS; o++) begin
          for (int k = 0; k < P; k++) y[o][k] = cplx_t'(rand32());
        end
      end
    end
    if (expect_q.size() != 0) $fatal(1, "%0d blocks never came out", expect_q.size());
    for (int f = 0; f < 4; f++) begin
      if (format_blocks[f] == 0) $fatal(1, "format %0d never ran", f);
    end
    $display("PASS");
    $display("foe: %0d blocks checked, per format %0d %0d %0d %0d", checks, format_blocks[0],
             format_blocks[1], format_blocks[2], format_blocks[3]);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: FOE bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
