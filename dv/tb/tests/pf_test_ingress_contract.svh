// INGRESS ARRIVAL CONTRACT
// Beats are driven at exact calendar slots, 2 time units after the edge, after the channel
// thread has cleared TVALID. The slot of a testbench cycle comes from one ROUND read.
longint ingress_slot_cycle = 0;  // a cycle whose slot index is ingress_slot
int ingress_slot = 0;

task automatic ingress_edge();
  @(posedge clk_i);
  #2;
endtask

task automatic ingress_calendar();
  logic [31:0] value;
  longint start;
  wait_cycles(1);
  start = cycle;
  apb_read(REG_ROUND, value);
  ingress_slot_cycle = start + 2;  // the access phase of that read
  ingress_slot = int'(value[4:0]);
endtask

function automatic int ingress_slot_of(longint at);
  return int'(((longint'(ingress_slot) + at - ingress_slot_cycle) % ROUND_SLOTS + ROUND_SLOTS) % ROUND_SLOTS);
endfunction

task automatic ingress_until_slot(int slot);
  do ingress_edge(); while (ingress_slot_of(cycle) != slot);
endtask

// Groups held by the context, from GROUP_OWNER and GROUP_STATE
task automatic ingress_expect_groups(int ctx, logic [7:0] expected, string what);
  logic [31:0] owners;
  logic [31:0] state;
  logic [7:0] held = '0;
  apb_read(REG_GROUP_OWNER, owners);
  apb_read(REG_GROUP_STATE, state);
  for (int g = 0; g < GROUPS; g++) held[g] = state[g] && group_owner(owners, g) == ctx;
  if (held != expected)
    $fatal(1, "pf_tb: %s %s: context %0d holds groups 0x%02h, expected 0x%02h (GROUP_OWNER 0x%08h)", test_name,
           what, ctx, held, expected, owners);
endtask

task automatic ingress_beat(int ctx);
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = CTX_W'(ctx);
  s_axis_tdata_i = make_block(ctx);
endtask

