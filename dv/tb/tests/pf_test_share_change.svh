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

`PF_TB_TEST("share_4_28", 40000, test_share_4_28())
`PF_TB_TEST("share_change_isolation", 40000, test_share_change_isolation())
