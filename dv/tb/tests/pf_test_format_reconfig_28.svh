// FORMAT RECONFIGURATION AT 28 SLOTS
// Context 0 holds 28 slots on a vector file whose transmitter moves from DP-QPSK to DP-16-QAM at
// a block boundary in mid frame (+format_change, a symbol). Its channel stops before that block
// and the commit is requested then, so the restart block is the first DP-16-QAM block. Context 1
// holds the other 4 slots and is compared with a recorded pass in which context 0 runs the whole
// file without the commit.
localparam int RECONFIG_28_OTHER_BLOCKS = 1024;  // more than the reconfiguring pass lasts

// The file puts L at 32 ADC units for DP-QPSK and at 20 for DP-16-QAM. The commit carries the
// specification's recommended DP-16-QAM settings for seven groups with the format change.
function automatic cfg_t reconfig_28_cfg(int format, int period);
  cfg_t cfg = cfg_format(format, 7, period);
  if (format == FORMAT_16QAM) begin
    cfg.upd_log2 = 4;
    cfg.mu_cma = 7;
    cfg.mu_dd = 3;
    cfg.mu_dd_half = 1;
    cfg.cma_periods = 64;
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

`PF_TB_TEST("format_reconfig_28", 30000, test_format_reconfig_28())
