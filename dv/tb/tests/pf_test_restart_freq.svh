// RESTART AFTER THE FREQUENCY MOVED
// The restart block writes back its own state: centre-spike taps, applied frequency zero and the
// frame copy not locked. Context 0 (eight groups, so D is the longest) sees a frequency offset and
// restarts twice once its applied frequency has moved away from zero: by a format commit with the
// channel paused, so the new format starts at the restart block, and by a soft reset in traffic.
// Every beat from the restart block on is checked against the model.
localparam real RESTART_FREQ_TURNS = 1.0e-3;  // per symbol
localparam int RESTART_FREQ_TAIL_BLOCKS = 600;  // past the second relock, well into decision-directed mode

task automatic wait_frequency_applied(int ctx);
  int from = egress_block(ctx);
  int delay = int'(update_delay(SHARE_W'(active_cfg[ctx].groups)));
  int period = 1 << active_cfg[ctx].upd_log2;
  wait_egress_block(ctx, from + 2 * (delay + period));
  for (int waited = 0; pf_model_probe(ctx, 11) == 0; waited += 16) begin
    if (waited > 4000) $fatal(1, "pf_tb: %s context %0d applied frequency still zero", test_name, ctx);
    wait_cycles(16);
  end
endtask

task automatic wait_restart_block(int ctx, int restart_before);
  for (int waited = 0; sb_restart_seq[ctx] == restart_before; waited += 16) begin
    if (waited > 4000) $fatal(1, "pf_tb: %s context %0d saw no restart block", test_name, ctx);
    wait_cycles(16);
  end
endtask

task automatic restart_freq_relock(string what);
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  $display("pf_tb: %s %s: F %0d before the restart, relock after %0d symbols", test_name, what,
           $signed(16'(frequency_before_restart[0])), sb_lock_symbols[0]);
  if (frequency_before_restart[0] == 0)
    $fatal(1, "pf_tb: %s %s: applied frequency zero before the restart", test_name, what);
  if (sb_lock_symbols[0] > REACQUIRE_SYMBOLS)
    $fatal(1, "pf_tb: %s %s: relock took more than %0d symbols", test_name, what, REACQUIRE_SYMBOLS);
endtask

task automatic test_restart_after_freq();
  int period = 40;
  int restart_before;
  cfg_t cfg = cfg_format(FORMAT_QPSK, 8, period);
  commit(0, cfg);
  truth_start();
  channel_start(0, 32, 1 << 20, SOURCE_RANDOM, 1);
  ch_turns[0] = RESTART_FREQ_TURNS;
  wait_lock(0, 1'b1, int'(REACQUIRE_SYMBOLS / P) * 8);
  wait_frequency_applied(0);

  // FORMAT COMMIT
  // The request goes out in mid frame with the channel paused until its beats have left.
  while ((ch_symbol[0] % period) < period / 4 || (ch_symbol[0] % period) >= period / 2) wait_cycles(1);
  ch_left[0] = 0;
  while (sb_next[0] != in_seq[0]) wait_cycles(1);
  restart_before = sb_restart_seq[0];
  commit(0, cfg_format(FORMAT_16QAM, 8, period));
  ch_format[0] = FORMAT_16QAM;
  ch_left[0] = 1 << 20;
  wait_restart_block(0, restart_before);
  restart_freq_relock("format commit");
  wait_frequency_applied(0);

  // SOFT RESET IN TRAFFIC
  restart_before = sb_restart_seq[0];
  soft_reset(0);
  wait_restart_block(0, restart_before);
  restart_freq_relock("soft reset");
  wait_frequency_applied(0);
  wait_egress_block(0, egress_block(0) + RESTART_FREQ_TAIL_BLOCKS);

  ch_left[0] = 0;
  drain_and_account(1'b1);
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
  if (errors_between(relock_symbol, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after the last relock at symbol %0d, at symbols%s", test_name,
           errors_between(relock_symbol, 1 << 30), relock_symbol, error_symbols(relock_symbol, 1 << 30));
endtask

`PF_TB_TEST("restart_after_freq", 60000, test_restart_after_freq())
