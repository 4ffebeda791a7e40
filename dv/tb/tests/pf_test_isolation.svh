// ISOLATION
task automatic isolation_pass(int stalled);
  for (int c = 0; c < 8; c++) commit(c, random_cfg(1));
  if (stalled >= 0) begin
    sink_mode[stalled] = SINK_STALL;
    sink_stall_from[stalled] = cycle + 500;
    sink_stall_to[stalled] = cycle + 20500;
  end
  for (int c = 0; c < 8; c++) channel_start(c, 4, 2700, SOURCE_RANDOM, 1);
  drain_and_account(stalled >= 0);
endtask

// The stalled context is a variable, so builds with fewer contexts still elaborate
task automatic test_isolation();
  int stalled = 3;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  record_pass = 1'b1;
  isolation_pass(-1);
  record_pass = 1'b0;
  start_test();
  compare_pass = 1'b1;
  isolation_pass(stalled);
  if (sb_missing[stalled] == 0) $fatal(1, "pf_tb: the stalled context dropped nothing");
  for (int c = 0; c < 8; c++)
    if (c != stalled && sb_per_ctx[c] == 0) $fatal(1, "pf_tb: context %0d sent nothing", c);
endtask

`PF_TB_TEST("multi_context_isolation", 80000, test_isolation())
