// TEST SETUP
string vectors = "";
string run_name = "";
localparam longint REACQUIRE_SYMBOLS = 65536;

task automatic start_test();
  global_reset();
  expect_read(REG_ID, ID_VALUE);
  expect_read(REG_BUILD0, {8'(PHASES), 8'(TAPS), 8'(CONTEXTS), 8'(P)});
endtask

function automatic cfg_t random_cfg(int groups);
  cfg_t cfg = cfg_default();
  cfg.groups = groups;
  cfg.pilot_period = 64;
  cfg.cma_periods = 8;
  return cfg;
endfunction

// Symbols of the first slip-free stretch that still show errors once locked
function automatic int errors_between(longint from, longint to);
  int total = 0;
  foreach (sym_errors[m]) if (m >= from && m < to) total += sym_errors[m];
  return total;
endfunction

// The first few symbols with errors, for failure messages
function automatic string error_symbols(longint from, longint to);
  string text = "";
  int listed = 0;
  foreach (sym_errors[m]) begin
    if (m < from || m >= to) continue;
    if (listed == 8) return {text, " ..."};
    text = {text, $sformatf(" %0d", m)};
    listed++;
  end
  return text;
endfunction

task automatic run_vectors(cfg_t cfg, int slots);
  if (vectors == "") $fatal(1, "pf_tb: %s needs +vectors=PREFIX", test_name);
  load_vectors(vectors);
  commit(0, cfg);
  analyze = 1'b1;
  file_seq0 = in_seq[0];
  channel_start(0, slots, file_blocks.size(), SOURCE_FILE);
endtask

task automatic report_lock(int period);
  if (lock_symbol < 0) $fatal(1, "pf_tb: %s never locked", test_name);
  $display("pf_tb: %s locked after %0d symbols (%0d frames of %0d)", test_name, lock_symbol,
           lock_symbol / period, period);
  if (lock_symbol > REACQUIRE_SYMBOLS)
    $fatal(1, "pf_tb: %s locked after more than %0d symbols", test_name, REACQUIRE_SYMBOLS);
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d locked beats", test_name, misaligned);
endtask

// SHARE
task automatic test_share(int slots);
  cfg_t cfg = random_cfg(slots / 4);
  if (slots == 16) begin
    cfg.mu_cma = 10;
    cfg.mu_dd = 12;
  end
  commit(0, cfg);
  channel_start(0, slots, 600, SOURCE_RANDOM);
  drain_and_account();
endtask

