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

`PF_TB_TEST("relock_new_offset", 120000, test_relock())
`PF_TB_TEST("reacquire_budget", 120000, test_reacquire())
