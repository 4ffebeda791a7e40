// ADAPTATION MODE PER UPDATE PERIOD
// Context 0 changes its adaptation settings in traffic, without a restart, beside seven 4-slot
// contexts in four formats (radius-directed on half of them). Every context's bits are counted from
// its own lock, and every context sees a residual frequency offset.
localparam int MODE_BLOCKS = 1200;

function automatic int egress_block(int ctx);
  return sb_started[ctx] ? seq_ahead(sb_restart_seq[ctx], sb_last_seq[ctx]) : -1;
endfunction

function automatic int accepted_block(int ctx);
  return seq_ahead(sb_restart_seq[ctx], in_seq[ctx]) - 1;
endfunction

task automatic wait_egress_block(int ctx, int block);
  int waited = 0;
  while (egress_block(ctx) < block) begin
    wait_cycles(4);
    waited += 4;
    if (waited > 64 * block + 4000)
      $fatal(1, "pf_tb: %s context %0d never reached block %0d at egress", test_name, ctx, block);
  end
endtask

// Block index of the first beat of the context's current epoch
task automatic epoch_start(int ctx, output int block);
  int waited = 0;
  while (epoch_first[ctx][epoch_now[ctx]] < 0) begin
    wait_cycles(4);
    waited += 4;
    if (waited > 4000) $fatal(1, "pf_tb: %s context %0d no beat of epoch %0d", test_name, ctx, epoch_now[ctx]);
  end
  block = epoch_first[ctx][epoch_now[ctx]];
endtask

// Commits cfg and fails unless its first block falls inside an update period. At 4 slots a commit
// requested after block n at egress takes effect some 8 to 13 blocks later, so the caller requests
// it 5 blocks before a period starts to land it inside the period.
task automatic commit_mid_period(int ctx, cfg_t cfg, string what, output int block);
  int period = 1 << cfg.upd_log2;
  commit(ctx, cfg);
  epoch_start(ctx, block);
  $display("pf_tb: %s context %0d %s applied at block %0d, block %0d of its update period", test_name, ctx, what,
           block, block % period);
  if (block % period == 0)
    $fatal(1, "pf_tb: %s context %0d %s applied at the first block of a period", test_name, ctx, what);
endtask

// Fails unless LIVE bit 3 of the context turns at block first_past. A read shows a block between
// the last one seen at egress before it and the last one accepted after it.
task automatic wait_past_cma(int ctx, int first_past);
  int seen;
  int accepted;
  logic [31:0] live;
  forever begin
    seen = egress_block(ctx);
    apb_read(ctx_addr(ctx, OFS_LIVE), live);
    accepted = accepted_block(ctx);
    if (live[3]) break;
    if (seen >= first_past)
      $fatal(1, "pf_tb: %s context %0d still in CMA at block %0d, past CMA due at block %0d", test_name, ctx, seen,
             first_past);
    if (channels_idle()) $fatal(1, "pf_tb: %s context %0d never read past CMA", test_name, ctx);
    wait_cycles(24);
  end
  $display("pf_tb: %s context %0d read past CMA between blocks %0d and %0d, %0d updates formed", test_name, ctx, seen,
           accepted, pf_model_probe(ctx, 2));
  if (accepted < first_past)
    $fatal(1, "pf_tb: %s context %0d read past CMA by block %0d, due at block %0d", test_name, ctx, accepted,
           first_past);
endtask

task automatic mode_start(cfg_t first);
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 1; c < 8; c++) begin
    cfg_t cfg = cfg_format(FORMAT_ORDER[c % 4], 1, 40 + 24 * c);
    cfg.rde = c / 4;
    commit(c, cfg);
  end
  commit(0, first);
  truth_all_start();
  for (int c = 0; c < 8; c++) begin
    channel_start(c, 4, MODE_BLOCKS, SOURCE_RANDOM, c + 1);
    ch_turns[c] = (c % 2 == 0 ? 1.0 : -1.0) * 1.0e-4 * real'(6 + c);
  end
endtask

