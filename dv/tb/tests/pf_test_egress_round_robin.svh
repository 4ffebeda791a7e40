// EGRESS ROUND ROBIN
// The monitor predicts the beat of every cycle from the four egress rules. It counts the blocks
// of each queue, so it is only turned on while no block is on its way to a queue. While it is off
// after a global reset, no ready bit may be high with a block queued, because a rule-2 beat it does
// not see would leave its round-robin position behind.
bit rr_on = 1'b0;
int rr_queued[CONTEXTS];  // blocks in each queue
int rr_last = CONTEXTS - 1;  // context of the last rule-2 beat
logic [CONTEXTS-1:0] rr_ready_last = '0;
bit rr_first = 1'b1;  // no rule-2 cycle since the global reset
int rr_rule_cycles[1:4] = '{0, 0, 0, 0};
int rr_contested = 0;  // rule-2 cycles with two or more candidates
int rr_first_contested = 0;  // first rule-2 cycles after a reset with context 0 among several candidates

function automatic string rr_context_name(int ctx);
  return ctx < 0 ? "none" : $sformatf("context %0d", ctx);
endfunction

always @(negedge clk_i) begin
  if (!rst_ni) begin
    rr_last  = CONTEXTS - 1;
    rr_first = 1'b1;
  end else if (rr_on) begin
    automatic int owner = rule_owner(cycle);
    automatic int expected = -1;
    automatic int rule = 4;
    automatic logic [CONTEXTS-1:0] eligible;  // holds a block, ready in the cycle before
    automatic int candidates;
    automatic int seen = m_axis_tvalid_o ? int'(m_axis_tdest_o) : -1;
    for (int c = 0; c < CONTEXTS; c++) eligible[c] = rr_queued[c] > 0 && rr_ready_last[c];
    candidates = $countones(eligible);

    // PREDICTION
    if (owner >= 0 && eligible[owner]) begin
      expected = owner;
      rule = 1;
    end else if (candidates > 0) begin
      for (int step = 1; step <= CONTEXTS; step++) begin
        automatic int c = (rr_last + step) % CONTEXTS;
        if (eligible[c]) begin
          expected = c;
          break;
        end
      end
      rule = 2;
    end else if (owner >= 0 && rr_queued[owner] > 0) begin
      expected = owner;
      rule = 3;
    end
    if (seen != expected) begin
      $display("pf_tb: %s owner %0d, last rule-2 context %0d", test_name, owner, rr_last);
      $fatal(1, "pf_tb: %s cycle %0d rule %0d: expected %s, seen %s", test_name, cycle, rule,
             rr_context_name(expected), rr_context_name(seen));
    end

    // COUNTS
    rr_rule_cycles[rule]++;
    if (rule == 2) begin
      if (candidates > 1) rr_contested++;
      if (rr_first && candidates > 1 && eligible[0]) rr_first_contested++;
      rr_first = 1'b0;
      rr_last  = expected;
    end

    // TRANSFER
    if (seen >= 0 && m_axis_tready_i[seen]) rr_queued[seen]--;
  end
  rr_ready_last = m_axis_tready_i;
end

// Contexts and shares of one pass: context 0 and others, on free groups or on all eight
task automatic rr_choose(bit full, output int chosen[$], output int groups[CONTEXTS]);
  int spare[$];
  int most = CONTEXTS < GROUPS ? CONTEXTS : GROUPS;
  int total;
  int count;
  chosen.delete();
  for (int c = 0; c < CONTEXTS; c++) groups[c] = 0;
  if (!full && most == GROUPS) most--;
  for (int c = 1; c < CONTEXTS; c++) spare.push_back(c);
  chosen.push_back(0);
  count = $urandom_range(most, 2);
  repeat (count - 1) begin
    int pick = $urandom_range(spare.size() - 1, 0);
    chosen.push_back(spare[pick]);
    spare.delete(pick);
  end
  total = full ? GROUPS : $urandom_range(GROUPS - 1, chosen.size());
  foreach (chosen[i]) groups[chosen[i]] = 1;
  repeat (total - chosen.size()) begin
    int pick = $urandom_range(chosen.size() - 1, 0);
    groups[chosen[pick]]++;
  end
endtask

