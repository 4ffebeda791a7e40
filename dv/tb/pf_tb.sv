module pf_tb;
  import pf_pkg::*;
  import pf_tb_pkg::*;

  localparam int unsigned IN_W = 64 * P;
  localparam int unsigned OUT_W = 40 * P;
  localparam int unsigned FIELDS = 8 * P;
  localparam int unsigned LAG = ((TAPS - 1) / 2) / 2;  // output lane k carries symbol k - LAG
  localparam int unsigned SEQ_SPAN = 65536;

  // DUT PORTS
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls after time 0, so the asynchronous reset sees an edge
  logic s_axis_tvalid_i = 1'b0;
  logic s_axis_tready_o;
  logic [IN_W-1:0] s_axis_tdata_i = '0;
  logic [CTX_W-1:0] s_axis_tdest_i = '0;
  logic m_axis_tvalid_o;
  logic [CONTEXTS-1:0] m_axis_tready_i = '0;
  logic [OUT_W-1:0] m_axis_tdata_o;
  logic [CTX_W-1:0] m_axis_tdest_o;
  logic [TUSER_W-1:0] m_axis_tuser_o;
  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [11:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [2:0] pprot_i = '0;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  logic irq_o;

  pf_engine #(
      .P(P),
      .CONTEXTS(CONTEXTS),
      .TAPS(TAPS),
      .PHASES(PHASES)
  ) dut (
      .*
  );

  bind pf_engine pf_tb_port_checks #(
      .CONTEXTS(pf_pkg::CONTEXTS),
      .CTX_W(pf_pkg::CTX_W),
      .OUT_W(40 * pf_pkg::P),
      .TUSER_W(pf_pkg::TUSER_W)
  ) port_checks (
      .*
  );

  // COVER POINTS
  pf_tb_cover #(
      .CONTEXTS (CONTEXTS),
      .CTX_W    (CTX_W),
      .MAX_DELAY(UPDATE_PERIODS * GROUPS)
  ) u_cover (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdest_i (s_axis_tdest_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdest_o (m_axis_tdest_o),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o)
  );

  // CLOCK AND WATCHDOG
  always #5 clk_i = ~clk_i;

  string test_name = "share_4";
  longint unsigned cycle = 0;
  longint unsigned cycle_budget = 200000;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > cycle_budget) $fatal(1, "pf_tb: %s ran past its budget of %0d cycles", test_name, cycle_budget);
  end

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
    #1;
  endtask

  // APB DRIVER
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit error);
    @(posedge clk_i);
    #1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = write ? wdata : 32'h0;
    pstrb_i = write ? strb : 4'h0;
    @(posedge clk_i);
    #1;
    penable_i = 1'b1;
    forever begin
      @(negedge clk_i);
      if (pready_o) break;
    end
    rdata = prdata_o;
    error = pslverr_o;
    @(posedge clk_i);
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_error = 1'b0);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, strb, unused, error);
    if (error != expect_error)
      $fatal(1, "pf_tb: write 0x%03h: PSLVERR %0d, expected %0d", addr, error, expect_error);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 1'b0);
    bit error;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, error);
    if (error != expect_error)
      $fatal(1, "pf_tb: read 0x%03h: PSLVERR %0d, expected %0d", addr, error, expect_error);
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) != (expected & mask))
      $fatal(1, "pf_tb: read 0x%03h: expected 0x%08h, seen 0x%08h (mask 0x%08h)", addr, expected,
             data, mask);
  endtask

  // CONFIGURATION HISTORY
  // Each applied commit or soft reset increments the epoch, so the epoch of a beat names its configuration.
  cfg_t active_cfg[CONTEXTS];
  logic [31:0] epoch_cfg[CONTEXTS][256][4];
  int epoch_gen[CONTEXTS][256];
  int epoch_now[CONTEXTS];
  int gen_now[CONTEXTS];
  bit accepting[CONTEXTS];
  int epoch_delay[CONTEXTS][256];  // D from LIVE, -1 until read
  int epoch_first[CONTEXTS][256];  // block index of the epoch's first beat, -1 until seen
  logic [31:0] live_last[CONTEXTS];
  bit soft_reset_seen[CONTEXTS];  // no beat yet since the last soft reset

  task automatic history_reset();
    for (int c = 0; c < CONTEXTS; c++) begin
      active_cfg[c] = cfg_default();
      epoch_now[c] = 0;
      gen_now[c] = 0;
      accepting[c] = 1'b0;
      for (int i = 0; i < 4; i++) epoch_cfg[c][0][i] = cfg_word(active_cfg[c], i);
      epoch_gen[c][0] = 0;
      for (int e = 0; e < 256; e++) epoch_delay[c][e] = -1;
      for (int e = 0; e < 256; e++) epoch_first[c][e] = -1;
      soft_reset_seen[c] = 1'b0;
    end
  endtask

  // The pending bit may clear at the sample point, before the round start that applies the
  // request, so LIVE is read one round after it clears.
  task automatic wait_applied(int ctx, int bit_index);
    logic [31:0] control;
    int polls = 0;
    do begin
      apb_read(ctx_addr(ctx, OFS_CONTROL), control);
      if (++polls > 200) $fatal(1, "pf_tb: context %0d request %0d never applied", ctx, bit_index);
    end while (control[bit_index]);
    wait_cycles(ROUND_SLOTS + 4);
  endtask

  task automatic check_epoch(int ctx);
    logic [31:0] live;
    apb_read(ctx_addr(ctx, OFS_LIVE), live);
    live_last[ctx] = live;
    epoch_delay[ctx][epoch_now[ctx]] = int'(live[30:24]);
    if (int'(live[15:8]) != epoch_now[ctx])
      $fatal(1, "pf_tb: context %0d epoch %0d after the request, expected %0d", ctx, live[15:8],
             epoch_now[ctx]);
    if (int'(live[19:16]) != gen_now[ctx] % 16)
      $fatal(1, "pf_tb: context %0d generation %0d after the request, expected %0d", ctx,
             live[19:16], gen_now[ctx] % 16);
    if (int'(live[30:24]) != pf_model_delay(active_cfg[ctx].groups))
      $fatal(1, "pf_tb: context %0d update delay %0d after the request, expected %0d", ctx,
             live[30:24], pf_model_delay(active_cfg[ctx].groups));
  endtask

  // The next epoch's entry is written before the request, because its first blocks can reach
  // egress before the poll below sees the request applied.
  task automatic prepare_epoch(int ctx, cfg_t cfg, bit restarts);
    int next = (epoch_now[ctx] + 1) % 256;
    epoch_delay[ctx][next] = -1;
    epoch_first[ctx][next] = -1;
    for (int i = 0; i < 4; i++) epoch_cfg[ctx][next][i] = cfg_word(cfg, i);
    epoch_gen[ctx][next] = gen_now[ctx] + int'(restarts);
  endtask

  task automatic enter_epoch(int ctx, cfg_t cfg, bit restarts);
    epoch_now[ctx] = (epoch_now[ctx] + 1) % 256;
    if (restarts) gen_now[ctx]++;
    active_cfg[ctx] = cfg;
  endtask

  task automatic commit(int ctx, cfg_t cfg, bit expect_reject = 1'b0);
    logic [31:0] status;
    bit restarts = cfg_restarts(active_cfg[ctx], cfg);
    if (!expect_reject && !pf_model_update_legal(cfg.groups, cfg.upd_log2))
      $fatal(1, "pf_tb: context %0d commit of %0d groups with update period 2^%0d expected to pass", ctx,
             cfg.groups, cfg.upd_log2);
    if (cfg.groups == 0) accepting[ctx] = 1'b0;
    for (int i = 0; i < 4; i++) apb_write(ctx_addr(ctx, OFS_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
    apb_write(ctx_addr(ctx, OFS_STATUS), 32'h8);
    if (!expect_reject) prepare_epoch(ctx, cfg, restarts);
    if (!expect_reject) cover_commit(ctx, cfg);
    apb_write(ctx_addr(ctx, OFS_CONTROL), 32'h1);
    wait_applied(ctx, 0);
    apb_read(ctx_addr(ctx, OFS_STATUS), status);
    if (status[3] != expect_reject)
      $fatal(1, "pf_tb: context %0d commit rejected %0d, expected %0d", ctx, status[3], expect_reject);
    if (!expect_reject) enter_epoch(ctx, cfg, restarts);
    check_epoch(ctx);
    if (!expect_reject && cfg.groups == 0 && live_last[ctx][0]) u_cover.event_seen(u_cover.EV_DRAIN_QUEUED);
    accepting[ctx] = active_cfg[ctx].groups != 0;
  endtask

  task automatic soft_reset(int ctx);
    prepare_epoch(ctx, active_cfg[ctx], 1'b1);
    if (!channels_idle()) u_cover.event_seen(u_cover.EV_SOFT_RESET_TRAFFIC);
    soft_reset_seen[ctx] = 1'b1;
    apb_write(ctx_addr(ctx, OFS_CONTROL), 32'h2);
    wait_applied(ctx, 1);
    enter_epoch(ctx, active_cfg[ctx], 1'b1);
    check_epoch(ctx);
    gen_floor[ctx] = gen_now[ctx];
  endtask

  // CHANNELIZER
  // Each context earns its slot count in credit every cycle and sends a beat at 32. Credit is
  // capped while a beat waits for the shared bus, so a late beat never bunches the next ones.
  int ch_slots[CONTEXTS];
  int ch_credit[CONTEXTS];
  int ch_left[CONTEXTS];
  int ch_source[CONTEXTS];  // 0 random symbols, 1 vector file, 2 full-scale noise
  int ch_pilot[CONTEXTS];
  int ch_format[CONTEXTS];
  int ch_amplitude[CONTEXTS];  // L in ADC units, 32 for sym_level 128 at the initial FFE gain of 4
  real ch_turns[CONTEXTS];  // frequency offset in turns per symbol
  longint ch_pilot_offset[CONTEXTS];  // symbol of the first pilot
  bit ch_pairs[CONTEXTS];  // beats go out in back-to-back pairs
  bit ch_turn_y[CONTEXTS];  // polarization Y arrives turned by a half turn
  int ch_due[CONTEXTS];  // beats earned and not yet sent
  int ch_pair_next = -1;
  bit ch_truth = 1'b0;  // record what context 0 sends for the channel analysis
  bit truth_all = 1'b0;  // record what every context sends, for its own bit count
  longint ch_symbol[CONTEXTS];
  int unsigned ch_rng[CONTEXTS];
  int ch_line[CONTEXTS];
  int ch_next = 0;
  logic [IN_W-1:0] file_blocks[$];

  localparam int SOURCE_RANDOM = 0;
  localparam int SOURCE_FILE = 1;
  localparam int SOURCE_FULL_SCALE = 2;

  task automatic channel_start(int ctx, int slots, int blocks, int source, int seed = 1);
    ch_slots[ctx] = slots;
    ch_credit[ctx] = 0;
    ch_left[ctx] = blocks;
    ch_source[ctx] = source;
    ch_pilot[ctx] = active_cfg[ctx].pilot_period;
    ch_format[ctx] = active_cfg[ctx].format;
    ch_amplitude[ctx] = 32;
    ch_turns[ctx] = 0.0;
    ch_pilot_offset[ctx] = 0;
    ch_pairs[ctx] = 1'b0;
    ch_turn_y[ctx] = 1'b0;
    ch_due[ctx] = 0;
    ch_symbol[ctx] = 0;
    ch_rng[ctx] = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + ctx);
    ch_line[ctx] = 0;
  endtask

  // Clips as the ADC does, which only a rotated DP-16-QAM corner reaches
  function automatic logic [7:0] random_level(int ctx, int symbol_value, int spread);
    int noise = int'(xorshift(ch_rng[ctx]) % (2 * spread + 1)) - spread;
    int level = symbol_value + noise;
    return 8'(level > 127 ? 127 : (level < -128 ? -128 : level));
  endfunction

  // Symbol of the context's format from one random draw, with its bits, b0 first, as the value
  function automatic int random_symbol(int format, int unsigned bits, int amplitude, output int re,
                                       output int im);
    bit b0 = bits[3];
    bit b1 = bits[7];
    bit b2 = bits[11];
    bit b3 = bits[15];
    case (format)
      FORMAT_BPSK: begin
        re = b0 ? -amplitude : amplitude;
        im = 0;
        return int'(b0);
      end
      FORMAT_QPSK: begin
        re = b0 ? -amplitude : amplitude;
        im = b1 ? -amplitude : amplitude;
        return 2 * int'(b0) + int'(b1);
      end
      FORMAT_8QAM: begin
        re = (b0 ? -amplitude : amplitude) * (b1 ? 3 : 1);
        im = b2 ? -amplitude : amplitude;
        return 4 * int'(b0) + 2 * int'(b1) + int'(b2);
      end
      default: begin
        re = (b0 ? -amplitude : amplitude) * (b1 ? 3 : 1);
        im = (b2 ? -amplitude : amplitude) * (b3 ? 3 : 1);
        return 8 * int'(b0) + 4 * int'(b1) + 2 * int'(b2) + int'(b3);
      end
    endcase
  endfunction

  function automatic logic [IN_W-1:0] make_block(int ctx);
    logic [IN_W-1:0] block = '0;
    int amplitude = ch_amplitude[ctx];
    int format = ch_format[ctx];
    int sym_re[2];
    int sym_im[2];
    int value[2];
    if (ch_source[ctx] == SOURCE_FILE) begin
      if (ch_line[ctx] < file_blocks.size()) block = file_blocks[ch_line[ctx]];
      ch_line[ctx]++;
      return block;
    end
    for (int k = 0; k < int'(P); k++) begin
      int pos = (ch_pilot[ctx] != 0 && ch_symbol[ctx] >= ch_pilot_offset[ctx]) ?
          int'((ch_symbol[ctx] - ch_pilot_offset[ctx]) % ch_pilot[ctx]) : -1;
      for (int p = 0; p < 2; p++) begin
        value[p] = 0;
        if (pos == 0 || pos == 1) begin
          int sign = (p == 1 && pos == 1) ? -1 : 1;
          sym_re[p] = sign * corner_re(format) * amplitude;
          sym_im[p] = sign * corner_im(format) * amplitude;
        end else begin
          value[p] = random_symbol(format, xorshift(ch_rng[ctx]), amplitude, sym_re[p], sym_im[p]);
        end
        if (p == 1 && ch_turn_y[ctx]) begin
          sym_re[p] = -sym_re[p];
          sym_im[p] = -sym_im[p];
        end
        if (ch_turns[ctx] != 0.0) begin
          real turn = ch_turns[ctx] * real'(ch_symbol[ctx]);
          real angle = 6.283185307179586 * (turn - $floor(turn));
          int re = sym_re[p];
          sym_re[p] = int'(real'(re) * $cos(angle) - real'(sym_im[p]) * $sin(angle));
          sym_im[p] = int'(real'(sym_im[p]) * $cos(angle) + real'(re) * $sin(angle));
        end
        for (int half = 0; half < 2; half++) begin
          int s = 2 * k + half;
          int base = 16 * (p * 2 * int'(P) + s);
          logic [7:0] re, im;
          if (ch_source[ctx] == SOURCE_FULL_SCALE) begin
            int unsigned bits = xorshift(ch_rng[ctx]);
            re = bits[7:0];
            im = bits[15:8];
          end else if (half == 0) begin
            re = random_level(ctx, sym_re[p], 5);
            im = random_level(ctx, sym_im[p], 5);
          end else begin
            re = random_level(ctx, sym_re[p] / 2, 20);
            im = random_level(ctx, sym_im[p] / 2, 20);
          end
          block[base+:8] = re;
          block[base+8+:8] = im;
        end
      end
      if (ctx == 0 && ch_truth) begin
        bits_pilot.push_back(pos == 0 || pos == 1);
        bits_x.push_back(value[0]);
        bits_y.push_back(value[1]);
      end
      if (truth_all) begin
        src_pilot[ctx].push_back(pos == 0 || pos == 1);
        src_x[ctx].push_back(value[0]);
        src_y[ctx].push_back(value[1]);
      end
      ch_symbol[ctx]++;
    end
    return block;
  endfunction

  bit bad_beat_request = 1'b0;
  int bad_beat_dest = 0;

  // Declarations in these loops are automatic, because a static one would keep its first value.
  initial begin
    forever begin
      automatic int chosen = -1;
      @(posedge clk_i);
      #1;
      s_axis_tvalid_i = 1'b0;
      for (int c = 0; c < CONTEXTS; c++) begin
        automatic int cost = ch_pairs[c] ? 64 : 32;
        if (ch_left[c] == 0) ch_due[c] = 0;
        if (ch_left[c] > 0 && ch_due[c] == 0) begin
          ch_credit[c] += ch_slots[c];
          if (ch_credit[c] >= cost) begin
            ch_credit[c] -= cost;
            ch_due[c] = ch_pairs[c] ? 2 : 1;
          end
        end
      end
      if (!s_axis_tready_o || !rst_ni) continue;
      if (bad_beat_request) begin
        s_axis_tvalid_i = 1'b1;
        s_axis_tdest_i = CTX_W'(bad_beat_dest);
        s_axis_tdata_i = {IN_W / 32{32'hDEAD_BEEF}};
        bad_beat_request = 1'b0;
        continue;
      end
      // The second beat of a pair goes out in the cycle after the first
      if (ch_pair_next >= 0 && ch_left[ch_pair_next] > 0 && ch_due[ch_pair_next] > 0) begin
        chosen = ch_pair_next;
      end else begin
        for (int i = 0; i < CONTEXTS; i++) begin
          automatic int c = (ch_next + i) % CONTEXTS;
          if (ch_left[c] > 0 && ch_due[c] > 0) begin
            chosen = c;
            break;
          end
        end
        if (chosen >= 0) ch_next = (chosen + 1) % CONTEXTS;
      end
      ch_pair_next = -1;
      if (chosen < 0) continue;
      ch_due[chosen]--;
      if (ch_due[chosen] > 0) ch_pair_next = chosen;
      ch_left[chosen]--;
      s_axis_tvalid_i = 1'b1;
      s_axis_tdest_i = CTX_W'(chosen);
      s_axis_tdata_i = make_block(chosen);
    end
  end

  // A format or share commit requested while the context's pilot frame is past its pilots, and a
  // cma_periods commit once the generation's blocks reach egress
  function automatic void cover_commit(int ctx, cfg_t cfg);
    if ((cfg.format != active_cfg[ctx].format || cfg.groups != active_cfg[ctx].groups) && cfg.groups != 0 &&
        active_cfg[ctx].pilot_period != 0 && ch_left[ctx] > 0 && ch_symbol[ctx] % active_cfg[ctx].pilot_period >= 2)
      u_cover.commit_mid_frame(active_cfg[ctx].format, cfg.format);
    if (cfg.cma_periods != active_cfg[ctx].cma_periods && !cfg_restarts(active_cfg[ctx], cfg) && cfg.groups != 0 &&
        sb_gen[ctx] == gen_now[ctx])
      u_cover.event_seen(u_cover.EV_CMA_PERIODS_COMMIT);
  endfunction

  function automatic bit channels_idle();
    for (int c = 0; c < CONTEXTS; c++) if (ch_left[c] > 0) return 1'b0;
    return 1'b1;
  endfunction

  // FEC SINK
  // The ready bits follow their own pattern and never look at TVALID.
  localparam int SINK_ALWAYS = 0;
  localparam int SINK_RANDOM = 1;
  localparam int SINK_STALL = 2;
  localparam int SINK_NEVER = 3;
  localparam int SINK_TOGGLE = 4;
  localparam int SINK_PULSE = 5;
  int sink_mode[CONTEXTS];
  int sink_percent[CONTEXTS];
  int sink_period[CONTEXTS];  // cycles high, then as many low
  int sink_phase[CONTEXTS];  // the one low cycle of a pulse, the offset of a toggle
  longint unsigned sink_stall_from[CONTEXTS];
  longint unsigned sink_stall_to[CONTEXTS];

  initial begin
    forever begin
      @(posedge clk_i);
      #1;
      for (int c = 0; c < CONTEXTS; c++) begin
        case (sink_mode[c])
          SINK_ALWAYS: m_axis_tready_i[c] = 1'b1;
          SINK_RANDOM: m_axis_tready_i[c] = ($urandom % 100) < sink_percent[c];
          SINK_STALL: m_axis_tready_i[c] = !(cycle >= sink_stall_from[c] && cycle < sink_stall_to[c]);
          SINK_TOGGLE: m_axis_tready_i[c] = ((cycle + longint'(sink_phase[c])) / longint'(sink_period[c])) % 2 == 0;
          SINK_PULSE: m_axis_tready_i[c] = (cycle % longint'(sink_period[c])) != longint'(sink_phase[c]);
          default: m_axis_tready_i[c] = 1'b0;
        endcase
      end
    end
  end

  // INGRESS MONITOR
  // Every accepted beat gets the next sequence number of its context unless the testbench
  // predicts a drop.
  logic [IN_W-1:0] in_log[int];
  int in_seq[CONTEXTS];
  int in_drops[CONTEXTS];
  int in_bad_tdest = 0;
  int in_beats = 0;

  function automatic int log_key(int ctx, int seq);
    return ctx * SEQ_SPAN + seq;
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni && s_axis_tvalid_i && s_axis_tready_o) begin
      automatic int c = int'(s_axis_tdest_i);
      if (c >= CONTEXTS) begin
        in_bad_tdest++;
      end else if (!accepting[c]) begin
        in_drops[c]++;
      end else begin
        in_log[log_key(c, in_seq[c])] = s_axis_tdata_i;
        in_seq[c] = (in_seq[c] + 1) % SEQ_SPAN;
        in_beats++;
      end
    end
  end

  // SCOREBOARD
  int sb_next[CONTEXTS];  // next sequence number not yet accounted for
  int sb_missing[CONTEXTS];  // accepted beats never seen at egress
  int sb_gen[CONTEXTS];
  bit sb_started[CONTEXTS];
  int sb_last_seq[CONTEXTS];
  int sb_last_epoch[CONTEXTS];
  bit sb_lock[CONTEXTS];
  int sb_restart_seq[CONTEXTS];
  longint sb_lock_symbols[CONTEXTS];  // from the restart block to the end of the first locked block
  int sb_lock_lost[CONTEXTS];
  int sb_checked = 0;
  int sb_per_ctx[CONTEXTS];
  bit masked_seen[CONTEXTS];  // a pilot-masked block came in this generation
  int mode_block[CONTEXTS];  // last block index accounted for by cover_mode
  int mode_epoch[CONTEXTS];
  int idle_ends[CONTEXTS];  // period ends of the generation with adapt_en clear
  int zero_deltas_seen[CONTEXTS];  // model count of records applied with a zero delta
  int frequency_changes_seen[CONTEXTS];  // model count of applied-frequency changes
  int frequency_before_restart[CONTEXTS];  // model's F after the last block checked before a restart

  // Isolation runs record one pass and compare the next against it
  bit record_pass = 1'b0;
  bit compare_pass = 1'b0;
  int compare_skip = -1;  // context left out of the comparison
  logic [OUT_W+TUSER_W-1:0] recorded[int];

  // Channel analysis of context 0
  bit analyze = 1'b0;
  int bits_x[$];
  int bits_y[$];
  bit bits_pilot[$];
  int sym_errors[int];
  longint lock_symbol = -1;
  longint relock_symbol = -1;  // latest lock of context 0
  int locked_beats = 0;
  longint bits_checked = 0;
  int file_seq0 = 0;
  int misaligned = 0;

  // Bit count of every context's own source
  int src_x[CONTEXTS][$];
  int src_y[CONTEXTS][$];
  bit src_pilot[CONTEXTS][$];
  int src_seq0[CONTEXTS];
  longint ctx_bits[CONTEXTS];
  longint ctx_errors[CONTEXTS];
  int ctx_misaligned[CONTEXTS];
  longint ctx_error_first[CONTEXTS];  // first and last symbol with a bit error, -1 before one
  longint ctx_error_last[CONTEXTS];

  task automatic scoreboard_reset();
    if (!channels_idle()) u_cover.event_seen(u_cover.EV_GLOBAL_RESET_TRAFFIC);
    for (int c = 0; c < CONTEXTS; c++) begin
      in_seq[c] = 0;
      in_drops[c] = 0;
      sb_next[c] = 0;
      sb_missing[c] = 0;
      sb_gen[c] = -1;
      sb_started[c] = 1'b0;
      sb_lock[c] = 1'b0;
      sb_restart_seq[c] = 0;
      sb_lock_symbols[c] = -1;
      sb_lock_lost[c] = 0;
      sb_per_ctx[c] = 0;
      masked_seen[c] = 1'b0;
      mode_block[c] = -1;
      mode_epoch[c] = 0;
      idle_ends[c] = 0;
      zero_deltas_seen[c] = 0;
      frequency_changes_seen[c] = 0;
      frequency_before_restart[c] = 0;
      held_seq[c] = -1;
      held_after_fall[c] = 0;
      held_again[c] = 0;
      gen_floor[c] = 0;
      ch_left[c] = 0;
      ch_credit[c] = 0;
      ch_due[c] = 0;
    end
    ch_pair_next = -1;
    in_bad_tdest = 0;
    in_log.delete();
    pf_model_setup(P, TAPS, PHASES);
  endtask

  function automatic void mismatch(int ctx, int seq, string field, int index, longint expected,
                                   longint seen);
    $display("pf_tb: MISMATCH %s context %0d seq %0d %s[%0d] expected %0d seen %0d", test_name, ctx,
             seq, field, index, expected, seen);
    $fatal(1, "pf_tb: %s failed", test_name);
  endfunction

  function automatic int seq_ahead(int from, int to);
    return (to - from + SEQ_SPAN) % SEQ_SPAN;
  endfunction

  function automatic int run_model(int ctx, int restart, int seq, int epoch,
                                   output logic [OUT_W-1:0] llr, output int count);
    bit [MAX_IN_W-1:0] data = '0;
    bit [MAX_OUT_W-1:0] out;
    int lock;
    if (!in_log.exists(log_key(ctx, seq)))
      mismatch(ctx, seq, "ingress record", 0, 1, 0);
    data[IN_W-1:0] = in_log[log_key(ctx, seq)];
    lock = pf_model_block(ctx, restart, seq, epoch_cfg[ctx][epoch][0], epoch_cfg[ctx][epoch][1],
                          epoch_cfg[ctx][epoch][2], epoch_cfg[ctx][epoch][3], data, out, count);
    llr = out[OUT_W-1:0];
    return lock;
  endfunction

  function automatic void check_beat(int ctx, logic [OUT_W-1:0] data, logic [TUSER_W-1:0] user);
    int count = int'(user[LLR_COUNT_W-1:0]);
    int seq = int'(user[LLR_COUNT_W+:SEQ_W]);
    int epoch = int'(user[LLR_COUNT_W+SEQ_W+:EPOCH_W]);
    bit lock = user[LLR_COUNT_W+SEQ_W+EPOCH_W];
    bit restart = user[LLR_COUNT_W+SEQ_W+EPOCH_W+1];
    bit expect_restart;
    logic [OUT_W-1:0] llr;
    int exp_count;
    int exp_lock;
    int gen = epoch_gen[ctx][epoch];

    // ORDER
    if (sb_started[ctx]) begin
      if (epoch == sb_last_epoch[ctx]) begin
        if (seq_ahead(sb_last_seq[ctx], seq) == 0 || seq_ahead(sb_last_seq[ctx], seq) >= SEQ_SPAN / 2)
          mismatch(ctx, seq, "seq order", 0, (sb_last_seq[ctx] + 1) % SEQ_SPAN, seq);
      end else if ((epoch - sb_last_epoch[ctx] + 256) % 256 >= 128) begin
        mismatch(ctx, seq, "epoch order", 0, sb_last_epoch[ctx], epoch);
      end
    end
    if (seq_ahead(sb_next[ctx], seq) >= seq_ahead(sb_next[ctx], in_seq[ctx]))
      mismatch(ctx, seq, "seq not accepted", 0, sb_next[ctx], seq);

    // RESTART
    expect_restart = !sb_started[ctx] || gen != sb_gen[ctx];
    if (restart != expect_restart) mismatch(ctx, seq, "restart", 0, expect_restart, restart);

    // MODEL
    // Blocks skipped at egress are processed with the configuration of the beat that follows them.
    sb_missing[ctx] += seq_ahead(sb_next[ctx], seq);
    if (!restart) begin
      for (int s = pf_model_next_seq(ctx); s != seq; s = (s + 1) % SEQ_SPAN)
        void'(run_model(ctx, 0, s, epoch, llr, exp_count));
    end else begin
      frequency_before_restart[ctx] = pf_model_probe(ctx, 11);
    end
    exp_lock = run_model(ctx, restart, seq, epoch, llr, exp_count);
    sb_next[ctx] = (seq + 1) % SEQ_SPAN;
    sb_started[ctx] = 1'b1;
    sb_gen[ctx] = gen;
    sb_last_seq[ctx] = seq;
    sb_last_epoch[ctx] = epoch;

    // FIELDS
    if (count != exp_count) mismatch(ctx, seq, "count", 0, exp_count, count);
    for (int f = 0; f < FIELDS; f++) begin
      if (data[5*f+:5] != llr[5*f+:5])
        mismatch(ctx, seq, "llr", f, longint'($signed(llr[5*f+:5])), longint'($signed(data[5*f+:5])));
    end
    if (lock != exp_lock) mismatch(ctx, seq, "lock", 0, exp_lock, lock);

    // RECORDED RUN
    if (record_pass) recorded[log_key(ctx, seq)] = {data, user};
    if (compare_pass && ctx != compare_skip) begin
      if (!recorded.exists(log_key(ctx, seq)))
        mismatch(ctx, seq, "recorded beat", 0, 0, 1);
      else if (recorded[log_key(ctx, seq)] != {data, user})
        mismatch(ctx, seq, "recorded beat", 0, 0, 1);
    end

    // LOCK HISTORY
    if (restart) begin
      sb_restart_seq[ctx] = seq;
      sb_lock_symbols[ctx] = -1;
    end else if (sb_lock[ctx] && !lock) begin
      sb_lock_lost[ctx]++;
    end
    if (lock && sb_lock_symbols[ctx] < 0)
      sb_lock_symbols[ctx] = longint'(seq_ahead(sb_restart_seq[ctx], seq) + 1) * P;

    if (analyze && ctx == 0) analyze_beat(seq, count, data, lock, int'(epoch_cfg[ctx][epoch][0] & 3));
    cover_beat(ctx, seq, epoch, restart);
    if (truth_all) count_bits(ctx, seq, count, data, lock, int'(epoch_cfg[ctx][epoch][0] & 3));
    sb_lock[ctx] = lock;
    sb_checked++;
    sb_per_ctx[ctx]++;
  endfunction

  // Cover points of a checked beat. Back-to-back distances count from each
  // period end whose record is still pending, up to the D read from LIVE.
  function automatic void cover_beat(int ctx, int seq, int epoch, bit restart);
    logic [31:0] word0 = epoch_cfg[ctx][epoch][0];
    logic [31:0] word1 = epoch_cfg[ctx][epoch][1];
    int format = int'(word0[1:0]);
    int groups = int'(word0[7:4]);
    int period = int'(word0[16:8]);
    int delay = epoch_delay[ctx][epoch];
    int period_blocks = 1 << word1[2:0];
    u_cover.setting(format, groups, period, int'(word0[20]));
    if (groups == GROUPS && delay > 0) begin
      int block = seq_ahead(sb_restart_seq[ctx], seq);
      for (int last = (block / period_blocks) * period_blocks - 1; last >= 0 && block - last <= delay;
           last -= period_blocks)
        u_cover.gap(block - last);
    end
    if (ch_source[ctx] == SOURCE_FULL_SCALE) u_cover.saturation(format);
    cover_mode(ctx, seq, epoch, restart);
    cover_records(ctx);

    // FIRST PILOT-MASKED BLOCK
    // The model has just run this beat's block, so its probe gives that block's mask.
    if (restart) masked_seen[ctx] = 1'b0;
    if (!masked_seen[ctx] && pf_model_probe(ctx, 7) != 0) begin
      masked_seen[ctx] = 1'b1;
      u_cover.first_masked(format, groups);
    end
    if (restart && soft_reset_seen[ctx]) begin
      u_cover.event_seen(u_cover.EV_FIRST_BEAT_AFTER_SOFT_RESET);
      soft_reset_seen[ctx] = 1'b0;
    end
    for (int lone = 0; lone < CONTEXTS; lone++)
      for (int wide = 0; wide < CONTEXTS; wide++)
        if (active_cfg[lone].groups == 1 && active_cfg[wide].groups == 7 && sink_mode[lone] == SINK_TOGGLE)
          u_cover.small_beside_large(sink_period[lone]);
  endfunction

  // RECORDS APPLIED
  // The model counts the records it applied with a zero delta and those that changed the applied
  // frequency at their target block. The counts only clear at pf_model_setup.
  function automatic void cover_records(int ctx);
    int zero_deltas = pf_model_probe(ctx, 8);
    int changes = pf_model_probe(ctx, 9);
    if (zero_deltas != zero_deltas_seen[ctx]) u_cover.event_seen(u_cover.EV_ZERO_DELTA_APPLIED);
    if (changes != frequency_changes_seen[ctx]) u_cover.event_seen(u_cover.EV_FREQUENCY_APPLIED);
    zero_deltas_seen[ctx] = zero_deltas;
    frequency_changes_seen[ctx] = changes;
  endfunction

  // ADAPTATION MODE
  // Blocks skipped at egress count with the configuration of the beat that follows them, as the
  // model runs them.
  function automatic void cover_mode(int ctx, int seq, int epoch, bit restart);
    logic [31:0] word1 = epoch_cfg[ctx][epoch][1];
    logic [31:0] previous;
    int period_blocks = 1 << word1[2:0];
    int block = seq_ahead(sb_restart_seq[ctx], seq);
    if (restart) begin
      mode_block[ctx] = -1;
      mode_epoch[ctx] = epoch;
      idle_ends[ctx] = 0;
    end
    if (epoch_first[ctx][epoch] < 0) epoch_first[ctx][epoch] = block;
    for (int b = mode_block[ctx] + 1; b <= block; b++)
      if ((b + 1) % period_blocks == 0 && !word1[15]) idle_ends[ctx]++;
    mode_block[ctx] = block;
    if (epoch == mode_epoch[ctx]) return;

    previous = epoch_cfg[ctx][mode_epoch[ctx]][1];
    mode_epoch[ctx] = epoch;
    if ((word1[28] != previous[28] || word1[27:16] != previous[27:16]) && block % period_blocks != 0)
      u_cover.event_seen(u_cover.EV_MODE_COMMIT_MID_PERIOD);
    if (word1[15] && !previous[15] && idle_ends[ctx] >= int'(word1[27:16]))
      u_cover.event_seen(u_cover.EV_ADAPT_AFTER_IDLE_PERIODS);
  endfunction

  // EGRESS MONITOR
  always @(negedge clk_i) begin
    if (rst_ni && m_axis_tvalid_o) begin
      automatic int c = int'(m_axis_tdest_o);
      if (c >= CONTEXTS) mismatch(c, 0, "tdest", 0, CONTEXTS - 1, c);
      if (m_axis_tready_i[c]) check_beat(c, m_axis_tdata_o, m_axis_tuser_o);
    end
  end

  // HELD BEATS
  // A beat presented while its ready bit is low does not transfer and stays at the head of its
  // queue, so the context presents the same block next unless a soft reset dropped it. After a
  // soft reset has been applied no block of an older generation is presented.
  int held_seq[CONTEXTS];  // -1 when no beat is held
  int held_gen[CONTEXTS];
  int held_after_fall[CONTEXTS];  // held beats whose ready bit was high in the cycle before
  int held_again[CONTEXTS];  // held beats presented again
  int gen_floor[CONTEXTS];  // oldest generation that may still be presented
  logic [CONTEXTS-1:0] ready_before = '0;

  always @(negedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < CONTEXTS; c++) held_seq[c] = -1;
    end else if (m_axis_tvalid_o && int'(m_axis_tdest_o) < CONTEXTS) begin
      automatic int c = int'(m_axis_tdest_o);
      automatic int seq = int'(m_axis_tuser_o[LLR_COUNT_W+:SEQ_W]);
      automatic int gen = epoch_gen[c][int'(m_axis_tuser_o[LLR_COUNT_W+SEQ_W+:EPOCH_W])];
      if (gen < gen_floor[c]) mismatch(c, seq, "generation after soft reset", 0, gen_floor[c], gen);
      if (held_seq[c] >= 0 && gen == held_gen[c]) begin
        if (seq != held_seq[c]) mismatch(c, seq, "held beat", 0, held_seq[c], seq);
        held_again[c]++;
      end
      held_seq[c] = m_axis_tready_i[c] ? -1 : seq;
      held_gen[c] = gen;
      if (!m_axis_tready_i[c] && ready_before[c]) held_after_fall[c]++;
    end
    ready_before = m_axis_tready_i;
  end

  // CHANNEL ANALYSIS
  // Lanes map to transmitted symbols by the FFE lag. Once locked, the non-pilot lanes carry the
  // symbols the generator did not mark as pilots.
  function automatic void analyze_beat(int seq, int count, logic [OUT_W-1:0] data, bit lock, int format);
    int block = seq_ahead(file_seq0, seq);
    int width = format_bits(format);
    int field = 0;
    int lanes = 0;
    if (lock && lock_symbol < 0) lock_symbol = longint'(block + 1) * P;
    if (lock && !sb_lock[0]) relock_symbol = longint'(block + 1) * P;
    if (!(lock && sb_lock[0])) return;
    locked_beats++;
    for (int k = 0; k < int'(P); k++) begin
      int m = block * int'(P) + k - int'(LAG);
      if (m < 0 || m >= bits_pilot.size() || !bits_pilot[m]) lanes++;
    end
    if (count != 2 * width * lanes) begin
      misaligned++;
      return;
    end
    for (int k = 0; k < int'(P); k++) begin
      int m = block * int'(P) + k - int'(LAG);
      int errors = 0;
      if (m >= 0 && m < bits_pilot.size() && bits_pilot[m]) continue;
      for (int p = 0; p < 2; p++) begin
        int value = (p == 0) ? (m >= 0 && m < bits_x.size() ? bits_x[m] : 0) :
            (m >= 0 && m < bits_y.size() ? bits_y[m] : 0);
        for (int i = 0; i < width; i++) begin
          bit sent = value[width-1-i];
          bit seen = data[5*(field+i)+4];
          if (m >= 0 && m < bits_x.size()) errors += int'(sent != seen);
        end
        field += width;
        if (m >= 0 && m < bits_x.size()) bits_checked += width;
      end
      if (errors > 0) sym_errors[m] = errors;
    end
  endfunction

  // Counts the bits of a beat that follows a locked beat, as analyze_beat does for context 0
  function automatic void count_bits(int ctx, int seq, int count, logic [OUT_W-1:0] data, bit lock,
                                     int format);
    int block = seq_ahead(src_seq0[ctx], seq);
    int width = format_bits(format);
    int sent_symbols = src_pilot[ctx].size();
    int field = 0;
    int lanes = 0;
    if (!(lock && sb_lock[ctx])) return;
    for (int k = 0; k < int'(P); k++) begin
      int m = block * int'(P) + k - int'(LAG);
      if (m < 0 || m >= sent_symbols || !src_pilot[ctx][m]) lanes++;
    end
    if (count != 2 * width * lanes) begin
      ctx_misaligned[ctx]++;
      return;
    end
    for (int k = 0; k < int'(P); k++) begin
      int m = block * int'(P) + k - int'(LAG);
      bit known = m >= 0 && m < sent_symbols;
      if (known && src_pilot[ctx][m]) continue;
      for (int p = 0; p < 2; p++) begin
        int value = !known ? 0 : (p == 0 ? src_x[ctx][m] : src_y[ctx][m]);
        for (int i = 0; i < width; i++) begin
          if (known && value[width-1-i] != data[5*(field+i)+4]) begin
            ctx_errors[ctx]++;
            if (ctx_error_first[ctx] < 0) ctx_error_first[ctx] = m;
            ctx_error_last[ctx] = m;
          end
        end
        field += width;
        if (known) ctx_bits[ctx] += width;
      end
    end
  endfunction

  task automatic load_vectors(string prefix);
    int fd;
    string line;
    logic [IN_W-1:0] block;
    int index, x, y;
    string xs, ys;
    file_blocks.delete();
    fd = $fopen({prefix, ".blocks.hex"}, "r");
    if (fd == 0) $fatal(1, "pf_tb: cannot open %s.blocks.hex", prefix);
    while ($fgets(line, fd)) begin
      if (line.len() < 2) continue;
      void'($sscanf(line, "%h", block));
      file_blocks.push_back(block);
    end
    $fclose(fd);
    bits_x.delete();
    bits_y.delete();
    bits_pilot.delete();
    fd = $fopen({prefix, ".bits.hex"}, "r");
    if (fd == 0) $fatal(1, "pf_tb: cannot open %s.bits.hex", prefix);
    while ($fscanf(fd, "%d %s %s", index, xs, ys) == 3) begin
      bits_pilot.push_back(xs == "P");
      bits_x.push_back(xs == "P" ? 0 : xs.atoi());
      bits_y.push_back(ys == "P" ? 0 : ys.atoi());
    end
    $fclose(fd);
    $display("pf_tb: %0d blocks and %0d symbols from %s", file_blocks.size(), bits_x.size(), prefix);
  endtask

  // RESET AND COMPLETION
  task automatic global_reset(int cycles = 8);
    rst_ni = 1'b0;
    history_reset();
    scoreboard_reset();
    wait_cycles(cycles);
    @(negedge clk_i);
    rst_ni = 1'b1;
    do wait_cycles(1); while (!s_axis_tready_o);
  endtask

  function automatic bit all_seen();
    for (int c = 0; c < CONTEXTS; c++) if (sb_next[c] != in_seq[c] && accepting[c]) return 1'b0;
    return 1'b1;
  endfunction

  // Waits for the traffic to leave, then checks that every accepted beat is accounted for
  task automatic drain_and_account(bit allow_loss = 1'b0);
    logic [31:0] value;
    int waited = 0;
    while (!channels_idle()) wait_cycles(16);
    for (int c = 0; c < CONTEXTS; c++) sink_mode[c] = SINK_ALWAYS;
    while (!all_seen() && waited < 4000) begin
      wait_cycles(16);
      waited += 16;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      int overflow, reset_drop, drop;
      int tail = seq_ahead(sb_next[c], in_seq[c]);
      apb_read(ctx_addr(c, OFS_CNT_OVERFLOW), value);
      overflow = int'(value[15:0]);
      apb_read(ctx_addr(c, OFS_CNT_RESET_DROP), value);
      reset_drop = int'(value[15:0]);
      apb_read(ctx_addr(c, OFS_CNT_DROP), value);
      drop = int'(value[15:0]);
      // Blocks lost at the end of a lossy run show up here rather than as a gap before a later beat
      if (tail != 0 && !allow_loss) mismatch(c, in_seq[c], "beats never seen", 0, 0, tail);
      sb_missing[c] += tail;
      sb_next[c] = in_seq[c];
      if (drop < in_drops[c]) mismatch(c, in_seq[c], "CNT_DROP", 0, in_drops[c], drop);
      if (overflow != 0) u_cover.event_seen(u_cover.EV_OVERFLOW);
      if (sb_missing[c] != overflow + reset_drop + drop - in_drops[c])
        mismatch(c, in_seq[c], "missing beats", 0, overflow + reset_drop + drop - in_drops[c],
                 sb_missing[c]);
      if (!allow_loss && sb_missing[c] != 0) mismatch(c, in_seq[c], "missing beats", 0, 0, sb_missing[c]);
    end
  endtask

  function automatic void pass();
    $display("pf_tb: %s PASS (%0d beats checked)", test_name, sb_checked);
    $display("PASS");
    $finish;
  endfunction

  `include "pf_tb_tests.svh"

endmodule
