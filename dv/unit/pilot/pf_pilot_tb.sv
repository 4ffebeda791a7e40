// Self-checking unit testbench of the pilot unit against a lane-by-lane lock model.

module pf_pilot_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int Cycles = (P >= 32) ? 26000 : 30000;
  localparam int Ring = 16;
  localparam int WatchdogCycles = Cycles + 400;
  localparam int Level = 128;

  localparam int Hunt = 0;
  localparam int Verify = 1;
  localparam int Locked = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t desc_in;
  sym_block_t s_in;
  pf_desc_t desc_out;
  sym_block_t w_out;
  logic [P-1:0] mask_out;
  logic lock_out;
  logic frame_valid;
  logic [CTX_W-1:0] frame_ctx;
  pf_frame_t frame_out;
  logic [CONTEXTS-1:0] locked;
  logic [CONTEXTS-1:0] swapped;
  logic [CONTEXTS-1:0] acquired_event;
  logic [CONTEXTS-1:0] lost_event;
  logic [CONTEXTS-1:0] slip_event;

  pf_pilot u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .desc_i         (desc_in),
      .s_i            (s_in),
      .desc_o         (desc_out),
      .w_o            (w_out),
      .pilot_mask_o   (mask_out),
      .lock_o         (lock_out),
      .frame_valid_o  (frame_valid),
      .frame_ctx_o    (frame_ctx),
      .frame_o        (frame_out),
      .locked_o       (locked),
      .swapped_o      (swapped),
      .lock_acquired_o(acquired_event),
      .lock_lost_o    (lost_event),
      .slip_o         (slip_event)
  );

  function automatic cplx_t random_point();
    logic [31:0] r;
    r = rand32();
    return '{re: r[11:0], im: r[23:12]};
  endfunction

  // REFERENCE
  // Written from "Pilots, frame lock and slips" one lane at a time, with the
  // hunt table kept by frame position.
  int ref_state[CONTEXTS];
  int ref_hunted[CONTEXTS];
  int ref_count[CONTEXTS];
  int ref_qp[CONTEXTS];
  bit ref_swap[CONTEXTS];
  int ref_rotation[CONTEXTS][POLS];
  bit ref_cand_valid[CONTEXTS][POLS];
  int ref_cand[CONTEXTS][POLS];
  int ref_bad[CONTEXTS];
  bit ref_a0_valid[CONTEXTS];
  int ref_a0[CONTEXTS][POLS];
  int ref_score[CONTEXTS][PERIOD_MAX];
  int ref_pair[CONTEXTS][PERIOD_MAX];
  int ref_acquired[CONTEXTS];
  int ref_lost[CONTEXTS];
  int ref_slips[CONTEXTS];
  int ref_second_first[CONTEXTS];  // hunts that found the second pilot first

  function automatic int sec(input cplx_t z, input pf_format_e format);
    if (half_turn(format)) return (z.re < 0) ? 2 : 0;
    if (z.re >= 0 && z.im >= 0) return 0;
    if (z.re < 0 && z.im >= 0) return 1;
    if (z.re < 0) return 2;
    return 3;
  endfunction

  function automatic sym_t neg(input sym_t value);
    return (value == -12'sd2048) ? 12'sd2047 : -value;
  endfunction

  function automatic cplx_t rotate_back(input cplx_t z, input int rotation);
    case (rotation)
      1: return '{re: z.im, im: neg(z.re)};
      2: return '{re: neg(z.re), im: neg(z.im)};
      3: return '{re: neg(z.im), im: z.re};
      default: return z;
    endcase
  endfunction

  function automatic void enter_hunt(input int c);
    ref_state[c] = Hunt;
    ref_hunted[c] = 0;
    ref_swap[c] = 1'b0;
    ref_bad[c] = 0;
    ref_a0_valid[c] = 1'b0;
    for (int o = 0; o < POLS; o++) begin
      ref_rotation[c][o] = 0;
      ref_cand_valid[c][o] = 1'b0;
      ref_cand[c][o] = 0;
    end
  endfunction

  function automatic void ref_restart(input int c);
    enter_hunt(c);
    ref_count[c] = 0;
  endfunction

  // One lane; returns the pilot flag and writes the two output streams
  function automatic bit ref_lane(input int c, input int period, input pf_format_e format,
                                  input cplx_t s_x, input cplx_t s_y, output cplx_t w_x,
                                  output cplx_t w_y);
    int pos;
    int next;
    int pair;
    int pr_x;
    int pr_y;
    cplx_t stream[POLS];
    bit good;
    bit corrected;
    pos = (ref_count[c]) % period;
    next = (ref_qp[c] + 1) % period;
    w_x = s_x;
    w_y = s_y;

    if (ref_state[c] == Hunt) begin
      pair = sec(s_x, format) * 4 + sec(s_y, format);
      if (ref_hunted[c] < period) ref_score[c][pos] = 0;
      else if (pair == ref_pair[c][pos]) ref_score[c][pos] = (ref_score[c][pos] == 15) ? 15 :
          ref_score[c][pos] + 1;
      else ref_score[c][pos] = 0;
      ref_pair[c][pos] = pair;
      ref_hunted[c]++;
      if (ref_score[c][pos] == 8) begin
        ref_qp[c] = pos;
        if (ref_score[c][(pos+period-1)%period] >= 7) begin
          ref_qp[c] = (pos + period - 1) % period;
          ref_second_first[c]++;
        end
        ref_state[c] = Verify;
        ref_a0_valid[c] = 1'b0;
      end
      return 1'b0;
    end

    if (ref_state[c] == Verify) begin
      if (pos == ref_qp[c]) begin
        ref_a0[c][0] = sec(s_x, format);
        ref_a0[c][1] = sec(s_y, format);
        ref_a0_valid[c] = 1'b1;
      end else if (pos == next && ref_a0_valid[c]) begin
        pr_x = (sec(s_x, format) - ref_a0[c][0]) & 3;
        pr_y = (sec(s_y, format) - ref_a0[c][1]) & 3;
        if (pr_x == 0 && pr_y == 2) begin
          ref_swap[c] = 1'b0;
        end else if (pr_x == 2 && pr_y == 0) begin
          ref_swap[c] = 1'b1;
        end else begin
          enter_hunt(c);
          return 1'b0;
        end
        ref_rotation[c][0] = ref_swap[c] ? ref_a0[c][1] : ref_a0[c][0];
        ref_rotation[c][1] = ref_swap[c] ? ref_a0[c][0] : ref_a0[c][1];
        ref_a0_valid[c] = 1'b0;
        ref_state[c] = Locked;
        ref_acquired[c]++;
      end
      return 1'b0;
    end

    stream[0] = ref_swap[c] ? s_y : s_x;
    stream[1] = ref_swap[c] ? s_x : s_y;
    w_x = rotate_back(stream[0], ref_rotation[c][0]);
    w_y = rotate_back(stream[1], ref_rotation[c][1]);
    if (pos == ref_qp[c]) begin
      ref_a0[c][0] = sec(stream[0], format);
      ref_a0[c][1] = sec(stream[1], format);
      ref_a0_valid[c] = 1'b1;
      return 1'b1;
    end
    if (pos != next) return 1'b0;
    if (!ref_a0_valid[c]) $fatal(1, "reference: second pilot without a first");
    good = ((sec(stream[0], format) - ref_a0[c][0]) & 3) == 0
        && ((sec(stream[1], format) - ref_a0[c][1]) & 3) == 2;
    if (!good) begin
      ref_bad[c]++;
      if (ref_bad[c] == LOSS_FRAMES) begin
        ref_lost[c]++;
        enter_hunt(c);
      end
      return 1'b1;
    end
    ref_bad[c] = 0;
    corrected = 1'b0;
    for (int o = 0; o < POLS; o++) begin
      if (ref_a0[c][o] == ref_rotation[c][o]) begin
        ref_cand_valid[c][o] = 1'b0;
      end else if (ref_cand_valid[c][o] && ref_cand[c][o] == ref_a0[c][o]) begin
        ref_rotation[c][o] = ref_a0[c][o];
        ref_cand_valid[c][o] = 1'b0;
        corrected = 1'b1;
      end else begin
        ref_cand_valid[c][o] = 1'b1;
        ref_cand[c][o] = ref_a0[c][o];
      end
    end
    if (corrected) ref_slips[c]++;
    return 1'b1;
  endfunction

  // TRANSMITTER AND CHANNEL
  // Pilots at frame positions off and off+1, then a swap, a rotation in
  // steps of the format's symmetry angle, and bursts of noise.
  pf_format_e tx_format[CONTEXTS];
  int tx_period[CONTEXTS];
  int tx_time[CONTEXTS];
  int tx_offset[CONTEXTS];
  int tx_rotation[CONTEXTS];
  bit tx_swap[CONTEXTS];
  int tx_noise[CONTEXTS];
  int tx_blocks_left[CONTEXTS];
  bit tx_restart[CONTEXTS];

  function automatic sym_t level_value(input int index, input bit four_level);
    int magnitude;
    magnitude = Level + rand_range(-40, 40);
    if (four_level && index[1]) magnitude = 3 * Level + rand_range(-60, 60);
    return SYM_W'(index[0] ? -magnitude : magnitude);
  endfunction

  function automatic cplx_t data_point(input pf_format_e format);
    cplx_t z;
    logic [31:0] r;
    r = rand32();
    if (r[31:27] == 0) return random_point();
    if (r[31:27] == 1) return '{re: (r[0] ? -12'sd2048 : 12'sd2047), im: (r[1] ? 12'sd0 : -12'sd1)};
    z.re = level_value(int'(r[1:0]), format == FMT_8QAM || format == FMT_16QAM);
    z.im = level_value(int'(r[3:2]), format == FMT_16QAM);
    if (format == FMT_BPSK) z.im = SYM_W'(rand_range(-300, 300));
    return z;
  endfunction

  function automatic cplx_t corner(input pf_format_e format, input bit conj_y);
    cplx_t z;
    z.re = SYM_W'((format == FMT_8QAM || format == FMT_16QAM) ? 3 * Level : Level);
    z.im = SYM_W'((format == FMT_16QAM) ? 3 * Level : (format == FMT_BPSK) ? 0 : Level);
    if (conj_y) begin
      z.re = -z.re;
      z.im = -z.im;
    end
    return z;
  endfunction

  function automatic cplx_t turn(input cplx_t z, input int quarters);
    cplx_t result;
    result = z;
    for (int q = 0; q < (quarters & 3); q++) result = '{re: neg(result.im), im: result.re};
    return result;
  endfunction

  function automatic int pick_period();
    int periods[10] = '{40, 41, 47, 64, 90, 100, 129, 200, 255, 256};
    int choice;
    choice = rand_range(0, 10);
    return (choice == 10) ? 0 : periods[choice];
  endfunction

  function automatic void new_generation(input int c);
    tx_format[c] = pf_format_e'(rand32() % 4);
    tx_period[c] = pick_period();
    if (P >= 32 && tx_period[c] > 128 && rand32() % 2 == 0) tx_period[c] = 90;
    tx_time[c] = 0;
    tx_offset[c] = rand_range(0, 255);
    tx_rotation[c] = half_turn(tx_format[c]) ? 2 * rand_range(0, 1) : rand_range(0, 3);
    tx_swap[c] = rand32() % 3 == 0;
    tx_noise[c] = 0;
    tx_blocks_left[c] = rand_range(200, 900) * 8 / P;
    tx_restart[c] = 1'b1;
  endfunction

  function automatic void transmit(input int c, output sym_block_t block);
    int period;
    int phase;
    cplx_t sent[POLS];
    period = tx_period[c];
    if (period != 0 && rand32() % 300 == 0) begin
      tx_rotation[c] = tx_rotation[c] + (half_turn(tx_format[c]) ? 2 : rand_range(1, 3));
    end
    if (tx_noise[c] == 0 && rand32() % 1500 == 0) tx_noise[c] = rand_range(1, 6) * 256;
    for (int k = 0; k < P; k++) begin
      phase = (period == 0) ? 2 : (tx_time[c] + period - tx_offset[c] % period) % period;
      for (int o = 0; o < POLS; o++) begin
        sent[o] = (phase < 2) ? corner(tx_format[c], phase == 1 && o == 1) : data_point(tx_format[c]);
      end
      for (int o = 0; o < POLS; o++) begin
        block[o][k] = turn(sent[tx_swap[c]?1-o : o], tx_rotation[c]);
        if (tx_noise[c] > 0) block[o][k] = random_point();
      end
      if (tx_noise[c] > 0) tx_noise[c]--;
      tx_time[c]++;
    end
  endfunction

  // SCHEDULE AND CHECK
  sym_block_t expect_w[Ring];
  logic [P-1:0] expect_mask[Ring];
  bit expect_lock[Ring];
  pf_frame_t expect_frame[Ring];
  pf_desc_t expect_desc[Ring];
  int dut_acquired[CONTEXTS];
  int dut_lost[CONTEXTS];
  int dut_slips[CONTEXTS];
  int checks;
  int straddles;
  int swaps_found;
  int locks_by_format[4];
  int slips_by_format[4];
  int seq[CONTEXTS];
  int last_ctx;

  task automatic check_output(input int cyc);
    int slot;
    slot = cyc % Ring;
    if (desc_out.valid !== expect_desc[slot].valid) $fatal(1, "cycle %0d: valid out of step", cyc);
    if (frame_valid !== desc_out.valid) $fatal(1, "cycle %0d: frame state out of step", cyc);
    if (!desc_out.valid) return;
    if (desc_out !== expect_desc[slot]) $fatal(1, "cycle %0d: descriptor differs", cyc);
    if (mask_out !== expect_mask[slot]) begin
      $fatal(1, "cycle %0d ctx %0d seq %0d: pilot mask %b, expected %b", cyc, desc_out.ctx,
             desc_out.seq, mask_out, expect_mask[slot]);
    end
    if (lock_out !== expect_lock[slot]) begin
      $fatal(1, "cycle %0d ctx %0d seq %0d: lock %b, expected %b", cyc, desc_out.ctx, desc_out.seq,
             lock_out, expect_lock[slot]);
    end
    if (frame_ctx !== desc_out.ctx || frame_out !== expect_frame[slot]) begin
      $fatal(1, "cycle %0d ctx %0d seq %0d: frame state (%b, %0d), expected (%b, %0d)", cyc,
             desc_out.ctx, desc_out.seq, frame_out.locked, frame_out.qp,
             expect_frame[slot].locked, expect_frame[slot].qp);
    end
    for (int k = 0; k < P; k++) begin
      if (expect_mask[slot][k]) continue;
      for (int o = 0; o < POLS; o++) begin
        if (w_out[o][k] !== expect_w[slot][o][k]) begin
          $fatal(1, "cycle %0d ctx %0d seq %0d lane %0d stream %0d: (%0d, %0d), expected (%0d, %0d)",
                 cyc, desc_out.ctx, desc_out.seq, k, o, w_out[o][k].re, w_out[o][k].im,
                 expect_w[slot][o][k].re, expect_w[slot][o][k].im);
        end
      end
    end
    checks++;
  endtask

  task automatic issue(input int cyc, input int c);
    int slot;
    cplx_t w_x;
    cplx_t w_y;
    bit pilot;
    int was_locked;
    logic [127:0] cfg_bits;
    slot = (cyc + LAT_PILOT) % Ring;
    if (tx_blocks_left[c] == 0) new_generation(c);
    tx_blocks_left[c]--;
    desc_in = '0;
    desc_in.valid = 1'b1;
    desc_in.ctx = CTX_W'(c);
    desc_in.seq = SEQ_W'(seq[c]);
    desc_in.restart = tx_restart[c];
    desc_in.epoch = EPOCH_W'(rand32());
    desc_in.gen = GEN_W'(rand32());
    cfg_bits = {rand32(), rand32(), rand32(), rand32()};
    desc_in.cfg = pf_cfg_t'(cfg_bits[$bits(pf_cfg_t)-1:0]);
    desc_in.cfg.format = tx_format[c];
    desc_in.cfg.pilot_period = PERIOD_W'(tx_period[c]);
    seq[c]++;
    if (tx_restart[c]) ref_restart(c);
    tx_restart[c] = 1'b0;
    transmit(c, s_in);

    expect_desc[slot] = desc_in;
    expect_mask[slot] = '0;
    expect_w[slot] = s_in;
    if (tx_period[c] != 0) begin
      for (int k = 0; k < P; k++) begin
        was_locked = ref_acquired[c];
        pilot = ref_lane(c, tx_period[c], tx_format[c], s_in[0][k], s_in[1][k], w_x, w_y);
        if (ref_acquired[c] != was_locked) begin
          locks_by_format[tx_format[c]]++;
          if (ref_swap[c]) swaps_found++;
        end
        if (pilot && k == 0 && ref_count[c] % tx_period[c] != ref_qp[c]) straddles++;
        expect_mask[slot][k] = pilot;
        expect_w[slot][0][k] = w_x;
        expect_w[slot][1][k] = w_y;
        ref_count[c]++;
      end
    end
    expect_lock[slot] = (tx_period[c] != 0) && (ref_state[c] == Locked);
    expect_frame[slot].locked = expect_lock[slot];
    expect_frame[slot].qp = expect_lock[slot] ? PERIOD_W'(ref_qp[c]) : '0;
  endtask

  int was_slips[CONTEXTS];

  initial begin
    seed_random(32'h5eed_0b17);
    desc_in = '0;
    s_in = '0;
    for (int r = 0; r < Ring; r++) expect_desc[r] = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      new_generation(c);
      ref_restart(c);
      seq[c] = 0;
      was_slips[c] = 0;
    end
    last_ctx = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < Cycles + LAT_PILOT + 2; cyc++) begin
      @(negedge clk);
      check_output(cyc);
      for (int c = 0; c < CONTEXTS; c++) begin
        if (acquired_event[c]) dut_acquired[c]++;
        if (lost_event[c]) dut_lost[c]++;
        if (slip_event[c]) dut_slips[c]++;
      end

      // Same context back to back, A/B pairs, gaps and random order
      desc_in = '0;
      for (int k = 0; k < P; k++) begin
        for (int o = 0; o < POLS; o++) s_in[o][k] = random_point();
      end
      expect_desc[(cyc+LAT_PILOT)%Ring] = '0;
      if (cyc < Cycles && rand32() % 8 != 0) begin
        unique case (rand32() % 4)
          0: last_ctx = last_ctx;
          1: last_ctx = last_ctx ^ 1;
          default: last_ctx = rand_range(0, CONTEXTS - 1);
        endcase
        for (int c = 0; c < CONTEXTS; c++) was_slips[c] = ref_slips[c];
        issue(cyc, last_ctx);
        if (ref_slips[last_ctx] != was_slips[last_ctx]) slips_by_format[tx_format[last_ctx]]++;
      end
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      if (dut_acquired[c] != ref_acquired[c] || dut_lost[c] != ref_lost[c]
          || dut_slips[c] != ref_slips[c]) begin
        $fatal(1, "ctx %0d: events acquired %0d lost %0d slips %0d, expected %0d %0d %0d", c,
               dut_acquired[c], dut_lost[c], dut_slips[c], ref_acquired[c], ref_lost[c],
               ref_slips[c]);
      end
      if (locked[c] !== (tx_period[c] != 0 && ref_state[c] == Locked)) begin
        $fatal(1, "ctx %0d: locked_o differs", c);
      end
      if (swapped[c] !== (tx_period[c] != 0 && ref_swap[c])) $fatal(1, "ctx %0d: swapped_o differs", c);
    end

    // The run must reach every case it is meant to show
    for (int f = 0; f < 4; f++) begin
      $display("format %0d: %0d locks, %0d slip corrections", f, locks_by_format[f], slips_by_format[f]);
      if (locks_by_format[f] == 0) $fatal(1, "format %0d never locked", f);
      if (slips_by_format[f] == 0) $fatal(1, "format %0d never corrected a slip", f);
    end
    if (swaps_found == 0) $fatal(1, "no swap found");
    if (straddles == 0) $fatal(1, "no pilot pair straddled two blocks");
    begin
      int second_first;
      second_first = 0;
      for (int c = 0; c < CONTEXTS; c++) second_first += ref_second_first[c];
      $display("pilot: %0d hunts found the second pilot first", second_first);
      if (second_first == 0) $fatal(1, "no hunt found the second pilot first");
    end
    begin
      int lost;
      lost = 0;
      for (int c = 0; c < CONTEXTS; c++) lost += ref_lost[c];
      if (lost == 0) $fatal(1, "lock never lost");
    end
    $display("PASS");
    $display("pilot: %0d blocks checked, %0d swaps, %0d straddles", checks, swaps_found, straddles);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: pilot bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