// One beat in each listed cycle, counted from cycle "from"
task automatic ingress_send(int ctx, longint from, int offsets[$], string what);
  if (cycle >= from + longint'(offsets[0]))
    $fatal(1, "pf_tb: %s %s: first beat due in cycle %0d, already at %0d", test_name, what,
           from + longint'(offsets[0]), cycle);
  foreach (offsets[i]) begin
    while (cycle < from + longint'(offsets[i])) ingress_edge();
    ingress_beat(ctx);
  end
endtask

// Request with its access phase in slot 4, so it applies at the returned round start
task automatic ingress_request(int ctx, logic [31:0] control, output longint round_start);
  ingress_until_slot(2);
  round_start = cycle + ROUND_SLOTS - 2;
  apb_write(ctx_addr(ctx, OFS_CONTROL), control);
endtask

task automatic ingress_shadow(int ctx, cfg_t cfg);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(ctx, OFS_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
  apb_write(ctx_addr(ctx, OFS_STATUS), 32'h8);
endtask

task automatic ingress_commit_applied(int ctx, cfg_t cfg, bit restarts);
  logic [31:0] status;
  wait_applied(ctx, 0);
  apb_read(ctx_addr(ctx, OFS_STATUS), status);
  if (status[3]) $fatal(1, "pf_tb: %s context %0d commit of %0d groups rejected", test_name, ctx, cfg.groups);
  enter_epoch(ctx, cfg, restarts);
  check_epoch(ctx);
endtask

task automatic ingress_wait_seen(int ctx, int limit);
  int waited = 0;
  while (sb_next[ctx] != in_seq[ctx] && waited < limit) begin
    wait_cycles(8);
    waited += 8;
  end
endtask

task automatic ingress_expect(int ctx, logic [11:0] offset, string name, int expected, string what);
  logic [31:0] value;
  apb_read(ctx_addr(ctx, offset), value);
  if (int'(value[15:0]) != expected)
    $fatal(1, "pf_tb: %s %s: context %0d %s %0d, expected %0d", test_name, what, ctx, name, value[15:0], expected);
endtask

task automatic ingress_expect_status(int ctx, int bit_index, bit expected, string what);
  logic [31:0] value;
  apb_read(ctx_addr(ctx, OFS_STATUS), value);
  if (value[bit_index] != expected)
    $fatal(1, "pf_tb: %s %s: context %0d STATUS[%0d] %0d, expected %0d (STATUS 0x%02h)", test_name, what, ctx,
           bit_index, value[bit_index], expected, value[7:0]);
endtask

function automatic logic [7:0] ingress_run(int first, int count);
  logic [7:0] groups = '0;
  for (int i = 0; i < count; i++) groups[(first+i)%GROUPS] = 1'b1;
  return groups;
endfunction

// FIVE ADJACENT GROUPS
// The context holds the run of groups offset to offset+4, modulo 8. From an empty FIFO one beat
// arrives in the run's last slot, in the three free slots after it and in the next owned slot,
// where a block leaves as the fifth beat arrives. Wrapped runs are built by holding the low groups
// first, parking a filler context on the middle ones and growing to five.
task automatic five_groups_pass(int ctx, int offset);
  int filler = (ctx + 1) % CONTEXTS;
  logic [7:0] layout = ingress_run(offset, 5);
  string what = $sformatf("groups 0x%02h", layout);
  longint first;
  int offsets[$] = '{0, 1, 2, 3, 4};

  if (offset > 0 && offset < 4) commit(filler, random_cfg(offset));
  if (offset >= 4) begin
    commit(ctx, random_cfg(offset - 3));
    commit(filler, random_cfg(3));
  end
  commit(ctx, random_cfg(5));
  ingress_expect_groups(ctx, layout, what);
  channel_start(ctx, 0, 0, SOURCE_RANDOM, offset + 1);

  // The last slot of the run, at least a few cycles ahead
  ingress_calendar();
  first = cycle + 4;
  while (ingress_slot_of(first) % GROUPS != (offset + 4) % GROUPS) first++;
  what = $sformatf("%s, beats in slots %0d to %0d", what, ingress_slot_of(first), ingress_slot_of(first + 4));
  ingress_send(ctx, first, offsets, what);

  ingress_wait_seen(ctx, 400);
  ingress_expect(ctx, OFS_CNT_DROP, "CNT_DROP", 0, what);
  ingress_expect_status(ctx, 0, 1'b0, what);
  ingress_expect(ctx, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0, what);
  if (in_seq[ctx] != 5 || sb_next[ctx] != 5 || sb_per_ctx[ctx] != 5 || sb_missing[ctx] != 0)
    $fatal(1, "pf_tb: %s %s: context %0d delivered %0d of %0d accepted beats, next sequence number %0d", test_name,
           what, ctx, sb_per_ctx[ctx], in_seq[ctx], sb_next[ctx]);
  $display("pf_tb: %s context %0d %s passed", test_name, ctx, what);
endtask

// Every offset on the first and last context, and one offset on each context between
task automatic test_five_groups();
  bit first_pass = 1'b1;
  for (int c = 0; c < CONTEXTS; c++) begin
    for (int offset = 0; offset < GROUPS; offset++) begin
      if (c != 0 && c != CONTEXTS - 1 && offset != c % GROUPS) continue;
      if (!first_pass) start_test();
      first_pass = 1'b0;
      five_groups_pass(c, offset);
    end
  end
endtask

// BEAT IN THE FLUSH CYCLE
// Four beats arrive in slots 28 to 31, after the sample point, so the FIFO holds four blocks when
// the round starts. The fifth beat arrives in slot 0, the cycle that applies the flush.
// - soft reset on groups 1 to 4: no block leaves in slot 0, and the burst is one beat over
//   the share
// - soft reset on groups 0 to 4: the burst keeps the contract
// - commit to zero groups on groups 1 to 4: the context holds no groups from the round start
//   on, so the fifth beat is dropped, and the next beat after a commit of four groups takes
//   its sequence number
localparam int FLUSH_SOFT_RESET = 0;
localparam int FLUSH_SOFT_RESET_OWNED = 1;
localparam int FLUSH_DRAIN = 2;

task automatic flush_cycle_pass(int variant);
  int ctx = 0;
  int filler = 1;
  bit owned = variant == FLUSH_SOFT_RESET_OWNED;
  int groups = owned ? 5 : 4;
  logic [7:0] layout = owned ? ingress_run(0, 5) : ingress_run(1, 4);
  string names[3] = '{"soft reset, slot 0 not owned", "soft reset, slot 0 owned", "commit to zero groups"};
  string what = names[variant];
  int fill[$] = '{-4, -3, -2, -1};
  int last[$] = '{0};
  longint round_start;
  cfg_t cfg;
  int epoch_flush;
  int drops;

  if (!owned) commit(filler, random_cfg(1));
  commit(ctx, random_cfg(groups));
  ingress_expect_groups(ctx, layout, what);
  channel_start(ctx, 0, 0, SOURCE_RANDOM, variant + 1);
  ingress_calendar();

  // REQUEST
  cfg = active_cfg[ctx];
  if (variant == FLUSH_DRAIN) begin
    cfg.groups = 0;
    ingress_shadow(ctx, cfg);
    accepting[ctx] = 1'b0;
    prepare_epoch(ctx, cfg, 1'b1);
    ingress_request(ctx, 32'h1, round_start);
  end else begin
    prepare_epoch(ctx, cfg, 1'b1);
    soft_reset_seen[ctx] = 1'b1;
    ingress_request(ctx, 32'h2, round_start);
  end

  // BEATS
  if (variant == FLUSH_DRAIN) accepting[ctx] = 1'b1;
  ingress_send(ctx, round_start, fill, what);
  @(negedge clk_i);
  #1;
  if (variant == FLUSH_DRAIN) accepting[ctx] = 1'b0;
  ingress_send(ctx, round_start, last, what);

  if (variant == FLUSH_DRAIN) begin
    ingress_commit_applied(ctx, cfg, 1'b1);
  end else begin
    wait_applied(ctx, 1);
    enter_epoch(ctx, cfg, 1'b1);
    check_epoch(ctx);
    gen_floor[ctx] = gen_now[ctx];
  end
  epoch_flush = epoch_now[ctx];

  // COUNTS
  // The four queued blocks are flushed and counted. The fifth beat is kept with the next sequence
  // number, or counted as well when the context starts draining.
  drops = variant == FLUSH_DRAIN ? 5 : 4;
  ingress_expect(ctx, OFS_CNT_DROP, "CNT_DROP", drops, what);
  ingress_expect_status(ctx, 0, 1'b1, what);
  if (in_seq[ctx] != 9 - drops)
    $fatal(1, "pf_tb: %s %s: %0d beats numbered, expected %0d", test_name, what, in_seq[ctx], 9 - drops);

  if (variant == FLUSH_DRAIN) begin
    // DRAIN AND COMMIT AGAIN
    wait_live(ctx, 0, 1'b0, 1000);
    wait_cycles(ROUND_SLOTS);
    if (sb_per_ctx[ctx] != 0)
      $fatal(1, "pf_tb: %s %s: context %0d delivered %0d blocks while draining, last sequence number %0d",
             test_name, what, ctx, sb_per_ctx[ctx], sb_last_seq[ctx]);
    cfg.groups = 4;
    commit(ctx, cfg);
    ingress_expect_groups(ctx, layout, what);
    channel_start(ctx, 16, 1, SOURCE_RANDOM, variant + 11);
  end

  ingress_wait_seen(ctx, 400);
  if (sb_per_ctx[ctx] == 0 || sb_restart_seq[ctx] != 4)
    $fatal(1, "pf_tb: %s %s: context %0d delivered %0d blocks, first restart block seq %0d, expected seq 4",
           test_name, what, ctx, sb_per_ctx[ctx], sb_restart_seq[ctx]);
  if (sb_per_ctx[ctx] != in_seq[ctx] - 4 || sb_next[ctx] != in_seq[ctx] || sb_missing[ctx] != 4)
    $fatal(1, "pf_tb: %s %s: context %0d delivered %0d blocks up to seq %0d, expected %0d up to seq %0d", test_name,
           what, ctx, sb_per_ctx[ctx], sb_last_seq[ctx], in_seq[ctx] - 4, in_seq[ctx] - 1);
  if (variant != FLUSH_DRAIN && sb_last_epoch[ctx] != epoch_flush)
    $fatal(1, "pf_tb: %s %s: context %0d seq 4 came out in epoch %0d, expected %0d", test_name, what, ctx,
           sb_last_epoch[ctx], epoch_flush);
  ingress_expect(ctx, OFS_CNT_RESET_DROP, "CNT_RESET_DROP", 0, what);
  ingress_expect(ctx, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0, what);
  ingress_expect(ctx, OFS_CNT_DROP, "CNT_DROP", drops, what);
  $display("pf_tb: %s %s passed", test_name, what);
endtask

task automatic test_flush_cycle();
  for (int variant = FLUSH_SOFT_RESET; variant <= FLUSH_DRAIN; variant++) begin
    if (variant > 0) start_test();
    flush_cycle_pass(variant);
  end
endtask

// SHARE CHANGE
// A commit changes the share at the round start, cycle 0 of the patterns. Every window keeps the
// contract, the cycles of the first round after the change counted with the smaller share. The
// growing context holds three blocks at the change, keeps four groups' pace for that round and
// meets a full FIFO in slot 8 of the next, as a block leaves. The shrinking one meets it in slot
// 24 of its last round on five groups and holds four blocks at the change.
task automatic share_change_pass(int from_groups, int to_groups, int offsets[$], string what);
  int ctx = 0;
  longint round_start;
  cfg_t cfg;

  commit(ctx, random_cfg(from_groups));
  ingress_expect_groups(ctx, ingress_run(0, from_groups), what);
  channel_start(ctx, 0, 0, SOURCE_RANDOM, from_groups);
  ingress_calendar();

  cfg = active_cfg[ctx];
  cfg.groups = to_groups;
  ingress_shadow(ctx, cfg);
  prepare_epoch(ctx, cfg, 1'b1);
  ingress_request(ctx, 32'h1, round_start);
  ingress_send(ctx, round_start, offsets, what);

  // Read before the first block after a drop reaches egress, where the model would name it as
  // a content mismatch
  ingress_expect(ctx, OFS_CNT_DROP, "CNT_DROP", 0, what);
  ingress_expect_status(ctx, 0, 1'b0, what);
  ingress_commit_applied(ctx, cfg, 1'b1);
  ingress_expect_groups(ctx, ingress_run(0, to_groups), what);

  ingress_wait_seen(ctx, 400);
  ingress_expect(ctx, OFS_CNT_DROP, "CNT_DROP", 0, what);
  ingress_expect_status(ctx, 0, 1'b0, what);
  ingress_expect(ctx, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0, what);
  if (in_seq[ctx] != offsets.size() || sb_next[ctx] != in_seq[ctx] || sb_per_ctx[ctx] != in_seq[ctx] ||
      sb_missing[ctx] != 0)
    $fatal(1, "pf_tb: %s %s: context %0d delivered %0d of %0d beats, next sequence number %0d", test_name, what,
           ctx, sb_per_ctx[ctx], offsets.size(), sb_next[ctx]);
  $display("pf_tb: %s %s passed", test_name, what);
endtask

task automatic test_contract_share_change();
  int grow[$] = '{-20, -19, -18, -16, -14, -12, -10, -8, -6, -4, -2, 4, 8, 12, 16, 20, 24, 36, 37, 38, 39, 40};
  int shrink[$] = '{-12, -11, -10, -9, -8, -6, -4, -3, -1, 4, 8, 12};
  share_change_pass(4, 5, grow, "groups 0 to 3 grow to 0 to 4");
  start_test();
  share_change_pass(5, 4, shrink, "groups 0 to 4 shrink to 0 to 3");
endtask

`PF_TB_TEST("ingress_five_groups", 200000, test_five_groups())
`PF_TB_TEST("flush_cycle_beat", 40000, test_flush_cycle())
`PF_TB_TEST("contract_share_change", 40000, test_contract_share_change())
