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

`PF_TB_TEST("pilot_pair_wrap", 60000, test_pilot_pair_wrap())
