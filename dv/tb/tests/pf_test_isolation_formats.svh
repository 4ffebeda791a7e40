// MIXED-FORMAT ISOLATION
// The stalled context and the seven others run four formats. The model comparison shows the seven
// unchanged, so no recorded pass is needed.
task automatic test_isolation_formats();
  int stalled = 3;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 0; c < 8; c++) begin
    cfg_t cfg = cfg_format(c % 4, 1, 64);
    cfg.rde = c / 4;
    commit(c, cfg);
  end
  sink_mode[stalled] = SINK_STALL;
  sink_stall_from[stalled] = cycle + 500;
  sink_stall_to[stalled] = cycle + 20500;
  for (int c = 0; c < 8; c++) channel_start(c, 4, 2700, SOURCE_RANDOM, 1);
  drain_and_account(1'b1);
  if (sb_missing[stalled] == 0) $fatal(1, "pf_tb: %s the stalled context dropped nothing", test_name);
  for (int c = 0; c < 8; c++) begin
    if (c == stalled) continue;
    if (sb_missing[c] != 0) mismatch(c, in_seq[c], "missing beats", 0, 0, sb_missing[c]);
    if (sb_lock_symbols[c] < 0 || sb_lock_lost[c] != 0)
      $fatal(1, "pf_tb: %s context %0d (%s) did not hold its lock", test_name, c, format_name(c % 4));
  end
  $display("pf_tb: %s stalled context dropped %0d blocks, %0d beats checked", test_name, sb_missing[stalled],
           sb_checked);
endtask

`PF_TB_TEST("multi_context_isolation_formats", 40000, test_isolation_formats())
