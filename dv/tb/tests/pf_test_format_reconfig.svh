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

`PF_TB_TEST("format_reconfig", 80000, test_format_reconfig())