// PILOTS
task automatic test_pilots(int period);
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = period;
  run_vectors(cfg, 32);
  drain_and_account();
  if (period == 0) begin
    if (lock_symbol >= 0) $fatal(1, "pf_tb: %s locked with pilots off", test_name);
    return;
  end
  report_lock(period);
  if (errors_between(0, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after lock", test_name, errors_between(0, 1 << 30));
endtask

task automatic test_accuracy();
  longint bits;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = 40;
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(40);
  bits = longint'(locked_beats) * 4 * P;
  $display("pf_tb: %s %0d bit errors in about %0d bits after lock", test_name,
           errors_between(0, 1 << 30), bits);
endtask

// Symbol 3001 is the second pilot of its frame, and 3005 a data symbol
task automatic test_slips(int first);
  int period = 40;
  int slips[$] = '{first, 6000};  // the second lands on a pilot
  logic [31:0] value;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = period;
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(period);
  for (int i = 0; i < slips.size(); i++) begin
    longint from = slips[i] + 2 * period + 2;
    longint to = (i + 1 < slips.size()) ? slips[i+1] : bits_x.size();
    int errors = errors_between(from, to);
    $display("pf_tb: slip at symbol %0d: %0d bit errors before symbol %0d, %0d after", slips[i],
             errors_between(slips[i], from), from, errors);
    if (errors != 0) $fatal(1, "pf_tb: slip at symbol %0d not corrected within two pilot periods", slips[i]);
    u_cover.slip(FORMAT_QPSK, int'(bits_pilot[slips[i]]));
  end
  if (errors_between(lock_symbol, slips[0]) != 0) $fatal(1, "pf_tb: bit errors before the first slip");
  apb_read(ctx_addr(0, OFS_CNT_SLIP), value);
  if (value[15:0] < 16'(slips.size())) $fatal(1, "pf_tb: CNT_SLIP %0d, expected at least %0d", value[15:0], slips.size());
endtask

task automatic test_saturation(int format);
  cfg_t cfg = (format == FORMAT_QPSK) ? cfg_default() : cfg_format(format, 4, 40);
  cfg.groups = 4;
  cfg.pilot_period = 40;
  run_vectors(cfg, 16);
  while (!channels_idle()) wait_cycles(16);
  analyze = 1'b0;
  channel_start(0, 16, 200, SOURCE_FULL_SCALE);
  drain_and_account();
endtask

// BACKPRESSURE
task automatic test_backpressure(bit long_stall);
  cfg_t cfg = random_cfg(long_stall ? 1 : 2);
  commit(0, cfg);
  if (long_stall) begin
    sink_mode[0] = SINK_STALL;
    sink_stall_from[0] = cycle + 1000;
    sink_stall_to[0] = cycle + 21000;
    channel_start(0, 4, 2900, SOURCE_RANDOM);
  end else begin
    sink_mode[0] = SINK_RANDOM;
    sink_percent[0] = 30;
    channel_start(0, 8, 800, SOURCE_RANDOM);
  end
  drain_and_account(1'b1);
  if (sb_missing[0] == 0) $fatal(1, "pf_tb: %s overflowed no block", test_name);
  $display("pf_tb: %s dropped %0d blocks at egress", test_name, sb_missing[0]);
endtask

// RESETS AND COMMITS
task automatic test_global_reset();
  logic [31:0] value;
  commit(0, random_cfg(4));
  channel_start(0, 16, 400, SOURCE_RANDOM);
  wait_cycles(700);

  // The reset lands in the middle of the traffic, then a beat and an APB write go out in the
  // first cycle that TREADY is high again.
  rst_ni = 1'b0;
  history_reset();
  scoreboard_reset();
  wait_cycles(6);
  @(negedge clk_i);
  rst_ni = 1'b1;
  do begin
    @(posedge clk_i);
    #2;
  end while (!s_axis_tready_o);
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = '0;
  s_axis_tdata_i = '0;
  psel_i = 1'b1;
  penable_i = 1'b0;
  pwrite_i = 1'b1;
  paddr_i = REG_GLOBAL_IRQ_MASK;
  pwdata_i = 32'h1;
  pstrb_i = 4'hF;
  @(negedge clk_i);
  if (!s_axis_tready_o) $fatal(1, "pf_tb: beat in the first cycle out of reset not taken");
  @(posedge clk_i);
  #2;
  penable_i = 1'b1;
  @(negedge clk_i);
  if (!pready_o || pslverr_o) $fatal(1, "pf_tb: APB write in the first cycle out of reset not taken");
  @(posedge clk_i);
  #2;
  psel_i = 1'b0;
  penable_i = 1'b0;
  expect_read(REG_GLOBAL_IRQ_MASK, 32'h1);
  apb_read(ctx_addr(0, OFS_CNT_DROP), value);
  if (value[15:0] != 16'd1) $fatal(1, "pf_tb: CNT_DROP %0d after the first beat, expected 1", value[15:0]);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);

  commit(0, random_cfg(4));
  channel_start(0, 16, 300, SOURCE_RANDOM);
  drain_and_account();
endtask

// The context's groups move through the round as another context takes groups ahead of it
task automatic test_mid_traffic(bit by_soft_reset);
  int filler[3] = '{0, 3, 6};
  foreach (filler[phase]) begin
    cfg_t cfg = random_cfg(2);
    if (phase > 0) start_test();
    if (filler[phase] > 0) commit(1, random_cfg(filler[phase]));
    commit(0, cfg);
    channel_start(0, 8, 700, SOURCE_RANDOM);
    for (int i = 0; i < 5; i++) begin
      wait_cycles(150 + 7 * i + 5 * phase);
      if (by_soft_reset && i == 2) begin
        // The sink holds the context's head presented while the reset lands
        sink_mode[0] = SINK_NEVER;
        wait_cycles(3 * ROUND_SLOTS);
        soft_reset(0);
        sink_mode[0] = SINK_ALWAYS;
      end else if (by_soft_reset) begin
        soft_reset(0);
      end else begin
        cfg.pilot_period = (i % 2 == 0) ? 0 : 64;
        if (i == 3) begin
          ch_slots[0] = 4;  // keep to the contract of the smaller share
          cfg.groups = 1;
        end
        commit(0, cfg);
      end
    end
    drain_and_account(by_soft_reset);
  end
endtask

task automatic test_keep_format();
  cfg_t cfg = cfg_default();
  cfg.groups = 2;
  cfg.pilot_period = 40;
  run_vectors(cfg, 8);
  wait_cycles(1500);
  if (!sb_lock[0]) $fatal(1, "pf_tb: %s not locked before the commit", test_name);
  cfg.llr_scale = 40;
  commit(0, cfg);
  wait_cycles(101);
  cfg.mu_dd = 12;
  cfg.llr_width4 = 1;
  commit(0, cfg);
  drain_and_account();
  if (!sb_lock[0]) $fatal(1, "pf_tb: %s lost lock after a non-restarting commit", test_name);
endtask

task automatic test_llr(bit width4);
  cfg_t cfg = random_cfg(2);
  cfg.llr_width4 = width4;
  cfg.llr_scale = 200;
  commit(0, cfg);
  channel_start(0, 8, 300, SOURCE_RANDOM);
  drain_and_account();
  cfg.llr_scale = 3;
  commit(0, cfg);
  channel_start(0, 8, 100, SOURCE_RANDOM);
  drain_and_account();
endtask

// ISOLATION
task automatic isolation_pass(int stalled);
  for (int c = 0; c < 8; c++) commit(c, random_cfg(1));
  if (stalled >= 0) begin
    sink_mode[stalled] = SINK_STALL;
    sink_stall_from[stalled] = cycle + 500;
    sink_stall_to[stalled] = cycle + 20500;
  end
  for (int c = 0; c < 8; c++) channel_start(c, 4, 2700, SOURCE_RANDOM, 1);
  drain_and_account(stalled >= 0);
endtask

// The stalled context is a variable, so builds with fewer contexts still elaborate
task automatic test_isolation();
  int stalled = 3;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  record_pass = 1'b1;
  isolation_pass(-1);
  record_pass = 1'b0;
  start_test();
  compare_pass = 1'b1;
  isolation_pass(stalled);
  if (sb_missing[stalled] == 0) $fatal(1, "pf_tb: the stalled context dropped nothing");
  for (int c = 0; c < 8; c++)
    if (c != stalled && sb_per_ctx[c] == 0) $fatal(1, "pf_tb: context %0d sent nothing", c);
endtask

// ERROR PATHS
task automatic test_bad_tdest();
  logic [31:0] value;
  commit(0, random_cfg(2));
  channel_start(0, 8, 200, SOURCE_RANDOM);
  wait_cycles(100);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h1);
  apb_write(ctx_addr(1, OFS_IRQ_MASK), 32'h1);
  if ((1 << CTX_W) > CONTEXTS) begin
    for (int d = CONTEXTS; d < (1 << CTX_W); d++) begin
      bad_beat_dest = d;
      bad_beat_request = 1'b1;
      wait_cycles(3);
    end
    expect_read(REG_GLOBAL_STATUS, 32'h1, 32'h1);
    if (!irq_o) $fatal(1, "pf_tb: irq_o low with GLOBAL_STATUS[0] enabled");
    expect_read(REG_IRQ_PENDING, 32'h8000_0000, 32'h8000_0000);
    expect_read(REG_BAD_TDEST_COUNT, 32'((1 << CTX_W) - CONTEXTS), 32'hFFFF);
    apb_write(REG_BAD_TDEST_COUNT, 32'h0);
    expect_read(REG_BAD_TDEST_COUNT, 32'h0, 32'hFFFF);
    apb_write(REG_GLOBAL_STATUS, 32'h1);
    expect_read(REG_GLOBAL_STATUS, 32'h0, 32'h1);
  end else begin
    $display("pf_tb: every TDEST names a context in this build, only the no-group drop is checked");
  end

  // A context without groups drops its beats
  bad_beat_dest = 1;
  bad_beat_request = 1'b1;
  wait_cycles(3);
  expect_read(ctx_addr(1, OFS_STATUS), 32'h1, 32'h1);
  if (!irq_o) $fatal(1, "pf_tb: irq_o low with STATUS[0] of context 1 enabled");
  expect_read(REG_IRQ_PENDING, 32'h2, 32'h2);
  apb_write(ctx_addr(1, OFS_STATUS), 32'h1);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);
  wait_cycles(2);
  if (irq_o) $fatal(1, "pf_tb: irq_o high after the status bits were cleared");
  if (in_bad_tdest != (1 << CTX_W) - CONTEXTS) $fatal(1, "pf_tb: bad beats not sent");
  drain_and_account();
endtask

task automatic test_apb_unmapped();
  logic [31:0] value;
  logic [11:0] unmapped[$] = '{12'h02C, 12'h030, 12'h0FC, 12'h04C + CTX_BASE, 12'h07C + CTX_BASE};
  if (CONTEXTS < 16) unmapped.push_back(ctx_addr(CONTEXTS, OFS_CFG0));
  unmapped.push_back(12'hFFC);

  // RESET VALUES
  // The formats field is checked by format_registers
  expect_read(REG_BUILD1, 32'h0004_3844, 32'h000F_FFFF);
  for (int c = 0; c < CONTEXTS; c++)
    for (int i = 0; i < 4; i++) begin
      expect_read(ctx_addr(c, OFS_CFG0 + 12'(4 * i)), cfg_reset(i));
      expect_read(ctx_addr(c, OFS_ACT_CFG0 + 12'(4 * i)), cfg_reset(i));
    end

  // UNMAPPED ACCESSES
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_read(unmapped[i], value, 1'b1);
    if (value != 0) $fatal(1, "pf_tb: unmapped read 0x%03h returned 0x%08h", unmapped[i], value);
  end
  for (int c = 0; c < CONTEXTS; c++) expect_read(ctx_addr(c, OFS_CFG0), cfg_reset(0));
  expect_read(REG_GLOBAL_IRQ_MASK, 32'h0);

  // STROBES, RESERVED BITS, READ-ONLY REGISTERS
  apb_write(ctx_addr(0, OFS_CFG0 + 12'hC), 32'hFFFF_FF0B, 4'h1);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'hC), 32'h0000_000B);
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h8), 32'hFFFF_FFFF, 4'h2);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h8), 32'h0080_FF80);
  apb_write(ctx_addr(0, OFS_CFG0), 32'hFFFF_FFFF);
  expect_read(ctx_addr(0, OFS_CFG0), 32'hFF11_FFF3);
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h4), 32'hFFFF_FFFF);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1FFF_FDF7);
  apb_write(REG_ID, 32'h0);
  expect_read(REG_ID, ID_VALUE);
  apb_write(ctx_addr(0, OFS_ACT_CFG0), 32'h0);
  expect_read(ctx_addr(0, OFS_ACT_CFG0), cfg_reset(0));

  // ILLEGAL COMMIT
  begin
    cfg_t cfg = cfg_default();
    cfg.groups = 2;
    cfg.upd_log2 = 7;
    commit(0, cfg, 1'b1);
    cfg.upd_log2 = 1;  // 2 * PENDING < 12 * groups
    commit(0, cfg, 1'b1);
    cfg.upd_log2 = 2;
    cfg.pilot_period = 20;
    commit(0, cfg, 1'b1);
    cfg.pilot_period = 40;
    commit(0, cfg);
  end
endtask

// CHANNEL ANALYSIS OF THE OWN SOURCE
// Context 0's random source records its symbols and pilots, so analyze_beat can check it as it
// checks a vector file.
task automatic truth_start();
  bits_x.delete();
  bits_y.delete();
  bits_pilot.delete();
  sym_errors.delete();
  ch_truth = 1'b1;
  analyze = 1'b1;
  file_seq0 = in_seq[0];
  lock_symbol = -1;
  relock_symbol = -1;
  locked_beats = 0;
  bits_checked = 0;
  misaligned = 0;
endtask

// Every context's random source records its symbols, and count_bits checks each context's own
// bits from its first locked beat on.
task automatic truth_all_start();
  for (int c = 0; c < CONTEXTS; c++) begin
    src_x[c].delete();
    src_y[c].delete();
    src_pilot[c].delete();
    src_seq0[c] = in_seq[c];
    ctx_bits[c] = 0;
    ctx_errors[c] = 0;
    ctx_misaligned[c] = 0;
  end
  truth_all = 1'b1;
endtask

task automatic wait_lock(int ctx, bit locked, int limit);
  int waited = 0;
  while (sb_lock[ctx] != locked) begin
    wait_cycles(16);
    waited += 16;
    if (waited > limit)
      $fatal(1, "pf_tb: %s context %0d lock %0d not seen within %0d cycles", test_name, ctx, locked, limit);
  end
endtask

task automatic wait_live(int ctx, int bit_index, bit value, int limit);
  logic [31:0] live;
  int waited = 0;
  do begin
    apb_read(ctx_addr(ctx, OFS_LIVE), live);
    if (live[bit_index] == value) return;
    wait_cycles(16);
    waited += 19;
  end while (waited < limit);
  $fatal(1, "pf_tb: %s context %0d LIVE[%0d] not %0d within %0d cycles", test_name, ctx, bit_index,
         value, limit);
endtask

task automatic expect_counter(int ctx, logic [11:0] offset, string name, int expected);
  logic [31:0] value;
  apb_read(ctx_addr(ctx, offset), value);
  if (int'(value[15:0]) != expected)
    $fatal(1, "pf_tb: %s context %0d %s %0d, expected %0d", test_name, ctx, name, value[15:0], expected);
endtask

function automatic int group_owner(logic [31:0] owners, int group);
  return int'(owners[4*group+:4]);
endfunction

// POLARIZATION SWAP
task automatic test_pol_swap();
  logic [31:0] live;
  bit live_checked = 1'b0;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = 40;
  run_vectors(cfg, 32);
  while (!channels_idle()) begin
    wait_cycles(32);
    if (sb_lock[0] && !live_checked) begin
      apb_read(ctx_addr(0, OFS_LIVE), live);
      if (live[2:1] != 2'b11) $fatal(1, "pf_tb: %s LIVE[2:1] %b once locked, expected 11", test_name, live[2:1]);
      live_checked = 1'b1;
    end
  end
  drain_and_account();
  report_lock(40);
  if (!live_checked) $fatal(1, "pf_tb: %s LIVE not read while locked", test_name);
  if (pf_model_probe(0, 1) != 1) $fatal(1, "pf_tb: %s model found no swap", test_name);
  if (locked_beats == 0) $fatal(1, "pf_tb: %s checked no locked beat", test_name);
  if (errors_between(0, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after lock", test_name, errors_between(0, 1 << 30));
endtask

// RELOCK
// The pilots move to a new period and phase after a restarting commit, and later to another phase
// behind a stretch of noise that breaks the lock.
task automatic test_relock();
  logic [31:0] value;
  int budget = 40000;
  cfg_t cfg = random_cfg(1);
  cfg.pilot_period = 40;
  cfg.foe_en = 0;
  commit(0, cfg);
  truth_start();
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  ch_pilot_offset[0] = 13;
  wait_lock(0, 1'b1, budget);
  $display("pf_tb: %s locked on period 40 after %0d symbols", test_name, sb_lock_symbols[0]);
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);

  // NEW PERIOD AND PHASE
  cfg.pilot_period = 48;
  commit(0, cfg);
  ch_pilot[0] = 48;
  ch_pilot_offset[0] = ch_symbol[0] + 29;
  wait_cycles(200);
  if (sb_lock[0]) $fatal(1, "pf_tb: %s still locked after the restarting commit", test_name);
  wait_lock(0, 1'b1, budget);
  $display("pf_tb: %s relocked on period 48 after %0d symbols", test_name, sb_lock_symbols[0]);
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes after the relock", test_name);
  wait_cycles(800);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after the relock", test_name, errors_between(relock_symbol, 1 << 30));

  // LOSS AND A NEW HUNT
  ch_source[0] = SOURCE_FULL_SCALE;
  wait_lock(0, 1'b0, budget);
  wait_cycles(400);
  ch_source[0] = SOURCE_RANDOM;
  ch_pilot_offset[0] = ch_symbol[0] + 7;
  misaligned = 0;
  wait_lock(0, 1'b1, budget);
  $display("pf_tb: %s relocked after the loss at symbol %0d", test_name, relock_symbol);
  wait_cycles(800);
  ch_left[0] = 0;
  drain_and_account();
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes after the new hunt", test_name);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after the new hunt", test_name, errors_between(relock_symbol, 1 << 30));
  if (sb_lock_lost[0] == 0) $fatal(1, "pf_tb: %s lost no lock", test_name);
  apb_read(ctx_addr(0, OFS_CNT_LOSS), value);
  if (int'(value[15:0]) != sb_lock_lost[0])
    $fatal(1, "pf_tb: %s CNT_LOSS %0d, %0d losses seen at egress", test_name, value[15:0], sb_lock_lost[0]);
  expect_read(ctx_addr(0, OFS_STATUS), 32'h30, 32'h30);
endtask

task automatic test_reacquire();
  longint first;
  cfg_t cfg = random_cfg(1);
  cfg.pilot_period = 40;
  commit(0, cfg);
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  wait_lock(0, 1'b1, 20000);
  first = sb_lock_symbols[0];
  cfg.groups = 2;
  commit(0, cfg);
  wait_cycles(200);
  if (sb_lock[0]) $fatal(1, "pf_tb: %s still locked after the restarting commit", test_name);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  ch_left[0] = 0;
  drain_and_account();
  $display("pf_tb: %s first lock after %0d symbols, relock after %0d symbols", test_name, first,
           sb_lock_symbols[0]);
  if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
    $fatal(1, "pf_tb: %s relock took more than %0d symbols", test_name, REACQUIRE_SYMBOLS);
endtask

// DRAIN
// Context 0 drains with blocks queued behind a stalled sink, and its group stays reserved until
// they have left.
task automatic test_drain_disabled();
  logic [31:0] value;
  cfg_t cfg;
  int delivered;
  int overflow;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 0; c < 8; c++) commit(c, random_cfg(1));
  for (int c = 0; c < 8; c++) channel_start(c, 4, 400, SOURCE_RANDOM, 1);
  wait_cycles(400);

  // FILL THE QUEUE
  sink_mode[0] = SINK_NEVER;
  ch_left[0] = 2;
  wait_cycles(200);
  delivered = sb_per_ctx[0];

  // DRAIN AND REJECT
  cfg = active_cfg[0];
  cfg.groups = 0;
  commit(0, cfg);
  apb_read(ctx_addr(0, OFS_LIVE), value);
  if (!value[0]) $fatal(1, "pf_tb: %s context 0 not draining with its queue full", test_name);
  apb_read(REG_GROUP_STATE, value);
  if (!value[8]) $fatal(1, "pf_tb: %s group 0 not reserved while draining (GROUP_STATE 0x%08h)", test_name, value);
  cfg = active_cfg[1];
  cfg.groups = 2;
  commit(1, cfg, 1'b1);
  apb_read(ctx_addr(0, OFS_LIVE), value);
  if (!value[0]) $fatal(1, "pf_tb: %s context 0 stopped draining before its sink was ready", test_name);
  if (sb_per_ctx[0] != delivered) $fatal(1, "pf_tb: %s context 0 delivered with its sink stalled", test_name);

  // RELEASE
  sink_mode[0] = SINK_ALWAYS;
  wait_live(0, 0, 1'b0, 2000);
  apb_read(ctx_addr(0, OFS_CNT_OVERFLOW), value);
  overflow = int'(value[15:0]);
  if (sb_per_ctx[0] + overflow != in_seq[0])
    $fatal(1, "pf_tb: %s drain ended with %0d of %0d blocks delivered and %0d dropped at egress", test_name,
           sb_per_ctx[0], in_seq[0], overflow);
  if (sb_per_ctx[0] == delivered) $fatal(1, "pf_tb: %s context 0 held no block", test_name);
  wait_cycles(ROUND_SLOTS);
  apb_read(REG_GROUP_STATE, value);
  if (value[0] || value[8]) $fatal(1, "pf_tb: %s group 0 not released (GROUP_STATE 0x%08h)", test_name, value);
  commit(1, cfg);
  apb_read(REG_GROUP_OWNER, value);
  if (group_owner(value, 0) != 1 || group_owner(value, 1) != 1)
    $fatal(1, "pf_tb: %s context 1 does not own groups 0 and 1 (GROUP_OWNER 0x%08h)", test_name, value);

  drain_and_account(1'b1);
  $display("pf_tb: %s context 0 delivered %0d queued blocks after its commit and dropped %0d", test_name,
           sb_per_ctx[0] - delivered, overflow);
  for (int c = 1; c < 8; c++) begin
    if (sb_missing[c] != 0) mismatch(c, in_seq[c], "missing beats", 0, 0, sb_missing[c]);
    expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  end
endtask

// SHARES
task automatic test_share_4_28();
  logic [31:0] value;
  commit(0, random_cfg(1));
  commit(1, random_cfg(7));
  sink_mode[0] = SINK_TOGGLE;
  sink_period[0] = 1;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  channel_start(1, 28, 1 << 20, SOURCE_RANDOM);
  for (int period = 1; period <= 8; period++) begin
    sink_period[0] = period;
    wait_cycles(640);
  end
  ch_left[0] = 0;
  ch_left[1] = 0;
  drain_and_account(1'b1);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);

  // Context 0's ready bit falls in the cycle after its beat was chosen
  if (held_after_fall[0] == 0) $fatal(1, "pf_tb: %s no beat met a ready bit that fell after its selection", test_name);
  if (held_again[0] == 0) $fatal(1, "pf_tb: %s no held beat was presented again", test_name);
  $display("pf_tb: %s checked %0d and %0d beats, context 0 dropped %0d at egress and held %0d after its ready fell",
           test_name, sb_per_ctx[0], sb_per_ctx[1], sb_missing[0], held_after_fall[0]);
endtask

// Context 0 sends its beats in back-to-back pairs, the largest burst the arrival contract allows.
// The pass repeats with the pairs at other offsets from the calendar.
task automatic test_share_change(int phase);
  int donor = 7;
  cfg_t cfg;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 0; c < 8; c++) commit(c, random_cfg(1));
  for (int c = 0; c < 8; c++) channel_start(c, 4, 1 << 20, SOURCE_RANDOM, 1);
  ch_pairs[0] = 1'b1;
  ch_credit[0] = 4 * phase;  // pairs start phase cycles later
  wait_cycles(400);

  // CONTEXT 7 GIVES UP ITS GROUP
  ch_left[donor] = 0;
  wait_cycles(100);
  cfg = active_cfg[donor];
  cfg.groups = 0;
  commit(donor, cfg);
  wait_live(donor, 0, 1'b0, 1000);
  wait_cycles(ROUND_SLOTS);

  // GROW
  cfg = active_cfg[0];
  cfg.groups = 2;
  commit(0, cfg);
  ch_slots[0] = 8;
  expect_read(REG_GROUP_OWNER, 32'h0000_0000, 32'hF000_0000);
  expect_read(REG_GROUP_STATE, 32'h0000_00FF, 32'h0000_FFFF);
  wait_cycles(1000);

  // SHRINK
  // The rate falls a round before the request, so the beats already sent keep to the smaller share.
  ch_slots[0] = 4;
  wait_cycles(2 * ROUND_SLOTS);
  cfg.groups = 1;
  commit(0, cfg);
  expect_read(REG_GROUP_STATE, 32'h0000_007F, 32'h0000_FFFF);
  expect_read(REG_GROUP_OWNER, 32'h0000_0000, 32'h0000_000F);
  wait_cycles(600);

  for (int c = 0; c < 7; c++) ch_left[c] = 0;
  drain_and_account();
  for (int c = 0; c < 8; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
endtask

task automatic test_share_change_isolation();
  int phases[4] = '{0, 3, 5, 7};
  foreach (phases[i]) begin
    if (i > 0) start_test();
    test_share_change(phases[i]);
  end
endtask

// FIRST CYCLE AFTER RESET
// The reset is released at several offsets from the clock edge, once after a pulse that sees no
// edge, and the APB access has either its setup or its access phase in the first cycle with
// TREADY high. Drives change 2 time units after the edge, after the channel thread clears TVALID.
longint release_cycles = -1;

task automatic next_edge();
  @(posedge clk_i);
  #2;
endtask

task automatic first_cycle_pass(int variant);
  logic [31:0] value;
  int release_offset[4] = '{5, 1, 8, 5};  // after the edge, or after the pulse start for variant 2
  bit traffic = variant != 1;
  bit read_id = variant == 2;
  int waited = 0;
  longint released;

  if (traffic) begin
    commit(0, random_cfg(2));
    channel_start(0, 8, 1 << 20, SOURCE_RANDOM);
    wait_cycles(300 + 3 * variant);
  end

  // RESET
  @(posedge clk_i);
  #1;
  rst_ni = 1'b0;
  history_reset();
  scoreboard_reset();
  if (variant != 2) begin
    wait_cycles(6);
    @(posedge clk_i);
  end
  repeat (release_offset[variant]) #1;
  rst_ni = 1'b1;
  released = cycle;

  if (variant == 3) begin
    // ACCESS PHASE IN THE FIRST CYCLE
    // The setup phase goes out in the last cycle of the synchronizer, measured by variant 0.
    if (release_cycles < 1) $fatal(1, "pf_tb: %s synchronizer depth not measured", test_name);
    while (cycle - released < release_cycles - 1) next_edge();
    if (s_axis_tready_o) $fatal(1, "pf_tb: %s reset released earlier than on the measured pass", test_name);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b1;
    paddr_i = REG_GLOBAL_IRQ_MASK;
    pwdata_i = 32'h1;
    pstrb_i = 4'hF;
    next_edge();
    if (!s_axis_tready_o) $fatal(1, "pf_tb: %s reset released later than on the measured pass", test_name);
    penable_i = 1'b1;
  end else begin
    // SETUP PHASE IN THE FIRST CYCLE
    while (!s_axis_tready_o) begin
      next_edge();
      if (++waited > 64) $fatal(1, "pf_tb: %s TREADY low 64 cycles after reset", test_name);
    end
    if (variant == 0) release_cycles = cycle - released;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = !read_id;
    paddr_i = read_id ? REG_ID : REG_GLOBAL_IRQ_MASK;
    pwdata_i = 32'h1;
    pstrb_i = 4'hF;
  end
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = '0;
  s_axis_tdata_i = '0;
  if (variant != 3) begin
    next_edge();
    penable_i = 1'b1;
  end
  @(negedge clk_i);
  if (!pready_o || pslverr_o)
    $fatal(1, "pf_tb: %s variant %0d APB access not taken (PREADY %0d, PSLVERR %0d)", test_name, variant,
           pready_o, pslverr_o);
  if (read_id && prdata_o != ID_VALUE)
    $fatal(1, "pf_tb: %s ID read 0x%08h right after reset", test_name, prdata_o);
  next_edge();
  psel_i = 1'b0;
  penable_i = 1'b0;
  pwrite_i = 1'b0;

  // The beat went to a context without groups, so it shows as one drop
  apb_read(ctx_addr(0, OFS_CNT_DROP), value);
  if (value[15:0] != 16'd1)
    $fatal(1, "pf_tb: %s variant %0d CNT_DROP %0d after the first beat, expected 1", test_name, variant,
           value[15:0]);
  if (!read_id) begin
    apb_read(REG_GLOBAL_IRQ_MASK, value);
    if (value != 32'h1)
      $fatal(1, "pf_tb: %s variant %0d GLOBAL_IRQ_MASK 0x%08h after the write right after reset, expected 1",
             test_name, variant, value);
    apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);
  end
  $display("pf_tb: %s variant %0d passed, TREADY %0d cycles after the release", test_name, variant,
           release_cycles);

  commit(0, random_cfg(2));
  channel_start(0, 8, 100, SOURCE_RANDOM);
  drain_and_account();
endtask

task automatic test_first_cycle();
  for (int variant = 0; variant < 4; variant++) first_cycle_pass(variant);
endtask

// STICKY STATUS
// A rejected commit sets STATUS[3]. Writes to the context's other registers,
// with every data bit set, must leave it set, and only a write of one to it
// clears it.
task automatic test_status_sticky();
  cfg_t cfg = cfg_default();
  cfg.groups = 1;
  cfg.pilot_period = 30;
  commit(0, cfg, 1'b1);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(0, OFS_CFG0 + 12'(4 * i)), 32'hFFFF_FFFF);
  apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h0);
  expect_read(ctx_addr(0, OFS_STATUS), 32'h8, 32'h8);
  apb_write(ctx_addr(0, OFS_STATUS), 32'h8);
  expect_read(ctx_addr(0, OFS_STATUS), 32'h0, 32'h8);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(0, OFS_CFG0 + 12'(4 * i)), cfg_reset(i));
endtask

// CMA SATURATION
// A large radius drives the CMA error into saturation on both sides.
task automatic test_cma_saturation();
  cfg_t cfg = random_cfg(1);
  cfg.cma_radius = 16'hFFFF;
  commit(0, cfg);
  channel_start(0, 4, 600, SOURCE_RANDOM);
  drain_and_account();
endtask

// FORMATS ON SHARES
// Every format runs on 4, 16 and 32 slots, with pilots off, at period 40 and at period 256, and
// with both code widths. The runs are packed into passes that fill the calendar, and context 0
// of each pass is also checked against its sent bits.
typedef struct {
  int format;
  int groups;
  int period;
  int width4;
} format_run_t;

// Bit errors fail the test after the last pass, so that every setting is run
int format_bit_failures = 0;

task automatic format_pass(format_run_t runs[$], int blocks);
  for (int c = 0; c < runs.size(); c++) begin
    cfg_t cfg = cfg_format(runs[c].format, runs[c].groups, runs[c].period);
    cfg.llr_width4 = runs[c].width4;
    cfg.cma_periods = 2;
    cfg.rde = (runs[c].format + runs[c].groups) % 2;
    commit(c, cfg);
  end
  truth_start();
  truth_all_start();
  for (int c = 0; c < runs.size(); c++) channel_start(c, 4 * runs[c].groups, blocks, SOURCE_RANDOM, c + 1);
  drain_and_account();

  // LOCK AND BITS
  for (int c = 0; c < runs.size(); c++) begin
    string name = $sformatf("%s on %0d slots, period %0d, %0d-bit codes", format_name(runs[c].format),
                            4 * runs[c].groups, runs[c].period, runs[c].width4 ? 4 : 5);
    if (runs[c].period == 0) begin
      if (sb_lock_symbols[c] >= 0) $fatal(1, "pf_tb: %s context %0d (%s) locked with pilots off", test_name, c, name);
      $display("pf_tb: %s context %0d %s, %0d beats", test_name, c, name, sb_per_ctx[c]);
      continue;
    end
    if (sb_lock_symbols[c] < 0) $fatal(1, "pf_tb: %s context %0d (%s) never locked", test_name, c, name);
    if (sb_lock_lost[c] != 0) $fatal(1, "pf_tb: %s context %0d (%s) lost lock", test_name, c, name);
    $display("pf_tb: %s context %0d %s, lock after %0d symbols, %0d beats, %0d bit errors in %0d bits",
             test_name, c, name, sb_lock_symbols[c], sb_per_ctx[c], ctx_errors[c], ctx_bits[c]);
    if (ctx_misaligned[c] != 0)
      $fatal(1, "pf_tb: %s context %0d (%s) removed the wrong lanes in %0d beats", test_name, c, name,
             ctx_misaligned[c]);
    if (ctx_bits[c] == 0) $fatal(1, "pf_tb: %s context %0d (%s) checked no bit", test_name, c, name);
    if (ctx_errors[c] != 0) begin
      $display("pf_tb: %s ERROR context %0d (%s) has %0d bit errors in %0d bits after lock", test_name, c,
               name, ctx_errors[c], ctx_bits[c]);
      format_bit_failures++;
    end
  end
  if (runs[0].period != 0) begin
    if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
    if (bits_checked == 0) $fatal(1, "pf_tb: %s checked no bit on context 0", test_name);
    if (errors_between(0, 1 << 30) != 0) begin
      $display("pf_tb: %s ERROR context 0 has %0d bit errors in %0d bits after lock", test_name,
               errors_between(0, 1 << 30), bits_checked);
      format_bit_failures++;
    end
  end
endtask

task automatic test_formats_shares();
  int shares[3] = '{4, 1, 8};  // groups
  int periods[3] = '{0, 40, 256};
  format_run_t pending[$];
  format_run_t pass_runs[$];
  int passes = 0;
  int blocks = 16 * 256 / int'(P);  // sixteen frames of the longest period
  foreach (shares[s])
    foreach (FORMAT_ORDER[f])
      foreach (periods[i])
        for (int width4 = 0; width4 < 2; width4++)
          pending.push_back('{FORMAT_ORDER[f], shares[s], periods[i], width4});

  // PASSES
  while (pending.size() > 0) begin
    int used = 0;
    pass_runs.delete();
    for (int i = 0; i < pending.size(); i++) begin
      if (pass_runs.size() < CONTEXTS && used + pending[i].groups <= 8) begin
        used += pending[i].groups;
        pass_runs.push_back(pending[i]);
        pending.delete(i);
        i--;
      end
    end
    if (passes > 0) start_test();
    format_pass(pass_runs, blocks);
    passes++;
  end
  $display("pf_tb: %s ran 72 settings in %0d passes", test_name, passes);
  if (format_bit_failures != 0)
    $fatal(1, "pf_tb: %s found bit errors after lock %0d times", test_name, format_bit_failures);
endtask

// SLIPS IN EVERY FORMAT
// One vector file per format, each with a step on a data symbol and one on a pilot. Every format
// is checked on its own and the failures are listed at the end, so one format cannot hide another.
localparam int SUB_BLOCK = 8;  // symbols per phase search sub-block

// First symbol whose output can depend on a step at symbol m: the FFE reaches LAG symbols back,
// to lane m, and the phase search turns that lane's whole sub-block.
function automatic longint step_reach(longint m);
  return (m / SUB_BLOCK) * SUB_BLOCK - int'(LAG);
endfunction

function automatic string slips_format_check(int format, int period, int slips[$], longint slip_at[$],
                                             int counted, int expected);
  int placed = 0;
  if (lock_symbol < 0) return "never locked";
  if (lock_symbol > REACQUIRE_SYMBOLS) return $sformatf("locked after %0d symbols", lock_symbol);
  if (misaligned != 0) return $sformatf("removed the wrong lanes in %0d locked beats", misaligned);
  if (sb_lock_lost[0] != 0) return "lost lock";
  if (errors_between(lock_symbol, step_reach(slips[0])) != 0)
    return $sformatf("%0d bit errors between lock and the first step", errors_between(lock_symbol, step_reach(slips[0])));
  if (counted != expected) return $sformatf("CNT_SLIP %0d, model %0d", counted, expected);
  for (int i = 0; i < slips.size(); i++) begin
    longint from = slips[i] + 2 * period + 2;
    longint to = (i + 1 < slips.size()) ? step_reach(slips[i+1]) : bits_x.size();
    int events = 0;
    foreach (slip_at[e]) if (slip_at[e] >= step_reach(slips[i]) && slip_at[e] < from + P) events++;
    placed += events;
    if (errors_between(from, to) != 0)
      return $sformatf("step at symbol %0d not corrected within two pilot periods", slips[i]);
    // A quarter step is always a slip of a quarter-turn format. A half-turn format's search turns
    // with it or against it, and only a half turn left after the search's two sub-blocks is a slip.
    if (events == 0 && (format == FORMAT_QPSK || format == FORMAT_16QAM))
      return $sformatf("step at symbol %0d raised no slip event", slips[i]);
    if (events == 0 && errors_between(step_reach(slips[i]) + 2 * SUB_BLOCK, from) != 0)
      return $sformatf("step at symbol %0d left a half turn without a slip event", slips[i]);
  end
  if (placed != slip_at.size()) return $sformatf("%0d slip events away from the steps", slip_at.size() - placed);
  return "";
endfunction

task automatic test_slips_formats();
  string base = vectors;
  string failed[$];
  int period = 40;
  int slips[$] = '{3001, 6000};
  foreach (FORMAT_ORDER[f]) begin
    logic [31:0] value;
    string verdict;
    longint slip_at[$];  // end of the block whose beat raised each slip event, as a symbol
    int format = FORMAT_ORDER[f];
    cfg_t cfg = cfg_format(format, 8, period);
    if (f > 0) start_test();
    truth_start();
    ch_truth = 1'b0;
    vectors = {base, "/", format_name(format), "/channel"};
    run_vectors(cfg, 32);
    while (!channels_idle() || !all_seen()) begin
      wait_cycles(1);
      if (sb_started[0] && pf_model_probe(0, 3) > slip_at.size())
        slip_at.push_back(longint'(seq_ahead(file_seq0, sb_last_seq[0]) + 1) * int'(P) - int'(LAG));
    end
    drain_and_account();
    $display("pf_tb: %s %s lock after %0d symbols, %0d losses, slip events at %p", test_name, format_name(format),
             lock_symbol, sb_lock_lost[0], slip_at);
    if (lock_symbol >= 0)
      $display("pf_tb: %s %s %0d bit errors between lock and the first step's reach", test_name,
               format_name(format), errors_between(lock_symbol, step_reach(slips[0])));
    for (int i = 0; i < slips.size(); i++) begin
      longint from = slips[i] + 2 * period + 2;
      longint to = (i + 1 < slips.size()) ? step_reach(slips[i+1]) : bits_x.size();
      $display("pf_tb: %s %s step at symbol %0d: %0d bit errors from symbol %0d to %0d, %0d after", test_name,
               format_name(format), slips[i], errors_between(step_reach(slips[i]), from), step_reach(slips[i]),
               from, errors_between(from, to));
      u_cover.slip(format, int'(bits_pilot[slips[i]]));
    end
    apb_read(ctx_addr(0, OFS_CNT_SLIP), value);
    $display("pf_tb: %s %s CNT_SLIP %0d, model %0d, %0d steps sent", test_name, format_name(format),
             value[15:0], pf_model_probe(0, 3), slips.size());
    verdict = slips_format_check(format, period, slips, slip_at, int'(value[15:0]), pf_model_probe(0, 3));
    if (verdict != "") begin
      $display("pf_tb: %s %s FAILED: %s", test_name, format_name(format), verdict);
      failed.push_back(format_name(format));
    end
  end
  vectors = base;
  if (failed.size() != 0) $fatal(1, "pf_tb: %s failed in %p", test_name, failed);
endtask

// ELLIPTICAL DP-BPSK
// The two BPSK streams arrive as x = (a + jb)/sqrt(2) and y = (ja + b)/sqrt(2). Both outputs
// have a constant modulus from the start, so only the decision-directed loop can separate them.
task automatic test_bpsk_elliptical();
  cfg_t cfg = cfg_format(FORMAT_BPSK, 8, 40);
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(40);
  if (sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s lost lock %0d times", test_name, sb_lock_lost[0]);
  $display("pf_tb: %s %0d bit errors in %0d bits after lock", test_name, errors_between(0, 1 << 30),
           bits_checked);
  if (bits_checked == 0) $fatal(1, "pf_tb: %s checked no bit", test_name);
  if (errors_between(0, 1 << 30) != 0) $fatal(1, "pf_tb: %s streams not separated", test_name);
endtask

// FORMAT RECONFIGURATION
// Context 0 goes through four formats by restarting commits while seven contexts of mixed formats
// run beside it, bit-identical to a recorded pass in which context 0 keeps its format. The frame
// position printed is that of the restart block's first symbol.
// The seven others get a fixed number of blocks, more than the reconfiguring pass lasts, so the
// recorded pass holds every beat that the second pass compares.
task automatic format_reconfig_start(int period, int others_blocks);
  for (int c = 1; c < 8; c++) begin
    cfg_t cfg = cfg_format(c % 4, 1, (c % 3 == 0) ? 0 : (c % 3 == 1 ? 40 : 256));
    cfg.rde = c / 4;
    commit(c, cfg);
  end
  commit(0, cfg_format(FORMAT_ORDER[0], 1, period));
  truth_start();
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  for (int c = 1; c < 8; c++) channel_start(c, 4, others_blocks, SOURCE_RANDOM, c + 1);
endtask

task automatic test_format_reconfig();
  int formats[4] = FORMAT_ORDER;
  // Odd, so a restart at a block boundary meets a frame start only once in 255 blocks
  int period = 255;
  int others_blocks = 2048;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);

  // RECORDED PASS WITHOUT RECONFIGURATION
  record_pass = 1'b1;
  format_reconfig_start(period, others_blocks);
  while (ch_left[1] > 0) wait_cycles(16);
  ch_left[0] = 0;
  drain_and_account();
  record_pass = 1'b0;
  start_test();

  // RECONFIGURING PASS
  compare_pass = 1'b1;
  compare_skip = 0;
  format_reconfig_start(period, others_blocks);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  $display("pf_tb: %s %s first lock after %0d symbols", test_name, format_name(formats[0]), sb_lock_symbols[0]);

  for (int i = 1; i < 4; i++) begin
    longint commit_symbol;
    longint restart_symbol;
    wait_cycles(400);
    if (errors_between(relock_symbol, 1 << 30) != 0)
      $fatal(1, "pf_tb: %s %s has %0d bit errors after lock at symbol %0d, at symbols%s", test_name,
             format_name(formats[i-1]), errors_between(relock_symbol, 1 << 30), relock_symbol,
             error_symbols(relock_symbol, 1 << 30));

    // Aim the request at the middle of a frame. The context's channel pauses until its beats have
    // left, so the new format starts exactly at the restart block. Old-format symbols in the first
    // blocks of a DP-BPSK generation drive its CMA into a mixture of the two streams that the
    // decision-directed loop takes thousands of symbols to undo.
    while ((ch_symbol[0] % period) < period / 4 || (ch_symbol[0] % period) >= period / 2) wait_cycles(1);
    commit_symbol = ch_symbol[0];
    ch_left[0] = 0;
    while (sb_next[0] != in_seq[0]) wait_cycles(1);
    commit(0, cfg_format(formats[i], 1, period));
    ch_format[0] = formats[i];
    ch_left[0] = 1 << 20;
    wait_cycles(200);
    if (sb_lock[0]) $fatal(1, "pf_tb: %s still locked after the commit to %s", test_name, format_name(formats[i]));
    wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
    restart_symbol = longint'(seq_ahead(file_seq0, sb_restart_seq[0])) * P;
    $display("pf_tb: %s %s to %s: request at frame position %0d, restart at position %0d, relock after %0d symbols",
             test_name, format_name(formats[i-1]), format_name(formats[i]), commit_symbol % period,
             restart_symbol % period, sb_lock_symbols[0]);
    if (restart_symbol % period < 2)
      $fatal(1, "pf_tb: %s commit to %s landed on a frame start", test_name, format_name(formats[i]));
    if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
      $fatal(1, "pf_tb: %s relock on %s took more than %0d symbols", test_name, format_name(formats[i]),
             REACQUIRE_SYMBOLS);
  end
  wait_cycles(400);
  for (int c = 1; c < 8; c++)
    if (ch_left[c] == 0) $fatal(1, "pf_tb: %s context %0d ran out of blocks before the end", test_name, c);
  for (int c = 0; c < 8; c++) ch_left[c] = 0;
  drain_and_account();
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s %s has %0d bit errors after lock at symbol %0d, at symbols%s", test_name,
           format_name(formats[3]), errors_between(relock_symbol, 1 << 30), relock_symbol,
           error_symbols(relock_symbol, 1 << 30));
  for (int c = 1; c < 8; c++) begin
    if (active_cfg[c].pilot_period != 0 && (sb_lock_symbols[c] < 0 || sb_lock_lost[c] != 0))
      $fatal(1, "pf_tb: %s context %0d did not hold its lock", test_name, c);
    expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  end
endtask

// PILOT PAIR ACROSS THE FRAME WRAP
// A restart puts the first pilot at frame position N-1 and the second at 0. The restart block's
// lane 0 comes out of the FFE as zero, in sectors (0, 0), and polarization Y arrives turned by a
// half turn, so the second pilot is in the same sectors. Position 0 then hits from the first
// frame on and fills its run one lane after the first pilot's run came one hit short. The
// channel stops before each restart, so the restart block is the first block sent after it and
// the pilot positions are exact.
task automatic pilot_wrap_run(int period);
  longint limit = longint'(LOCK_HITS + 1) * period + 2 * P;  // one hunt and one verified frame
  truth_start();
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, period);
  ch_pilot_offset[0] = period - 1 - int'(LAG);
  ch_turn_y[0] = 1'b1;
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  wait_cycles(800);
  ch_left[0] = 0;
  drain_and_account();
  $display("pf_tb: %s period %0d: lock after %0d symbols, pilot position %0d", test_name, period,
           sb_lock_symbols[0], pf_model_probe(0, 4));
  if (pf_model_probe(0, 4) != period - 1)
    $fatal(1, "pf_tb: %s period %0d locked on position %0d, not on the first pilot at %0d", test_name,
           period, pf_model_probe(0, 4), period - 1);
  if (sb_lock_symbols[0] > limit)
    $fatal(1, "pf_tb: %s period %0d took %0d symbols to lock, one hunt takes at most %0d", test_name,
           period, sb_lock_symbols[0], limit);
  if (sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s period %0d lost lock", test_name, period);
  if (misaligned != 0) $fatal(1, "pf_tb: %s period %0d removed the wrong lanes in %0d beats", test_name, period, misaligned);
  if (bits_checked == 0) $fatal(1, "pf_tb: %s period %0d checked no bit", test_name, period);
  if (errors_between(0, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s period %0d has %0d bit errors after lock", test_name, period, errors_between(0, 1 << 30));
endtask

task automatic test_pilot_pair_wrap();
  cfg_t cfg = random_cfg(1);
  cfg.pilot_period = 40;
  commit(0, cfg);
  pilot_wrap_run(40);

  // RESTARTING COMMIT
  cfg.pilot_period = 47;
  commit(0, cfg);
  pilot_wrap_run(47);
endtask

// FREQUENCY AVERAGE COMMIT
// Review case V1: a commit lowers foe_alpha from 9 to 1 on a DP-QPSK context whose average has
// settled. The commit restarts the context, so the mean stays inside the CORDIC's range. A first
// pass without the commit records the seven other contexts, which must come out bit-identical.
task automatic foe_alpha_pass(bit lower);
  int blocks = 1600;
  int settle = 8000;  // two time constants of the average at foe_alpha 9 and 4 slots
  cfg_t cfg = cfg_default();
  cfg.groups = 1;
  cfg.pilot_period = 40;
  cfg.foe_alpha = 9;
  for (int c = 1; c < 8; c++) begin
    cfg_t other = cfg_format(c % 4, 1, (c % 3 == 0) ? 0 : 40 + 24 * c);
    other.rde = c / 4;
    commit(c, other);
  end
  commit(0, cfg);
  truth_start();
  for (int c = 0; c < 8; c++) channel_start(c, 4, blocks, SOURCE_RANDOM, c + 1);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  wait_cycles(settle);
  if (lower) begin
    int restart_before = sb_restart_seq[0];
    longint average = longint'(pf_model_probe(0, 6)) << 8;
    $display("pf_tb: %s average of context 0 at %0d before the commit", test_name, average);
    // Without the restart the mean would be the average shifted by one
    if (average < (longint'(1) << CORDIC_W))
      $fatal(1, "pf_tb: %s average %0d too small to leave the CORDIC's range at foe_alpha 1", test_name, average);
    cfg.foe_alpha = 1;
    commit(0, cfg);
    // The hunt at period 40 can relock within a few hundred cycles, so the restart block is
    // awaited rather than the lock bit's fall
    for (int waited = 0; sb_restart_seq[0] == restart_before; waited += 16) begin
      if (waited > 2000) $fatal(1, "pf_tb: %s saw no restart block after the commit", test_name);
      wait_cycles(16);
    end
    for (int waited = 0; sb_lock_symbols[0] < 0; waited += 16) begin
      if (waited > int'(REACQUIRE_SYMBOLS / P) * 8)
        $fatal(1, "pf_tb: %s did not relock within %0d cycles", test_name, waited);
      wait_cycles(16);
    end
    $display("pf_tb: %s relock after %0d symbols", test_name, sb_lock_symbols[0]);
    if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
      $fatal(1, "pf_tb: %s relock took more than %0d symbols", test_name, REACQUIRE_SYMBOLS);
  end
  drain_and_account();
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after lock", test_name, errors_between(relock_symbol, 1 << 30));
  for (int c = 0; c < 8; c++)
    if (sb_per_ctx[c] != blocks) $fatal(1, "pf_tb: %s context %0d sent %0d of %0d blocks", test_name, c, sb_per_ctx[c], blocks);
endtask

task automatic test_foe_alpha_commit();
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  record_pass = 1'b1;
  foe_alpha_pass(1'b0);
  record_pass = 1'b0;
  start_test();
  compare_pass = 1'b1;
  compare_skip = 0;
  foe_alpha_pass(1'b1);
endtask

// MIXED-FORMAT ISOLATION
// The stalled context and the seven others run four formats. The model comparison shows the seven
// unchanged, so no recorded pass is needed.
task automatic test_isolation_formats();
  int stalled = 3;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 0; c < 8; c++) begin
    cfg_t cfg = cfg_format(c % 4, 1, 64);
    cfg.rde = c / 4;
    commit(c, cfg);
  end
  sink_mode[stalled] = SINK_STALL;
  sink_stall_from[stalled] = cycle + 500;
  sink_stall_to[stalled] = cycle + 20500;
  for (int c = 0; c < 8; c++) channel_start(c, 4, 2700, SOURCE_RANDOM, 1);
  drain_and_account(1'b1);
  if (sb_missing[stalled] == 0) $fatal(1, "pf_tb: %s the stalled context dropped nothing", test_name);
  for (int c = 0; c < 8; c++) begin
    if (c == stalled) continue;
    if (sb_missing[c] != 0) mismatch(c, in_seq[c], "missing beats", 0, 0, sb_missing[c]);
    if (sb_lock_symbols[c] < 0 || sb_lock_lost[c] != 0)
      $fatal(1, "pf_tb: %s context %0d (%s) did not hold its lock", test_name, c, format_name(c % 4));
  end
  $display("pf_tb: %s stalled context dropped %0d blocks, %0d beats checked", test_name, sb_missing[stalled],
           sb_checked);
endtask

// UPDATE DELAY CORNER
// At 32 slots D is 96 blocks and the shortest legal period is 16 blocks, so six updates are always
// pending and each is due at block n + D with the blocks before it still in the pipeline.
task automatic test_update_corner();
  logic [31:0] live;
  for (int pass = 0; pass < 8; pass++) begin
    cfg_t cfg = cfg_format(FORMAT_ORDER[pass % 4], 8, 40);
    cfg.rde = pass / 4;
    cfg.upd_log2 = 4;
    cfg.cma_periods = 2;
    if (pass > 0) start_test();
    commit(0, cfg);
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (int'(live[30:24]) != 96) $fatal(1, "pf_tb: %s LIVE update delay %0d, expected 96", test_name, live[30:24]);
    channel_start(0, 32, 500, SOURCE_RANDOM, pass + 1);
    drain_and_account();
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (!live[3]) $fatal(1, "pf_tb: %s %s rde %0d never left CMA", test_name, format_name(cfg.format), cfg.rde);
    if (sb_lock_symbols[0] < 0 || sb_lock_lost[0] != 0)
      $fatal(1, "pf_tb: %s %s rde %0d did not hold its lock", test_name, format_name(cfg.format), cfg.rde);
    $display("pf_tb: %s %s rde %0d, %0d blocks at D = 96, periods ended %0d", test_name, format_name(cfg.format),
             cfg.rde, sb_per_ctx[0], pf_model_probe(0, 2));
  end
endtask

// SHARE AND FORMAT IN ONE COMMIT, EGRESS STALLED
// Context 0's queue is full and more of its blocks are in flight when one commit changes its share
// and format. Its ingress stops first, so every block issued under the new configuration reaches a
// drained queue and the restart block is delivered.
task automatic test_commit_stalled();
  logic [31:0] value;
  int delivered;
  int overflow;
  cfg_t cfg = cfg_format(FORMAT_QPSK, 1, 40);
  cfg_t other = cfg_format(FORMAT_8QAM, 1, 40);
  commit(1, other);
  commit(0, cfg);
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  wait_lock(0, 1'b1, 8000);

  // STALL
  sink_mode[0] = SINK_NEVER;
  wait_cycles(80);
  delivered = sb_per_ctx[0];
  ch_left[0] = 0;
  wait_cycles(12);
  cfg = cfg_format(FORMAT_16QAM, 2, 40);
  commit(0, cfg);
  if (sb_per_ctx[0] != delivered) $fatal(1, "pf_tb: %s context 0 delivered with its sink stalled", test_name);
  apb_read(REG_GROUP_OWNER, value);
  if (group_owner(value, 0) != 1 || group_owner(value, 1) != 0 || group_owner(value, 2) != 0)
    $fatal(1, "pf_tb: %s groups 1 and 2 not with context 0 (GROUP_OWNER 0x%08h)", test_name, value);
  expect_read(REG_GROUP_STATE, 32'h0000_0007, 32'h0000_FFFF);
  expect_read(ctx_addr(0, OFS_ACT_CFG0), cfg_word(cfg, 0));
  wait_cycles(2 * ROUND_SLOTS);

  // RELEASE
  // The sink and the new traffic start together.
  sink_mode[0] = SINK_ALWAYS;
  channel_start(0, 8, 1 << 20, SOURCE_RANDOM, 3);
  while (sb_gen[0] != gen_now[0]) wait_cycles(16);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  $display("pf_tb: %s relock on %s at 8 slots after %0d symbols", test_name, format_name(cfg.format),
           sb_lock_symbols[0]);
  wait_cycles(400);
  ch_left[0] = 0;
  ch_left[1] = 0;
  drain_and_account(1'b1);
  apb_read(ctx_addr(0, OFS_CNT_OVERFLOW), value);
  overflow = int'(value[15:0]);
  if (overflow == 0) $fatal(1, "pf_tb: %s no block of context 0 met a full queue", test_name);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  if (sb_lock_lost[1] != 0) $fatal(1, "pf_tb: %s context 1 lost lock", test_name);
  $display("pf_tb: %s context 0 dropped %0d blocks at the full queue", test_name, sb_missing[0]);
endtask

// FORMAT REGISTERS
task automatic test_format_registers();
  cfg_t cfg;
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1000_0000, 4'h8);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1040_8C44);
  foreach (FORMAT_ORDER[f]) begin
    cfg = cfg_format(FORMAT_ORDER[f], 1, 40);
    cfg.rde = 1 - f % 2;
    commit(0, cfg);
    for (int i = 0; i < 4; i++) expect_read(ctx_addr(0, OFS_ACT_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
  end
  expect_read(REG_BUILD1, 32'h00F0_0000, 32'h00F0_0000);
endtask

// VECTOR RUN
// One context on a vector file, with its configuration from plusargs. Runs that name it are
// declared with their channel in the test list.
task automatic test_vector_run();
  int format = FORMAT_QPSK;
  int groups = 8;
  int period = 0;
  int value;
  longint errors;
  cfg_t cfg;
  void'($value$plusargs("format=%d", format));
  void'($value$plusargs("groups=%d", groups));
  void'($value$plusargs("period=%d", period));
  cfg = cfg_format(format, groups, period);
  if ($value$plusargs("sym_level=%d", value)) cfg.sym_level = value;
  if ($value$plusargs("cma_radius=%d", value)) cfg.cma_radius = value;
  if ($value$plusargs("rde=%d", value)) cfg.rde = value;
  if ($value$plusargs("llr_scale=%d", value)) cfg.llr_scale = value;
  if ($value$plusargs("llr_width4=%d", value)) cfg.llr_width4 = value;
  if ($value$plusargs("upd_log2=%d", value)) cfg.upd_log2 = value;
  if ($value$plusargs("mu_cma=%d", value)) cfg.mu_cma = value;
  if ($value$plusargs("mu_dd=%d", value)) cfg.mu_dd = value;
  if ($value$plusargs("cma_periods=%d", value)) cfg.cma_periods = value;
  if ($value$plusargs("foe_alpha=%d", value)) cfg.foe_alpha = value;
  if ($value$plusargs("foe_en=%d", value)) cfg.foe_en = value;
  $display("pf_tb: %s %s, %0d slots, period %0d, CFG 0x%08h 0x%08h 0x%08h 0x%08h", run_name,
           format_name(format), 4 * groups, period, cfg_word(cfg, 0), cfg_word(cfg, 1), cfg_word(cfg, 2),
           cfg_word(cfg, 3));
  run_vectors(cfg, 4 * groups);
  while (!channels_idle()) begin
    wait_cycles(64);
    if (period != 0 && sb_lock_lost[0] != 0)
      $fatal(1, "pf_tb: %s lost lock after first lock, near symbol %0d", run_name, longint'(in_seq[0]) * P);
  end
  drain_and_account();
  if (period != 0) begin
    if (sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s lost lock after first lock", run_name);
    if (lock_symbol < 0) $fatal(1, "pf_tb: %s never locked", run_name);
    if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", run_name, misaligned);
  end
  errors = errors_between(0, 1 << 30);
  $display("pf_tb: %s lock at symbol %0d, %0d bit errors in %0d bits after lock", run_name, lock_symbol,
           errors, bits_checked);
endtask

// PROPERTIES ACROSS FORMATS
// Context 0 commits through every ordered pair of formats in mid frame, its
// share moving between 4 and 8 slots so that D changes with each restart,
// beside a DP-8-QAM context. Then each format takes full-scale input and a
// soft reset in traffic. The checkers bound into the engine run throughout.
// A global reset comes after at most six restarts, so that no run reaches the
// ninth generation, which generation_wrap covers.
task automatic props_start(int format);
  commit(1, cfg_format(FORMAT_8QAM, 1, 40));
  commit(0, cfg_format(format, 1, 40));
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  wait_cycles(300);
endtask

task automatic props_stop(bit soft_reset_done);
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(soft_reset_done);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  expect_counter(1, OFS_CNT_DROP, "CNT_DROP", 0);
  if (!soft_reset_done) expect_counter(0, OFS_CNT_RESET_DROP, "CNT_RESET_DROP", 0);
endtask

task automatic test_props_formats_soft_reset();
  int order[17] = '{0, 0, 1, 1, 2, 2, 3, 3, 0, 2, 0, 3, 1, 3, 2, 1, 0};
  int period = 40;
  int lost = 0;
  cfg_t cfg = cfg_format(order[0], 1, period);
  if (CONTEXTS < 2) $fatal(1, "pf_tb: %s needs two contexts", test_name);
  props_start(order[0]);

  // FORMAT PAIRS
  for (int i = 1; i < $size(order); i++) begin
    int groups = (i % 2 == 1) ? 2 : 1;
    if (i % 6 == 0) begin
      props_stop(1'b0);
      start_test();
      props_start(order[i-1]);
      cfg = active_cfg[0];
    end
    // The rate falls a round before a smaller share applies
    if (groups < cfg.groups) begin
      ch_slots[0] = 4 * groups;
      wait_cycles(2 * ROUND_SLOTS);
    end
    while (ch_symbol[0] % period < 8 || ch_symbol[0] % period >= 24) wait_cycles(1);
    cfg = cfg_format(order[i], groups, period);
    commit(0, cfg);
    ch_format[0] = order[i];
    ch_slots[0] = 4 * groups;
    wait_cycles(250);
  end
  props_stop(1'b0);

  // FULL SCALE AND SOFT RESET PER FORMAT
  foreach (FORMAT_ORDER[f]) begin
    start_test();
    props_start(FORMAT_ORDER[f]);
    ch_format[0] = FORMAT_ORDER[f];
    ch_source[0] = SOURCE_FULL_SCALE;
    wait_cycles(120);
    ch_source[0] = SOURCE_RANDOM;
    soft_reset(0);
    wait_cycles(200);
    props_stop(1'b1);
    lost += sb_missing[0];
  end
  $display("pf_tb: %s %0d beats checked, context 0 lost %0d beats to its soft resets", test_name, sb_checked, lost);
endtask

// GENERATION WRAP
// Seventeen restarting commits in traffic, each changing only the pilot
// period, so the context's generation passes every value. A commit drops no
// block at egress.
task automatic test_generation_wrap();
  cfg_t cfg = random_cfg(1);
  logic [31:0] value;
  commit(0, cfg);
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  for (int i = 0; i < 17; i++) begin
    wait_cycles(150);
    cfg.pilot_period = (i % 2 == 0) ? 48 : 64;
    commit(0, cfg);
    apb_read(ctx_addr(0, OFS_CNT_RESET_DROP), value);
    if (value[15:0] != 0)
      $fatal(1, "pf_tb: %s %0d blocks dropped at egress by the commit to generation %0d", test_name, value[15:0],
             gen_now[0]);
  end
  wait_cycles(150);
  ch_left[0] = 0;
  drain_and_account();
endtask

// SETTINGS SWEEP
// Every format on 4, 16 and 32 slots, with pilots off, at period 40 and at
// period 256, with both code widths, for a few dozen blocks each. The beats
// are checked against the model only, so the run reaches every setting.
task automatic test_settings_sweep();
  int shares[3] = '{8, 4, 1};  // groups
  int periods[3] = '{0, 40, 256};
  format_run_t pending[$];
  format_run_t pass_runs[$];
  int passes = 0;
  foreach (shares[s])
    foreach (FORMAT_ORDER[f])
      foreach (periods[i])
        for (int width4 = 0; width4 < 2; width4++)
          pending.push_back('{FORMAT_ORDER[f], shares[s], periods[i], width4});
  while (pending.size() > 0) begin
    int used = 0;
    pass_runs.delete();
    for (int i = 0; i < pending.size(); i++) begin
      if (pass_runs.size() < CONTEXTS && used + pending[i].groups <= 8) begin
        used += pending[i].groups;
        pass_runs.push_back(pending[i]);
        pending.delete(i);
        i--;
      end
    end
    if (passes > 0) start_test();
    foreach (pass_runs[c]) begin
      cfg_t cfg = cfg_format(pass_runs[c].format, pass_runs[c].groups, pass_runs[c].period);
      cfg.llr_width4 = pass_runs[c].width4;
      cfg.cma_periods = 2;
      cfg.rde = (pass_runs[c].format + pass_runs[c].groups) % 2;
      commit(c, cfg);
    end
    foreach (pass_runs[c]) channel_start(c, 4 * pass_runs[c].groups, 32, SOURCE_RANDOM, c + passes);
    drain_and_account();
    passes++;
  end
  $display("pf_tb: %s ran 72 settings in %0d passes, %0d beats checked", test_name, passes, sb_checked);
endtask

// EGRESS RULE
// The changed egress rule selects the beat of cycle t from the queues and the
// ready bits of cycle t-1, and a beat transfers when the live ready bit of its
// TDEST is high. The monitor below checks at the ports that:
// - a context presented with its ready bit low in the cycle before is the
//   owner of the cycle (rule 3),
// - a beat that did not transfer is the next one its context presents, unless
//   that one is of a later generation,
// - with the probe on, no m_axis output follows m_axis_tready_i in the same
//   cycle. The probe inverts the ready bits a little after the falling edge and
//   puts them back before the rising edge, so no transfer changes.
bit rule_on = 1'b0;
bit rule_probe = 1'b0;
bit rule_live = 1'b0;  // judge rule 3 on the live ready bits, as the specification had it
int rule_latency = 0;
longint rule_slot_cycle = 0;  // a cycle whose slot index is rule_slot
int rule_slot = 0;
logic [31:0] rule_owners = '0;
logic [31:0] rule_groups = '0;
logic [CONTEXTS-1:0] rule_ready_last = '0;
bit rule_held_last = 1'b0;
bit rule_held[CONTEXTS];
logic [OUT_W+TUSER_W-1:0] rule_held_beat[CONTEXTS];
int rule_held_epoch[CONTEXTS];
int rule_fell[CONTEXTS];  // presented, ready high in the cycle before and low now
int rule_rose[CONTEXTS];  // presented and transferred with ready low in the cycle before
int rule_valid_falls = 0;  // TVALID fell after a beat that did not transfer
int rule_presented[CONTEXTS];  // presented with ready high, by cycle

// Slot index, LATENCY and group owners, read while no commit is pending
task automatic rule_calendar();
  logic [31:0] value;
  longint start;
  apb_read(REG_LATENCY, value);
  rule_latency = int'(value[7:0]);
  wait_cycles(1);
  start = cycle;
  apb_read(REG_ROUND, value);
  rule_slot_cycle = start + 2;  // the access phase of that read
  rule_slot = int'(value[4:0]);
  apb_read(REG_GROUP_OWNER, rule_owners);
  apb_read(REG_GROUP_STATE, rule_groups);
endtask

function automatic int rule_slot_of(longint at);
  return int'((longint'(rule_slot) + at - rule_slot_cycle) % ROUND_SLOTS + ROUND_SLOTS) % ROUND_SLOTS;
endfunction

function automatic int rule_owner(longint at);
  int group = rule_slot_of(at - rule_latency) % GROUPS;
  if (!rule_groups[group] && !rule_groups[8+group]) return -1;
  return int'(rule_owners[4*group+:4]);
endfunction

task automatic rule_start(bit probe);
  for (int c = 0; c < CONTEXTS; c++) begin
    rule_held[c] = 1'b0;
    rule_fell[c] = 0;
    rule_rose[c] = 0;
  end
  rule_valid_falls = 0;
  rule_held_last = 1'b0;
  void'($value$plusargs("rule_live=%d", rule_live));
  if (!$value$plusargs("rule_probe=%d", rule_probe)) rule_probe = probe;
  rule_calendar();
  rule_on = 1'b1;
endtask

always @(negedge clk_i) begin
  if (rst_ni && rule_on) begin
    automatic logic [CONTEXTS-1:0] ready = m_axis_tready_i;
    automatic logic [OUT_W+TUSER_W-1:0] beat = {m_axis_tdata_o, m_axis_tuser_o};
    automatic int c = int'(m_axis_tdest_o);
    automatic bit probe_valid = m_axis_tvalid_o;
    automatic logic [CTX_W-1:0] probe_dest = m_axis_tdest_o;
    if (m_axis_tvalid_o && c < CONTEXTS) begin
      automatic int epoch = int'(m_axis_tuser_o[LLR_COUNT_W+SEQ_W+:EPOCH_W]);
      automatic bit chosen_ready = rule_live ? ready[c] : rule_ready_last[c];
      if (!chosen_ready && rule_owner(cycle) != c)
        $fatal(1, "pf_tb: %s cycle %0d: context %0d presented with ready low, owner %0d", test_name, cycle, c,
               rule_owner(cycle));
      if (rule_held[c] && beat != rule_held_beat[c] && epoch_gen[c][rule_held_epoch[c]] == epoch_gen[c][epoch])
        $fatal(1, "pf_tb: %s cycle %0d: context %0d moved past a beat that did not transfer", test_name, cycle, c);
      rule_held[c] = !ready[c];
      rule_held_beat[c] = beat;
      rule_held_epoch[c] = epoch;
      if (rule_ready_last[c] && !ready[c]) rule_fell[c]++;
      if (!rule_ready_last[c] && ready[c]) rule_rose[c]++;
    end
    if (rule_held_last && !m_axis_tvalid_o) rule_valid_falls++;
    rule_held_last = m_axis_tvalid_o && c < CONTEXTS && !ready[c];
    rule_ready_last = ready;

    // COMBINATIONAL PROBE
    if (rule_probe) begin
      #1;
      m_axis_tready_i = ~ready;
      #1;
      if (m_axis_tvalid_o != probe_valid || (probe_valid && ({m_axis_tdata_o, m_axis_tuser_o} != beat ||
                                                              m_axis_tdest_o != probe_dest)))
        $fatal(1, "pf_tb: %s cycle %0d: m_axis outputs follow m_axis_tready_i in the same cycle", test_name,
               cycle);
      #1;
      m_axis_tready_i = ready;
    end
  end
end

// Ready falls in the cycle after the selection, at toggle periods of 1 to 4
// cycles, beside an always-ready context
task automatic test_egress_ready_fall();
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_TOGGLE;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  rule_start(1'b1);
  // Every offset of the toggle against the calendar, because the owned
  // cycles of one group fall at one phase of each period
  for (int period = 1; period <= 4; period++) begin
    sink_period[0] = period;
    for (int phase = 0; phase < 2 * period; phase++) begin
      sink_phase[0] = phase;
      wait_cycles(100);
    end
  end
  sink_phase[0] = 0;
  rule_on = 1'b0;
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(1'b1);
  if (rule_fell[0] == 0) $fatal(1, "pf_tb: %s ready never fell after a selection", test_name);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  $display("pf_tb: %s ready fell after %0d selections, context 0 dropped %0d at egress", test_name,
           rule_fell[0], sb_missing[0]);
endtask

// Ready rises in the cycle after the selection: first with the other
// context's queue empty, so the owner transfers by rule 3, then with the other
// context always ready and holding blocks, so it takes the cycle. Ready is low
// for one cycle in eight, at each phase in turn, so that one phase puts the
// low cycle just before each owned cycle.
task automatic test_egress_ready_rise();
  int alone;
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_PULSE;
  sink_period[0] = 8;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  rule_start(1'b1);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    wait_cycles(100);
  end
  alone = rule_rose[0];
  if (alone == 0) $fatal(1, "pf_tb: %s owner never transferred with ready risen after the selection", test_name);

  // The other context backs up behind a stall before each phase
  sink_mode[1] = SINK_STALL;
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    sink_stall_from[1] = cycle;
    sink_stall_to[1] = cycle + 40;
    wait_cycles(100);
  end
  rule_on = 1'b0;
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(1'b1);
  $display("pf_tb: %s %0d transfers on a risen ready alone, %0d beside the other context", test_name, alone,
           rule_rose[0] - alone);
endtask

// A 4-slot context whose ready toggles at every period from 1 to 8 beside a
// 28-slot context that is always ready and never drops
task automatic test_egress_4_28();
  commit(0, random_cfg(1));
  commit(1, random_cfg(7));
  sink_mode[0] = SINK_TOGGLE;
  sink_period[0] = 1;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  channel_start(1, 28, 1 << 20, SOURCE_RANDOM);
  rule_start(1'b1);
  for (int period = 1; period <= 8; period++) begin
    sink_period[0] = period;
    wait_cycles(320);
  end
  rule_on = 1'b0;
  ch_left[0] = 0;
  ch_left[1] = 0;
  drain_and_account(1'b1);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  $display("pf_tb: %s checked %0d and %0d beats, context 0 dropped %0d at egress", test_name, sb_per_ctx[0],
           sb_per_ctx[1], sb_missing[0]);
endtask

// Soft reset of a context whose head beat is presented. Context 0's queue is
// full behind a stalled sink, the soft reset is requested in slot 12 and
// applies at the next round start, and the sink turns ready at an offset of
// -8 to +8 cycles from that start. Every beat must be delivered or counted,
// never both, and no later beat may be skipped uncounted.
task automatic test_egress_soft_reset_presented();
  for (int offset = -8; offset <= 8; offset++) begin
    longint apply;
    bit presented = 1'b0;
    if (offset > -8) start_test();
    commit(0, random_cfg(1));
    sink_mode[0] = SINK_NEVER;
    channel_start(0, 4, 8, SOURCE_RANDOM, offset + 9);
    wait_cycles(300);
    rule_start(1'b1);
    while (rule_slot_of(cycle + 2) != 12) wait_cycles(1);
    apply = cycle + 2 + (ROUND_SLOTS - 12);
    sink_mode[0] = SINK_STALL;
    sink_stall_from[0] = 0;
    sink_stall_to[0] = apply + offset;
    fork
      soft_reset(0);
      begin
        while (cycle < apply + 2) begin
          @(negedge clk_i);
          if (cycle >= apply - 1 && m_axis_tvalid_o && m_axis_tdest_o == 0 && m_axis_tready_i[0]) presented = 1'b1;
        end
      end
    join
    if (presented) u_cover.event_seen(u_cover.EV_SOFT_RESET_PRESENTED);
    channel_start(0, 4, 6, SOURCE_RANDOM, offset + 30);
    wait_cycles(200);
    rule_on = 1'b0;
    drain_and_account(1'b1);
    $display("pf_tb: %s ready at offset %0d: %0d delivered, %0d counted as lost", test_name, offset,
             sb_per_ctx[0], sb_missing[0]);
  end
endtask

// Full calendar with every sink always ready: no overflow, and the bound
// egress checker sees every owned cycle with a held block transfer
task automatic test_egress_full_calendar(int contexts);
  if (CONTEXTS < contexts) $fatal(1, "pf_tb: %s needs %0d contexts", test_name, contexts);
  for (int c = 0; c < contexts; c++) commit(c, random_cfg(8 / contexts));
  rule_start(1'b0);
  for (int c = 0; c < contexts; c++) channel_start(c, 32 / contexts, 1200 / contexts, SOURCE_RANDOM, c + 1);
  drain_and_account();
  rule_on = 1'b0;
  for (int c = 0; c < contexts; c++) expect_counter(c, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  $display("pf_tb: %s %0d beats checked", test_name, sb_checked);
endtask

// TVALID falls without a transfer: context 0's ready drops for one cycle in
// every eight, at each phase in turn, beside a context that underruns
task automatic test_egress_valid_fall();
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_PULSE;
  sink_period[0] = 8;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  rule_start(1'b1);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    wait_cycles(200);
  end
  rule_on = 1'b0;
  ch_left[0] = 0;
  drain_and_account(1'b1);
  if (rule_valid_falls == 0) $fatal(1, "pf_tb: %s TVALID never fell after a beat that did not transfer", test_name);
  $display("pf_tb: %s TVALID fell %0d times without a transfer", test_name, rule_valid_falls);
endtask

// TEST SELECTION
initial begin
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("vectors=%s", vectors));
  if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
  for (int c = 0; c < CONTEXTS; c++) sink_mode[c] = SINK_ALWAYS;
  #1;
  case (test_name)
    "backpressure_long": cycle_budget = 60000;
    "multi_context_isolation": cycle_budget = 80000;
    "relock_new_offset", "reacquire_budget": cycle_budget = 120000;
    "formats_shares": cycle_budget = 1000000;
    "slips_formats": cycle_budget = 20000;
    "saturation_16qam": cycle_budget = 20000;
    "bpsk_elliptical": cycle_budget = 20000;
    "format_reconfig": cycle_budget = 80000;
    "format_reconfig_28": cycle_budget = 30000;
    "multi_context_isolation_formats": cycle_budget = 40000;
    "update_delay_corner": cycle_budget = 20000;
    "commit_share_format_stalled": cycle_budget = 40000;
    "format_registers": cycle_budget = 5000;
    "pilot_pair_wrap": cycle_budget = 60000;
    "foe_alpha_commit": cycle_budget = 120000;
    "vector_run": cycle_budget = 1000000;
    "props_formats_soft_reset": cycle_budget = 40000;
    "settings_sweep": cycle_budget = 80000;
    "egress_soft_reset_presented": cycle_budget = 30000;
    default: cycle_budget = 40000;
  endcase
  void'($value$plusargs("cycles=%d", cycle_budget));
  start_test();
  case (test_name)
    "share_4": test_share(4);
    "share_16": test_share(16);
    "share_32": test_share(32);
    "pilots_off": test_pilots(0);
    "pilot_40": test_pilots(40);
    "pilot_256": test_pilots(256);
    "slips": test_slips(3001);
    "accuracy": test_accuracy();
    "saturation": test_saturation(FORMAT_QPSK);
    "backpressure_random": test_backpressure(1'b0);
    "backpressure_long": test_backpressure(1'b1);
    "global_reset_mid_traffic": test_global_reset();
    "soft_reset_mid_traffic": test_mid_traffic(1'b1);
    "restart_commit": test_mid_traffic(1'b0);
    "commit_keep_format_mid_frame": test_keep_format();
    "llr_4bit": test_llr(1'b1);
    "llr_5bit": test_llr(1'b0);
    "multi_context_isolation": test_isolation();
    "bad_tdest": test_bad_tdest();
    "apb_unmapped": test_apb_unmapped();
    "pol_swap": test_pol_swap();
    "relock_new_offset": test_relock();
    "pilot_90": test_pilots(90);
    "pilot_100": test_pilots(100);
    "drain_disabled": test_drain_disabled();
    "share_4_28": test_share_4_28();
    "share_change_isolation": test_share_change_isolation();
    "reacquire_budget": test_reacquire();
    "first_cycle_after_reset": test_first_cycle();
    "pilot_straddle": test_pilots(40);
    "status_sticky": test_status_sticky();
    "cma_saturation": test_cma_saturation();
    "formats_shares": test_formats_shares();
    "slips_formats": test_slips_formats();
    "saturation_16qam": test_saturation(FORMAT_16QAM);
    "bpsk_elliptical": test_bpsk_elliptical();
    "format_reconfig": test_format_reconfig();
    "format_reconfig_28": test_format_reconfig_28();
    "multi_context_isolation_formats": test_isolation_formats();
    "update_delay_corner": test_update_corner();
    "commit_share_format_stalled": test_commit_stalled();
    "format_registers": test_format_registers();
    "vector_run": test_vector_run();
    "props_formats_soft_reset": test_props_formats_soft_reset();
    "settings_sweep": test_settings_sweep();
    "generation_wrap": test_generation_wrap();
    "slips_data_symbol": test_slips(3005);
    "egress_ready_fall": test_egress_ready_fall();
    "egress_ready_rise": test_egress_ready_rise();
    "egress_4_28": test_egress_4_28();
    "egress_soft_reset_presented": test_egress_soft_reset_presented();
    "egress_full_calendar_1": test_egress_full_calendar(1);
    "egress_full_calendar_8": test_egress_full_calendar(8);
    "egress_valid_fall": test_egress_valid_fall();
    "pilot_pair_wrap": test_pilot_pair_wrap();
    "foe_alpha_commit": test_foe_alpha_commit();
    default: $fatal(1, "pf_tb: unknown test %s", test_name);
  endcase
  pass();
end

// FORMAT RECONFIGURATION AT 28 SLOTS
// Context 0 holds 28 slots on a vector file whose transmitter moves from DP-QPSK to DP-16-QAM at
// a block boundary in mid frame (+format_change, a symbol). Its channel stops before that block
// and the commit is requested then, so the restart block is the first DP-16-QAM block. Context 1
// holds the other 4 slots and is compared with a recorded pass in which context 0 runs the whole
// file without the commit.
localparam int RECONFIG_28_OTHER_BLOCKS = 1024;  // more than the reconfiguring pass lasts

// The file puts L at 32 ADC units for DP-QPSK and at 20 for DP-16-QAM, which takes mu_cma 7 and
// mu_dd 4 there. Seven groups are not the eight on which mu_cma 8 is recommended.
function automatic cfg_t reconfig_28_cfg(int format, int period);
  cfg_t cfg = cfg_format(format, 7, period);
  if (format == FORMAT_16QAM) begin
    cfg.mu_cma = 7;
    cfg.mu_dd = 4;
  end
  return cfg;
endfunction

task automatic reconfig_28_start(int period, int first_blocks);
  commit(1, cfg_format(FORMAT_16QAM, 1, 40));
  truth_start();
  ch_truth = 1'b0;
  run_vectors(reconfig_28_cfg(FORMAT_QPSK, period), 28);
  if (first_blocks > 0) ch_left[0] = first_blocks;
  channel_start(1, 4, RECONFIG_28_OTHER_BLOCKS, SOURCE_RANDOM, 2);
endtask

task automatic test_format_reconfig_28();
  logic [31:0] live;
  string failed[$];
  int period = 0;
  int change = -1;
  int change_block;
  int lost_before;
  longint change_symbol;
  longint bits_before;
  longint relock_at;
  longint errors_after;
  if (!$value$plusargs("period=%d", period) || !$value$plusargs("format_change=%d", change))
    $fatal(1, "pf_tb: %s needs +period and +format_change", test_name);
  if (change % int'(P) != 0)
    $fatal(1, "pf_tb: %s format change at symbol %0d is not on a block boundary", test_name, change);
  change_block = change / int'(P);
  change_symbol = longint'(change);

  // RECORDED PASS WITHOUT THE COMMIT
  record_pass = 1'b1;
  reconfig_28_start(period, 0);
  while (ch_left[1] > 0) wait_cycles(16);
  drain_and_account();
  record_pass = 1'b0;
  start_test();

  // DP-QPSK UP TO THE CHANGE
  compare_pass = 1'b1;
  compare_skip = 0;
  reconfig_28_start(period, change_block);
  while (ch_left[0] > 0) wait_cycles(1);
  while (sb_next[0] != in_seq[0]) wait_cycles(1);
  if (lock_symbol < 0 || !sb_lock[0])
    $fatal(1, "pf_tb: %s DP-QPSK not locked at the commit (first lock at symbol %0d)", test_name,
           lock_symbol);
  $display("pf_tb: %s DP-QPSK lock at symbol %0d, %0d losses, %0d bit errors in %0d bits before the change",
           test_name, lock_symbol, sb_lock_lost[0], errors_between(lock_symbol, change_symbol), bits_checked);
  if (errors_between(lock_symbol, change_symbol) != 0)
    $display("pf_tb: %s DP-QPSK bit errors at symbols%s", test_name, error_symbols(lock_symbol, change_symbol));

  // COMMIT IN MID FRAME
  lost_before = sb_lock_lost[0];
  bits_before = bits_checked;
  commit(0, reconfig_28_cfg(FORMAT_16QAM, period));
  ch_left[0] = file_blocks.size() - change_block;
  while (seq_ahead(file_seq0, sb_next[0]) <= change_block) wait_cycles(1);
  $display("pf_tb: %s commit at frame position %0d, restart block %0d at position %0d", test_name,
           change_symbol % period, seq_ahead(file_seq0, sb_restart_seq[0]),
           longint'(seq_ahead(file_seq0, sb_restart_seq[0])) * P % period);
  if (seq_ahead(file_seq0, sb_restart_seq[0]) != change_block)
    $fatal(1, "pf_tb: %s restart at block %0d, the first DP-16-QAM block is %0d", test_name,
           seq_ahead(file_seq0, sb_restart_seq[0]), change_block);
  if (change_symbol % period < 2) $fatal(1, "pf_tb: %s commit landed on a pilot", test_name);

  // DP-16-QAM TO THE END OF THE FILE
  while (ch_left[0] > 0) wait_cycles(16);
  if (ch_left[1] == 0) $fatal(1, "pf_tb: %s context 1 ran out of blocks before the end", test_name);
  ch_left[1] = 0;
  drain_and_account();
  apb_read(ctx_addr(0, OFS_LIVE), live);
  relock_at = (sb_lock_symbols[0] < 0) ? -1 : change_symbol + sb_lock_symbols[0];
  errors_after = (relock_at < 0) ? 0 : errors_between(relock_at, 1 << 30);
  $display("pf_tb: %s DP-16-QAM relock after %0d symbols (at symbol %0d), %0d losses, %0d bit errors",
           test_name, sb_lock_symbols[0], relock_at, sb_lock_lost[0] - lost_before, errors_after);
  $display("pf_tb: %s %0d bits checked after relock, %0d symbols sent after the change, LIVE 0x%08h", test_name,
           bits_checked - bits_before, longint'(file_blocks.size() - change_block) * P, live);
  if (relock_at >= 0 && errors_after != 0)
    $display("pf_tb: %s bit errors after relock at symbols%s", test_name, error_symbols(relock_at, 1 << 30));

  // VERDICT
  if (sb_lock_symbols[0] < 0) failed.push_back("no relock");
  else if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
    failed.push_back($sformatf("relock after more than %0d symbols", REACQUIRE_SYMBOLS));
  if (relock_at >= 0 && sb_lock_lost[0] != lost_before) failed.push_back("lock lost after relock");
  if (relock_at >= 0 && bits_checked == bits_before) failed.push_back("no bit checked after relock");
  if (errors_after != 0) failed.push_back("bit errors after relock");
  if (misaligned != 0) failed.push_back($sformatf("wrong lanes removed in %0d beats", misaligned));
  if (sb_lock_symbols[1] < 0 || sb_lock_lost[1] != 0) failed.push_back("context 1 did not hold its lock");
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  if (failed.size() != 0) $fatal(1, "pf_tb: %s failed: %p", test_name, failed);
endtask
