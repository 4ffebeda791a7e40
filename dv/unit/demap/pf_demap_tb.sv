// Self-checking unit testbench of the demapper for every format and code width.

module pf_demap_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Blocks = 3000;
  localparam int Ring = 16;
  localparam int WatchdogCycles = Blocks + 400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t desc_in;
  sym_block_t w_in;
  logic [P-1:0] mask_in;
  logic lock_in;
  pf_desc_t desc_out;
  logic [OUT_DATA_W-1:0] llr_out;
  logic [LLR_COUNT_W-1:0] count_out;
  logic lock_out;

  pf_demap u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .desc_i      (desc_in),
      .w_i         (w_in),
      .pilot_mask_i(mask_in),
      .lock_i      (lock_in),
      .desc_o      (desc_out),
      .llr_o       (llr_out),
      .count_o     (count_out),
      .lock_o      (lock_out)
  );

  // REFERENCE
  // "Formats and soft decisions" and "LLR codes", packed as the egress
  // stream lays the fields out.
  function automatic longint g0(input longint x, input longint level);
    if (x > 2 * level) return 2 * (x - level);
    if (x < -2 * level) return 2 * (x + level);
    return x;
  endfunction

  function automatic longint g1(input longint x, input longint level);
    return 2 * level - ((x < 0) ? -x : x);
  endfunction

  function automatic int bits_of(input pf_format_e format);
    case (format)
      FMT_BPSK: return 1;
      FMT_QPSK: return 2;
      FMT_8QAM: return 3;
      default:  return 4;
    endcase
  endfunction

  function automatic longint metric(input pf_format_e format, input longint level, input cplx_t s,
                                    input int index);
    longint x;
    longint y;
    x = longint'(s.re);
    y = longint'(s.im);
    case (format)
      FMT_BPSK: return x;
      FMT_QPSK: return (index == 0) ? x : y;
      FMT_8QAM: return (index == 0) ? g0(x, level) : (index == 1) ? g1(x, level) : y;
      default: begin
        case (index)
          0: return g0(x, level);
          1: return g1(x, level);
          2: return g0(y, level);
          default: return g1(y, level);
        endcase
      end
    endcase
  endfunction

  function automatic logic [LLR_W-1:0] code(input longint lam, input pf_cfg_t cfg);
    longint q;
    longint high;
    q = (lam * longint'(cfg.llr_scale)) >>> 8;
    high = cfg.llr_width4 ? 7 : 15;
    if (q > high) q = high;
    if (q < -high - 1) q = -high - 1;
    return LLR_W'(q);
  endfunction

  task automatic reference(input pf_cfg_t cfg, input sym_block_t w, input logic [P-1:0] mask,
                           output logic [OUT_DATA_W-1:0] llr, output int count);
    llr = '0;
    count = 0;
    for (int k = 0; k < P; k++) begin
      if (mask[k]) continue;
      for (int o = 0; o < POLS; o++) begin
        for (int b = 0; b < bits_of(cfg.format); b++) begin
          llr[count*LLR_W+:LLR_W] = code(metric(cfg.format, longint'(cfg.sym_level), w[o][k], b),
                                         cfg);
          count++;
        end
      end
    end
  endtask

  // LABELS
  // Sign bits of the codes at the constellation points must give the labels
  // of the format tables (b0 first).
  function automatic int label_bits(input pf_format_e format, input int ix, input int iy);
    int gray[4] = '{3, 2, 0, 1};  // -3L, -L, +L, +3L as b0 b1
    case (format)
      FMT_BPSK: return (ix < 2) ? 1 : 0;
      FMT_QPSK: return ((ix < 2) ? 2 : 0) | ((iy < 2) ? 1 : 0);
      FMT_8QAM: return (gray[ix] << 1) | ((iy < 2) ? 1 : 0);
      default:  return (gray[ix] << 2) | gray[iy];
    endcase
  endfunction

  // STIMULUS
  function automatic sym_t component(input int level);
    logic [31:0] r;
    r = rand32();
    unique case (r[2:0])
      0: return r[3] ? 12'sd2047 : -12'sd2048;
      1: return SYM_W'(rand_range(-2, 2));
      2, 3: return SYM_W'((r[4] ? -1 : 1) * (2 * level + rand_range(-2, 2)));
      4: return SYM_W'((r[4] ? -1 : 1) * (level + rand_range(-40, 40)));
      default: return SYM_W'(r[31:20]);
    endcase
  endfunction

  function automatic logic [P-1:0] pilot_mask();
    int first;
    first = rand_range(-1, P - 1);
    unique case (rand32() % 4)
      0, 1: return '0;
      2: return (first < 0) ? P'(1) : (first == P - 1) ? (P'(1) << (P - 1)) : (P'(3) << first);
      default: return (rand32() % 2 == 0) ? P'(1) : (P'(1) << (P - 1));
    endcase
  endfunction

  logic [OUT_DATA_W-1:0] expect_llr[Ring];
  int expect_count[Ring];
  bit expect_lock[Ring];
  pf_desc_t expect_desc[Ring];
  int checks;
  int format_checks[4];
  int clipped;

  task automatic check_output(input int cyc);
    int slot;
    slot = cyc % Ring;
    if (desc_out.valid !== expect_desc[slot].valid) $fatal(1, "cycle %0d: valid out of step", cyc);
    if (!desc_out.valid) return;
    if (desc_out !== expect_desc[slot]) $fatal(1, "cycle %0d: descriptor differs", cyc);
    if (lock_out !== expect_lock[slot]) $fatal(1, "cycle %0d: lock differs", cyc);
    if (int'(count_out) != expect_count[slot]) begin
      $fatal(1, "cycle %0d: count %0d, expected %0d", cyc, count_out, expect_count[slot]);
    end
    if (llr_out !== expect_llr[slot]) begin
      for (int f = 0; f < LLR_FIELDS; f++) begin
        if (llr_out[f*LLR_W+:LLR_W] !== expect_llr[slot][f*LLR_W+:LLR_W]) begin
          $display("  field %0d: %0d, expected %0d", f, $signed(llr_out[f*LLR_W+:LLR_W]),
                   $signed(expect_llr[slot][f*LLR_W+:LLR_W]));
        end
      end
      $fatal(1, "cycle %0d: format %0d LLR fields differ", cyc, desc_out.cfg.format);
    end
    checks++;
    format_checks[desc_out.cfg.format]++;
  endtask

  task automatic drive_random(input int cyc);
    logic [127:0] cfg_bits;
    int count;
    int slot;
    slot = (cyc + LAT_DEMAP) % Ring;
    cfg_bits = {rand32(), rand32(), rand32(), rand32()};
    desc_in = '0;
    desc_in.valid = 1'b1;
    desc_in.ctx = CTX_W'(rand32());
    desc_in.seq = SEQ_W'(cyc);
    desc_in.cfg = pf_cfg_t'(cfg_bits[$bits(pf_cfg_t)-1:0]);
    if (rand32() % 2 == 0) desc_in.cfg.sym_level = LEVEL_W'(rand_range(64, 400));
    if (rand32() % 4 == 0) desc_in.cfg.llr_scale = SCALE_W'(rand32() % 2 == 0 ? 255 : 0);
    for (int k = 0; k < P; k++) begin
      for (int o = 0; o < POLS; o++) begin
        w_in[o][k].re = component(int'(desc_in.cfg.sym_level));
        w_in[o][k].im = component(int'(desc_in.cfg.sym_level));
      end
    end
    mask_in = pilot_mask();
    lock_in = rand32() % 2 == 0;
    expect_desc[slot] = desc_in;
    expect_lock[slot] = lock_in;
    reference(desc_in.cfg, w_in, mask_in, expect_llr[slot], count);
    expect_count[slot] = count;
    for (int f = 0; f < count; f++) begin
      if (expect_llr[slot][f*LLR_W+:LLR_W] == 5'b10000) clipped++;
    end
  endtask

  // Every point of every format once, on lane 0 of both streams
  task automatic check_labels();
    int levels[4] = '{-384, -128, 128, 384};
    int bits;
    int label;
    int got;
    for (int f = 0; f < 4; f++) begin
      for (int ix = 0; ix < 4; ix++) begin
        for (int iy = 0; iy < 4; iy++) begin
          if (f == FMT_BPSK && (iy != 0 || ix == 0 || ix == 3)) continue;
          if ((f == FMT_QPSK || f == FMT_8QAM) && (iy == 0 || iy == 3)) continue;
          if (f == FMT_QPSK && (ix == 0 || ix == 3)) continue;
          @(negedge clk);
          desc_in = '0;
          desc_in.valid = 1'b1;
          desc_in.cfg.format = pf_format_e'(f);
          desc_in.cfg.sym_level = LEVEL_W'(128);
          desc_in.cfg.llr_scale = SCALE_W'(16);
          mask_in = '0;
          lock_in = 1'b0;
          w_in = '0;
          w_in[0][0] = '{re: SYM_W'(levels[ix]), im: SYM_W'((f == FMT_BPSK) ? 0 : levels[iy])};
          w_in[1][0] = w_in[0][0];
          @(negedge clk);
          desc_in = '0;
          repeat (LAT_DEMAP - 1) @(negedge clk);
          bits = bits_of(pf_format_e'(f));
          label = label_bits(pf_format_e'(f), ix, iy);
          for (int o = 0; o < POLS; o++) begin
            got = 0;
            for (int b = 0; b < bits; b++) begin
              got = (got << 1) | int'(llr_out[(o*bits+b)*LLR_W+LLR_W-1]);
            end
            if (got != label) begin
              $fatal(1, "format %0d point (%0d, %0d): label %b, expected %b", f, levels[ix],
                     levels[iy], got, label);
            end
          end
        end
      end
    end
  endtask

  initial begin
    seed_random(32'hd0e5_1a7e);
    desc_in = '0;
    w_in = '0;
    mask_in = '0;
    lock_in = 1'b0;
    for (int r = 0; r < Ring; r++) expect_desc[r] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_labels();
    repeat (LAT_DEMAP + 1) @(negedge clk);

    for (int cyc = 0; cyc < Blocks + LAT_DEMAP + 2; cyc++) begin
      @(negedge clk);
      check_output(cyc);
      desc_in = '0;
      expect_desc[(cyc+LAT_DEMAP)%Ring] = '0;
      if (cyc < Blocks && rand32() % 8 != 0) drive_random(cyc);
    end

    for (int f = 0; f < 4; f++) begin
      if (format_checks[f] == 0) $fatal(1, "format %0d never checked", f);
    end
    if (clipped == 0) $fatal(1, "no code reached the negative limit");
    $display("PASS");
    $display("demap: %0d blocks checked, %0d %0d %0d %0d by format", checks, format_checks[0],
             format_checks[1], format_checks[2], format_checks[3]);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: demap bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
