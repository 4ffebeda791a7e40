// LEVEL COMMIT
// A new sym_level restarts the context. Context 0 doubles its level and then returns to it, and
// context 1 runs beside it throughout, checked against the model.
task automatic sym_level_relock(cfg_t cfg, string step);
  commit(0, cfg);
  wait_cycles(200);
  if (sb_lock[0]) $fatal(1, "pf_tb: %s still locked after the %s commit", test_name, step);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  $display("pf_tb: %s relocked after the %s commit in %0d symbols", test_name, step, sb_lock_symbols[0]);
  if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
    $fatal(1, "pf_tb: %s relock took more than %0d symbols", test_name, REACQUIRE_SYMBOLS);
  wait_cycles(800);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after the %s relock:%s", test_name,
           errors_between(relock_symbol, 1 << 30), step, error_symbols(relock_symbol, 1 << 30));
endtask

task automatic test_sym_level_commit();
  cfg_t cfg = random_cfg(1);
  cfg_t other = random_cfg(1);
  cfg.pilot_period = 40;
  cfg.foe_en = 0;
  other.pilot_period = 40;
  commit(0, cfg);
  commit(1, other);
  truth_start();
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  wait_lock(0, 1'b1, 40000);
  $display("pf_tb: %s locked after %0d symbols", test_name, sb_lock_symbols[0]);

  // The CMA error grows with the cube of the level and the taps with the level, so the
  // doubled level takes a CMA step two powers lower.
  cfg.sym_level = 256;
  cfg.cma_radius = 512;
  cfg.mu_cma = cfg.mu_cma + 2;
  sym_level_relock(cfg, "doubling");

  cfg.sym_level = 128;
  cfg.cma_radius = 128;
  cfg.mu_cma = cfg.mu_cma - 2;
  sym_level_relock(cfg, "halving");

  ch_left[0] = 0;
  ch_left[1] = 0;
  drain_and_account();
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
endtask

`PF_TB_TEST("sym_level_commit", 120000, test_sym_level_commit())
