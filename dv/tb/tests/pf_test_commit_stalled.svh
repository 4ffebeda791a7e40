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

`PF_TB_TEST("commit_share_format_stalled", 40000, test_commit_stalled())