// Every context locked once, never lost it and has no bit error after lock
task automatic mode_finish();
  logic [31:0] live;
  drain_and_account();
  for (int c = 0; c < 8; c++) begin
    string name = $sformatf("%s, rde %0d", format_name(active_cfg[c].format), active_cfg[c].rde);
    if (sb_lock_symbols[c] < 0) $fatal(1, "pf_tb: %s context %0d (%s) never locked", test_name, c, name);
    if (sb_lock_lost[c] != 0) $fatal(1, "pf_tb: %s context %0d (%s) lost lock", test_name, c, name);
    if (ctx_misaligned[c] != 0)
      $fatal(1, "pf_tb: %s context %0d (%s) removed the wrong lanes in %0d beats", test_name, c, name,
             ctx_misaligned[c]);
    if (ctx_bits[c] == 0) $fatal(1, "pf_tb: %s context %0d (%s) checked no bit", test_name, c, name);
    $display("pf_tb: %s context %0d %s, lock after %0d symbols, %0d bit errors in %0d bits", test_name, c, name,
             sb_lock_symbols[c], ctx_errors[c], ctx_bits[c]);
    if (ctx_errors[c] != 0) begin
      $display("pf_tb: %s context %0d bit errors from symbol %0d to %0d, %0d slips", test_name, c,
               ctx_error_first[c], ctx_error_last[c], pf_model_probe(c, 3));
      $fatal(1, "pf_tb: %s context %0d (%s) has %0d bit errors after lock", test_name, c, name, ctx_errors[c]);
    end
    apb_read(ctx_addr(c, OFS_LIVE), live);
    if (!live[3]) $fatal(1, "pf_tb: %s context %0d (%s) in CMA at the end", test_name, c, name);
  end
endtask

// ADAPTATION RESUMED
// Context 0 (DP-QPSK sent 2.5 dB below the recommended level) runs with adapt_en clear for 12
// periods, 4 more than cma_periods, and is then committed with it set. It must run the CMA
// periods first and read past CMA from exactly the period that follows the eighth update.
task automatic test_adapt_resume();
  int period;
  int resumed;
  int first_past;
  logic [31:0] live;
  cfg_t cfg = cfg_format(FORMAT_QPSK, 1, 64);
  cfg.adapt_en = 0;
  period = 1 << cfg.upd_log2;
  mode_start(cfg);
  ch_amplitude[0] = 24;

  // ADAPTATION OFF
  wait_egress_block(0, 12 * period + 1);
  apb_read(ctx_addr(0, OFS_LIVE), live);
  if (live[3])
    $fatal(1, "pf_tb: %s context 0 read past CMA near block %0d with adapt_en clear", test_name, egress_block(0));
  if (pf_model_probe(0, 2) != 0)
    $fatal(1, "pf_tb: %s the model formed %0d updates with adapt_en clear", test_name, pf_model_probe(0, 2));

  // ADAPTATION ON
  cfg.adapt_en = 1;
  commit(0, cfg);
  if (live_last[0][3]) $fatal(1, "pf_tb: %s context 0 read past CMA right after adapt_en was set", test_name);
  epoch_start(0, resumed);
  first_past = period * (resumed / period + cfg.cma_periods);
  $display("pf_tb: %s context 0 adapt_en set at block %0d after %0d period ends with it clear", test_name, resumed,
           idle_ends[0]);
  $display("pf_tb: %s context 0 past CMA due at block %0d", test_name, first_past);

  wait_past_cma(0, first_past);

  mode_finish();
endtask

// MODE COMMITS MID-PERIOD
// Context 0 (DP-16-QAM with rde set and 32 CMA periods) lowers cma_periods to 12 in its 17th
// period, so it turns radius-directed at the 18th, and later clears rde in its 31st period, so it
// turns decision-directed at the 32nd.
task automatic test_mode_commit();
  int period;
  int applied;
  logic [31:0] live;
  cfg_t cfg = cfg_format(FORMAT_16QAM, 1, 64);
  cfg.rde = 1;
  cfg.cma_periods = 32;
  period = 1 << cfg.upd_log2;
  mode_start(cfg);

  // CMA_PERIODS LOWERED
  wait_egress_block(0, 16 * period - 5);
  apb_read(ctx_addr(0, OFS_LIVE), live);
  if (live[3]) $fatal(1, "pf_tb: %s context 0 read past CMA near block %0d", test_name, egress_block(0));
  cfg.cma_periods = 12;
  commit_mid_period(0, cfg, "cma_periods 32 to 12", applied);
  if (applied / period != 16) $fatal(1, "pf_tb: %s commit landed in period %0d, not 16", test_name, applied / period);
  wait_past_cma(0, 17 * period);

  // RDE CLEARED
  wait_egress_block(0, 30 * period - 5);
  apb_read(ctx_addr(0, OFS_LIVE), live);
  if (!live[3]) $fatal(1, "pf_tb: %s context 0 still in CMA near block %0d", test_name, egress_block(0));
  cfg.rde = 0;
  commit_mid_period(0, cfg, "rde 1 to 0", applied);
  if (applied / period != 30) $fatal(1, "pf_tb: %s commit landed in period %0d, not 30", test_name, applied / period);

  mode_finish();
endtask

`PF_TB_TEST("adapt_resume", 40000, test_adapt_resume())
`PF_TB_TEST("mode_commit", 40000, test_mode_commit())
