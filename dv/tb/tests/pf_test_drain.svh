// DRAIN
// Context 0 drains with blocks queued behind a stalled sink, and its group stays reserved until
// they have left.
task automatic test_drain_disabled();
  logic [31:0] value;
  cfg_t cfg;
  int delivered;
  int overflow;
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);
  for (int c = 0; c < 8; c++) commit(c, random_cfg(1));
  for (int c = 0; c < 8; c++) channel_start(c, 4, 400, SOURCE_RANDOM, 1);
  wait_cycles(400);

  // FILL THE QUEUE
  sink_mode[0] = SINK_NEVER;
  ch_left[0] = 2;
  wait_cycles(200);
  delivered = sb_per_ctx[0];

  // DRAIN AND REJECT
  cfg = active_cfg[0];
  cfg.groups = 0;
  commit(0, cfg);
  apb_read(ctx_addr(0, OFS_LIVE), value);
  if (!value[0]) $fatal(1, "pf_tb: %s context 0 not draining with its queue full", test_name);
  apb_read(REG_GROUP_STATE, value);
  if (!value[8]) $fatal(1, "pf_tb: %s group 0 not reserved while draining (GROUP_STATE 0x%08h)", test_name, value);
  cfg = active_cfg[1];
  cfg.groups = 2;
  commit(1, cfg, 1'b1);
  apb_read(ctx_addr(0, OFS_LIVE), value);
  if (!value[0]) $fatal(1, "pf_tb: %s context 0 stopped draining before its sink was ready", test_name);
  if (sb_per_ctx[0] != delivered) $fatal(1, "pf_tb: %s context 0 delivered with its sink stalled", test_name);

  // RELEASE
  sink_mode[0] = SINK_ALWAYS;
  wait_live(0, 0, 1'b0, 2000);
  apb_read(ctx_addr(0, OFS_CNT_OVERFLOW), value);
  overflow = int'(value[15:0]);
  if (sb_per_ctx[0] + overflow != in_seq[0])
    $fatal(1, "pf_tb: %s drain ended with %0d of %0d blocks delivered and %0d dropped at egress", test_name,
           sb_per_ctx[0], in_seq[0], overflow);
  if (sb_per_ctx[0] == delivered) $fatal(1, "pf_tb: %s context 0 held no block", test_name);
  wait_cycles(ROUND_SLOTS);
  apb_read(REG_GROUP_STATE, value);
  if (value[0] || value[8]) $fatal(1, "pf_tb: %s group 0 not released (GROUP_STATE 0x%08h)", test_name, value);
  commit(1, cfg);
  apb_read(REG_GROUP_OWNER, value);
  if (group_owner(value, 0) != 1 || group_owner(value, 1) != 1)
    $fatal(1, "pf_tb: %s context 1 does not own groups 0 and 1 (GROUP_OWNER 0x%08h)", test_name, value);

  drain_and_account(1'b1);
  $display("pf_tb: %s context 0 delivered %0d queued blocks after its commit and dropped %0d", test_name,
           sb_per_ctx[0] - delivered, overflow);
  for (int c = 1; c < 8; c++) begin
    if (sb_missing[c] != 0) mismatch(c, in_seq[c], "missing beats", 0, 0, sb_missing[c]);
    expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  end
endtask

`PF_TB_TEST("drain_disabled", 40000, test_drain_disabled())
