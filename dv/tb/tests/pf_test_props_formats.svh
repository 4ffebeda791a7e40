// PROPERTIES ACROSS FORMATS
// Context 0 commits through every ordered pair of formats in mid frame, its
// share moving between 4 and 8 slots so that D changes with each restart,
// beside a DP-8-QAM context. Then each format takes full-scale input and a
// soft reset in traffic. The checkers bound into the engine run throughout.
// A global reset comes after at most six restarts, so that no run reaches the
// ninth generation, which generation_wrap covers.
task automatic props_start(int format);
  commit(1, cfg_format(FORMAT_8QAM, 1, 40));
  commit(0, cfg_format(format, 1, 40));
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  wait_cycles(300);
endtask

task automatic props_stop(bit soft_reset_done);
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(soft_reset_done);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  expect_counter(1, OFS_CNT_DROP, "CNT_DROP", 0);
  if (!soft_reset_done) expect_counter(0, OFS_CNT_RESET_DROP, "CNT_RESET_DROP", 0);
endtask

task automatic test_props_formats_soft_reset();
  int order[17] = '{0, 0, 1, 1, 2, 2, 3, 3, 0, 2, 0, 3, 1, 3, 2, 1, 0};
  int period = 40;
  int lost = 0;
  cfg_t cfg = cfg_format(order[0], 1, period);
  if (CONTEXTS < 2) $fatal(1, "pf_tb: %s needs two contexts", test_name);
  props_start(order[0]);

  // FORMAT PAIRS
  for (int i = 1; i < $size(order); i++) begin
    int groups = (i % 2 == 1) ? 2 : 1;
    if (i % 6 == 0) begin
      props_stop(1'b0);
      start_test();
      props_start(order[i-1]);
      cfg = active_cfg[0];
    end
    // The rate falls a round before a smaller share applies
    if (groups < cfg.groups) begin
      ch_slots[0] = 4 * groups;
      wait_cycles(2 * ROUND_SLOTS);
    end
    while (ch_symbol[0] % period < 8 || ch_symbol[0] % period >= 24) wait_cycles(1);
    cfg = cfg_format(order[i], groups, period);
    commit(0, cfg);
    ch_format[0] = order[i];
    ch_slots[0] = 4 * groups;
    wait_cycles(250);
  end
  props_stop(1'b0);

  // FULL SCALE AND SOFT RESET PER FORMAT
  foreach (FORMAT_ORDER[f]) begin
    start_test();
    props_start(FORMAT_ORDER[f]);
    ch_format[0] = FORMAT_ORDER[f];
    ch_source[0] = SOURCE_FULL_SCALE;
    wait_cycles(120);
    ch_source[0] = SOURCE_RANDOM;
    soft_reset(0);
    wait_cycles(200);
    props_stop(1'b1);
    lost += sb_missing[0];
  end
  $display("pf_tb: %s %0d beats checked, context 0 lost %0d beats to its soft resets", test_name, sb_checked, lost);
endtask

`PF_TB_TEST("props_formats_soft_reset", 40000, test_props_formats_soft_reset())