// Fills the queues with the ready bits low, then releases them with the monitor on
task automatic rr_window(int chosen[$], int groups[CONTEXTS], bit release_all, int seed);
  int sent[CONTEXTS];
  int waited = 0;
  bit busy;
  for (int c = 0; c < CONTEXTS; c++) sent[c] = 0;
  foreach (chosen[i]) begin
    automatic int c = chosen[i];
    sent[c] = release_all ? EGRESS_DEPTH : $urandom_range(EGRESS_DEPTH, 0);
    channel_start(c, 4 * groups[c], sent[c], SOURCE_RANDOM, seed + c);
  end
  while (!channels_idle()) wait_cycles(8);
  wait_cycles(256);

  // QUEUE CONTENTS
  for (int c = 0; c < CONTEXTS; c++) begin
    rr_queued[c] = seq_ahead(sb_next[c], in_seq[c]);
    if (rr_queued[c] != sent[c])
      $fatal(1, "pf_tb: %s context %0d queued %0d, sent %0d", test_name, c, rr_queued[c], sent[c]);
  end
  rr_on = 1'b1;
  wait_cycles(2);

  // RELEASE
  // Modes set at a falling edge take effect in the next cycle, so a release at edge n is first seen
  // as ready of the cycle before in cycle n + 2. With free groups that cycle has no owner, so its
  // rule-2 search finds every queue full.
  if (release_all) begin
    int edges = 0;
    do @(negedge clk_i); while (rule_owner(cycle + 2) >= 0 && ++edges < ROUND_SLOTS);
  end
  foreach (chosen[i]) begin
    automatic int c = chosen[i];
    sink_percent[c] = $urandom_range(90, 10);
    sink_mode[c] = release_all ? SINK_ALWAYS : SINK_RANDOM;
  end
  do begin
    busy = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) if (rr_queued[c] > 0) busy = 1'b1;
    if (busy) wait_cycles(1);
    if (++waited > 4000)
      $fatal(1, "pf_tb: %s queues not empty after %0d cycles", test_name, waited);
  end while (busy);
  wait_cycles(8);
  for (int c = 0; c < CONTEXTS; c++) sink_mode[c] = SINK_NEVER;
  wait_cycles(2);
  rr_on = 1'b0;
  for (int c = 0; c < CONTEXTS; c++)
    if (sb_next[c] != in_seq[c])
      mismatch(c, sb_next[c], "beats never seen", 0, in_seq[c], sb_next[c]);
endtask

// Passes alternate between free groups, so that some cycles have no owner, and all eight groups.
// The first window of a pass releases every full queue at once. A soft reset of one context with
// its queue empty comes halfway through, and the round robin goes on from where it was.
task automatic test_egress_round_robin();
  int passes = 6;
  int windows = 6;
  for (int pass = 0; pass < passes; pass++) begin
    int chosen[$];
    int groups[CONTEXTS];
    string layout = "";
    if (pass > 0) start_test();
    for (int c = 0; c < CONTEXTS; c++) sink_mode[c] = SINK_NEVER;
    rr_choose(pass % 2 == 1, chosen, groups);
    foreach (chosen[i]) begin
      commit(chosen[i], random_cfg(groups[chosen[i]]));
      layout = {layout, $sformatf(" %0d:%0d", chosen[i], groups[chosen[i]])};
    end
    rule_calendar();
    $display("pf_tb: %s pass %0d, context:groups%s", test_name, pass, layout);
    for (int window = 0; window < windows; window++) begin
      if (window == windows / 2) soft_reset(chosen[$urandom_range(chosen.size()-1, 0)]);
      rr_window(chosen, groups, window == 0, 64 * pass + 8 * window);
    end
    drain_and_account();
    for (int c = 0; c < CONTEXTS; c++) expect_counter(c, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  end

  $display("pf_tb: %s cycles by rule: 1 %0d, 2 %0d (%0d contested), 3 %0d, no beat %0d", test_name,
           rr_rule_cycles[1], rr_rule_cycles[2], rr_contested, rr_rule_cycles[3],
           rr_rule_cycles[4]);
  $display("pf_tb: %s first rule-2 cycle contested with context 0 in %0d of %0d passes", test_name,
           rr_first_contested, passes);
  for (int rule = 1; rule <= 3; rule++)
    if (rr_rule_cycles[rule] == 0)
      $fatal(1, "pf_tb: %s no cycle was decided by rule %0d", test_name, rule);
  if (rr_contested == 0)
    $fatal(1, "pf_tb: %s no rule-2 cycle had two or more candidates", test_name);
  if (rr_first_contested == 0)
    $fatal(1, "pf_tb: %s no first rule-2 cycle contested with context 0", test_name);
endtask

`PF_TB_TEST("egress_round_robin", 40000, test_egress_round_robin())
