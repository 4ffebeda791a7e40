// ADAPT_EN COMMIT AND GROUPS
// A commit that leaves the share unchanged keeps the context's groups. Context 1 shrinks from
// three groups to one before the traffic starts, which frees groups 2 and 3, so context 1 (group 1)
// and context 2 (groups 4 and 5) each sit beside a free group. Commits of adapt_en alone on both
// then land in traffic, and the group registers must read the same after each. Every beat is
// checked against the model, which knows nothing of groups.
localparam int GROUPS_COMMIT_BLOCKS = 700;

task automatic read_groups(output logic [31:0] owners, output logic [31:0] state);
  apb_read(REG_GROUP_OWNER, owners);
  apb_read(REG_GROUP_STATE, state);
endtask

task automatic adapt_en_commit_keeps(int ctx, int block, bit adapt_en);
  logic [31:0] owners, state;
  logic [31:0] owners_before, state_before;
  int restart_seq;
  int first;
  cfg_t cfg = active_cfg[ctx];
  wait_egress_block(ctx, block);
  read_groups(owners_before, state_before);
  restart_seq = sb_restart_seq[ctx];
  cfg.adapt_en = adapt_en;
  commit(ctx, cfg);
  read_groups(owners, state);
  epoch_start(ctx, first);
  $display("pf_tb: %s context %0d adapt_en %0d from block %0d, owners 0x%08h, state 0x%08h", test_name, ctx,
           adapt_en, first, owners, state);
  if (owners != owners_before || state != state_before)
    $fatal(1, "pf_tb: %s adapt_en commit on context %0d moved groups: owners 0x%08h to 0x%08h, state 0x%08h to 0x%08h",
           test_name, ctx, owners_before, owners, state_before, state);
  if (sb_restart_seq[ctx] != restart_seq) $fatal(1, "pf_tb: %s adapt_en commit restarted context %0d", test_name, ctx);
endtask

task automatic test_adapt_en_commit_groups();
  logic [31:0] owners, state;
  cfg_t cfg[3];
  if (CONTEXTS < 3) $fatal(1, "pf_tb: %s needs three contexts", test_name);

  // LAYOUT WITH A HOLE
  cfg[0] = cfg_format(FORMAT_8QAM, 1, 40);
  cfg[1] = cfg_format(FORMAT_QPSK, 3, 64);
  cfg[2] = cfg_format(FORMAT_16QAM, 2, 40);
  for (int c = 0; c < 3; c++) commit(c, cfg[c]);
  cfg[1].groups = 1;
  commit(1, cfg[1]);
  read_groups(owners, state);
  if (state[15:0] != 16'h0033)
    $fatal(1, "pf_tb: %s GROUP_STATE 0x%08h, expected groups 0, 1, 4 and 5 held", test_name, state);
  if (group_owner(owners, 0) != 0 || group_owner(owners, 1) != 1 || group_owner(owners, 4) != 2 ||
      group_owner(owners, 5) != 2)
    $fatal(1, "pf_tb: %s GROUP_OWNER 0x%08h, expected 0, 1, -, -, 2, 2", test_name, owners);

  // TRAFFIC
  truth_all_start();
  for (int c = 0; c < 3; c++) begin
    channel_start(c, 4 * cfg[c].groups, GROUPS_COMMIT_BLOCKS, SOURCE_RANDOM, c + 1);
    ch_turns[c] = (c % 2 == 0 ? 1.0 : -1.0) * 2.0e-4 * real'(c + 1);
  end

  // COMMITS OF ADAPT_EN ALONE
  adapt_en_commit_keeps(2, 200, 1'b0);
  adapt_en_commit_keeps(1, 250, 1'b0);
  adapt_en_commit_keeps(2, 400, 1'b1);
  adapt_en_commit_keeps(1, 450, 1'b1);

  drain_and_account();
  for (int c = 0; c < 3; c++) begin
    $display("pf_tb: %s context %0d %s, %0d beats, lock after %0d symbols, %0d bit errors in %0d bits", test_name, c,
             format_name(cfg[c].format), sb_per_ctx[c], sb_lock_symbols[c], ctx_errors[c], ctx_bits[c]);
    if (sb_per_ctx[c] != GROUPS_COMMIT_BLOCKS)
      $fatal(1, "pf_tb: %s context %0d sent %0d of %0d blocks", test_name, c, sb_per_ctx[c], GROUPS_COMMIT_BLOCKS);
    if (sb_lock_symbols[c] < 0 || sb_lock_lost[c] != 0)
      $fatal(1, "pf_tb: %s context %0d did not hold its lock", test_name, c);
    expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  end
  read_groups(owners, state);
  if (state[15:0] != 16'h0033) $fatal(1, "pf_tb: %s GROUP_STATE 0x%08h at the end", test_name, state);
endtask

`PF_TB_TEST("adapt_en_commit_groups", 60000, test_adapt_en_commit_groups())
