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

`PF_TB_TEST("foe_alpha_commit", 120000, test_foe_alpha_commit())
