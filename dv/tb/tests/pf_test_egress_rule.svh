// EGRESS RULE
// The changed egress rule selects the beat of cycle t from the queues and the
// ready bits of cycle t-1, and a beat transfers when the live ready bit of its
// TDEST is high. The monitor below checks at the ports that:
// - a context presented with its ready bit low in the cycle before is the
//   owner of the cycle (rule 3),
// - a beat that did not transfer is the next one its context presents, unless
//   that one is of a later generation,
// - with the probe on, no m_axis output follows m_axis_tready_i in the same
//   cycle. The probe inverts the ready bits a little after the falling edge and
//   puts them back before the rising edge, so no transfer changes.
bit rule_on = 1'b0;
bit rule_probe = 1'b0;
bit rule_live = 1'b0;  // judge rule 3 on the live ready bits, as the specification had it
int rule_latency = 0;
longint rule_slot_cycle = 0;  // a cycle whose slot index is rule_slot
int rule_slot = 0;
logic [31:0] rule_owners = '0;
logic [31:0] rule_groups = '0;
logic [CONTEXTS-1:0] rule_ready_last = '0;
bit rule_held_last = 1'b0;
bit rule_held[CONTEXTS];
logic [OUT_W+TUSER_W-1:0] rule_held_beat[CONTEXTS];
int rule_held_epoch[CONTEXTS];
int rule_fell[CONTEXTS];  // presented, ready high in the cycle before and low now
int rule_rose[CONTEXTS];  // presented and transferred with ready low in the cycle before
int rule_valid_falls = 0;  // TVALID fell after a beat that did not transfer
int rule_presented[CONTEXTS];  // presented with ready high, by cycle

// Slot index, LATENCY and group owners, read while no commit is pending
task automatic rule_calendar();
  logic [31:0] value;
  longint start;
  apb_read(REG_LATENCY, value);
  rule_latency = int'(value[7:0]);
  wait_cycles(1);
  start = cycle;
  apb_read(REG_ROUND, value);
  rule_slot_cycle = start + 2;  // the access phase of that read
  rule_slot = int'(value[4:0]);
  apb_read(REG_GROUP_OWNER, rule_owners);
  apb_read(REG_GROUP_STATE, rule_groups);
endtask

function automatic int rule_slot_of(longint at);
  return int'((longint'(rule_slot) + at - rule_slot_cycle) % ROUND_SLOTS + ROUND_SLOTS) % ROUND_SLOTS;
endfunction

function automatic int rule_owner(longint at);
  int group = rule_slot_of(at - rule_latency) % GROUPS;
  if (!rule_groups[group] && !rule_groups[8+group]) return -1;
  return int'(rule_owners[4*group+:4]);
endfunction

task automatic rule_start(bit probe);
  for (int c = 0; c < CONTEXTS; c++) begin
    rule_held[c] = 1'b0;
    rule_fell[c] = 0;
    rule_rose[c] = 0;
  end
  rule_valid_falls = 0;
  rule_held_last = 1'b0;
  void'($value$plusargs("rule_live=%d", rule_live));
  if (!$value$plusargs("rule_probe=%d", rule_probe)) rule_probe = probe;
  rule_calendar();
  rule_on = 1'b1;
endtask

always @(negedge clk_i) begin
  if (rst_ni && rule_on) begin
    automatic logic [CONTEXTS-1:0] ready = m_axis_tready_i;
    automatic logic [OUT_W+TUSER_W-1:0] beat = {m_axis_tdata_o, m_axis_tuser_o};
    automatic int c = int'(m_axis_tdest_o);
    automatic bit probe_valid = m_axis_tvalid_o;
    automatic logic [CTX_W-1:0] probe_dest = m_axis_tdest_o;
    if (m_axis_tvalid_o && c < CONTEXTS) begin
      automatic int epoch = int'(m_axis_tuser_o[LLR_COUNT_W+SEQ_W+:EPOCH_W]);
      automatic bit chosen_ready = rule_live ? ready[c] : rule_ready_last[c];
      if (!chosen_ready && rule_owner(cycle) != c)
        $fatal(1, "pf_tb: %s cycle %0d: context %0d presented with ready low, owner %0d", test_name, cycle, c,
               rule_owner(cycle));
      if (rule_held[c] && beat != rule_held_beat[c] && epoch_gen[c][rule_held_epoch[c]] == epoch_gen[c][epoch])
        $fatal(1, "pf_tb: %s cycle %0d: context %0d moved past a beat that did not transfer", test_name, cycle, c);
      rule_held[c] = !ready[c];
      rule_held_beat[c] = beat;
      rule_held_epoch[c] = epoch;
      if (rule_ready_last[c] && !ready[c]) rule_fell[c]++;
      if (!rule_ready_last[c] && ready[c]) rule_rose[c]++;
    end
    if (rule_held_last && !m_axis_tvalid_o) rule_valid_falls++;
    rule_held_last = m_axis_tvalid_o && c < CONTEXTS && !ready[c];
    rule_ready_last = ready;

    // COMBINATIONAL PROBE
    if (rule_probe) begin
      #1;
      m_axis_tready_i = ~ready;
      #1;
      if (m_axis_tvalid_o != probe_valid || (probe_valid && ({m_axis_tdata_o, m_axis_tuser_o} != beat ||
                                                              m_axis_tdest_o != probe_dest)))
        $fatal(1, "pf_tb: %s cycle %0d: m_axis outputs follow m_axis_tready_i in the same cycle", test_name,
               cycle);
      #1;
      m_axis_tready_i = ready;
    end
  end
end

// Ready falls in the cycle after the selection, at toggle periods of 1 to 4
// cycles, beside an always-ready context
task automatic test_egress_ready_fall();
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_TOGGLE;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  rule_start(1'b1);
  // Every offset of the toggle against the calendar, because the owned
  // cycles of one group fall at one phase of each period
  for (int period = 1; period <= 4; period++) begin
    sink_period[0] = period;
    for (int phase = 0; phase < 2 * period; phase++) begin
      sink_phase[0] = phase;
      wait_cycles(100);
    end
  end
  sink_phase[0] = 0;
  rule_on = 1'b0;
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(1'b1);
  if (rule_fell[0] == 0) $fatal(1, "pf_tb: %s ready never fell after a selection", test_name);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  $display("pf_tb: %s ready fell after %0d selections, context 0 dropped %0d at egress", test_name,
           rule_fell[0], sb_missing[0]);
endtask

// Ready rises in the cycle after the selection: first with the other
// context's queue empty, so the owner transfers by rule 3, then with the other
// context always ready and holding blocks, so it takes the cycle. Ready is low
// for one cycle in eight, at each phase in turn, so that one phase puts the
// low cycle just before each owned cycle.
task automatic test_egress_ready_rise();
  int alone;
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_PULSE;
  sink_period[0] = 8;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  rule_start(1'b1);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    wait_cycles(100);
  end
  alone = rule_rose[0];
  if (alone == 0) $fatal(1, "pf_tb: %s owner never transferred with ready risen after the selection", test_name);

  // The other context backs up behind a stall before each phase
  sink_mode[1] = SINK_STALL;
  channel_start(1, 4, 1 << 20, SOURCE_RANDOM, 2);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    sink_stall_from[1] = cycle;
    sink_stall_to[1] = cycle + 40;
    wait_cycles(100);
  end
  rule_on = 1'b0;
  for (int c = 0; c < 2; c++) ch_left[c] = 0;
  drain_and_account(1'b1);
  $display("pf_tb: %s %0d transfers on a risen ready alone, %0d beside the other context", test_name, alone,
           rule_rose[0] - alone);
endtask

// A 4-slot context whose ready toggles at every period from 1 to 8 beside a
// 28-slot context that is always ready and never drops
task automatic test_egress_4_28();
  commit(0, random_cfg(1));
  commit(1, random_cfg(7));
  sink_mode[0] = SINK_TOGGLE;
  sink_period[0] = 1;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM);
  channel_start(1, 28, 1 << 20, SOURCE_RANDOM);
  rule_start(1'b1);
  for (int period = 1; period <= 8; period++) begin
    sink_period[0] = period;
    wait_cycles(320);
  end
  rule_on = 1'b0;
  ch_left[0] = 0;
  ch_left[1] = 0;
  drain_and_account(1'b1);
  expect_counter(1, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  if (sb_missing[1] != 0) mismatch(1, in_seq[1], "missing beats", 0, 0, sb_missing[1]);
  for (int c = 0; c < 2; c++) expect_counter(c, OFS_CNT_DROP, "CNT_DROP", 0);
  $display("pf_tb: %s checked %0d and %0d beats, context 0 dropped %0d at egress", test_name, sb_per_ctx[0],
           sb_per_ctx[1], sb_missing[0]);
endtask

// Soft reset of a context whose head beat is presented. Context 0's queue is
// full behind a stalled sink, the soft reset is requested in slot 12 and
// applies at the next round start, and the sink turns ready at an offset of
// -8 to +8 cycles from that start. Every beat must be delivered or counted,
// never both, and no later beat may be skipped uncounted.
task automatic test_egress_soft_reset_presented();
  for (int offset = -8; offset <= 8; offset++) begin
    longint apply;
    bit presented = 1'b0;
    if (offset > -8) start_test();
    commit(0, random_cfg(1));
    sink_mode[0] = SINK_NEVER;
    channel_start(0, 4, 8, SOURCE_RANDOM, offset + 9);
    wait_cycles(300);
    rule_start(1'b1);
    while (rule_slot_of(cycle + 2) != 12) wait_cycles(1);
    apply = cycle + 2 + (ROUND_SLOTS - 12);
    sink_mode[0] = SINK_STALL;
    sink_stall_from[0] = 0;
    sink_stall_to[0] = apply + offset;
    fork
      soft_reset(0);
      begin
        while (cycle < apply + 2) begin
          @(negedge clk_i);
          if (cycle >= apply - 1 && m_axis_tvalid_o && m_axis_tdest_o == 0 && m_axis_tready_i[0]) presented = 1'b1;
        end
      end
    join
    if (presented) u_cover.event_seen(u_cover.EV_SOFT_RESET_PRESENTED);
    channel_start(0, 4, 6, SOURCE_RANDOM, offset + 30);
    wait_cycles(200);
    rule_on = 1'b0;
    drain_and_account(1'b1);
    $display("pf_tb: %s ready at offset %0d: %0d delivered, %0d counted as lost", test_name, offset,
             sb_per_ctx[0], sb_missing[0]);
  end
endtask

// Full calendar with every sink always ready: no overflow, and the bound
// egress checker sees every owned cycle with a held block transfer
task automatic test_egress_full_calendar(int contexts);
  if (CONTEXTS < contexts) $fatal(1, "pf_tb: %s needs %0d contexts", test_name, contexts);
  for (int c = 0; c < contexts; c++) commit(c, random_cfg(8 / contexts));
  rule_start(1'b0);
  for (int c = 0; c < contexts; c++) channel_start(c, 32 / contexts, 1200 / contexts, SOURCE_RANDOM, c + 1);
  drain_and_account();
  rule_on = 1'b0;
  for (int c = 0; c < contexts; c++) expect_counter(c, OFS_CNT_OVERFLOW, "CNT_OVERFLOW", 0);
  $display("pf_tb: %s %0d beats checked", test_name, sb_checked);
endtask

// TVALID falls without a transfer: context 0's ready drops for one cycle in
// every eight, at each phase in turn, beside a context that underruns
task automatic test_egress_valid_fall();
  commit(0, random_cfg(1));
  commit(1, random_cfg(1));
  sink_mode[0] = SINK_PULSE;
  sink_period[0] = 8;
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  rule_start(1'b1);
  for (int phase = 0; phase < 8; phase++) begin
    sink_phase[0] = phase;
    wait_cycles(200);
  end
  rule_on = 1'b0;
  ch_left[0] = 0;
  drain_and_account(1'b1);
  if (rule_valid_falls == 0) $fatal(1, "pf_tb: %s TVALID never fell after a beat that did not transfer", test_name);
  $display("pf_tb: %s TVALID fell %0d times without a transfer", test_name, rule_valid_falls);
endtask

`PF_TB_TEST("egress_ready_fall", 40000, test_egress_ready_fall())
`PF_TB_TEST("egress_ready_rise", 40000, test_egress_ready_rise())
`PF_TB_TEST("egress_4_28", 40000, test_egress_4_28())
`PF_TB_TEST("egress_soft_reset_presented", 30000, test_egress_soft_reset_presented())
`PF_TB_TEST("egress_full_calendar_1", 40000, test_egress_full_calendar(1))
`PF_TB_TEST("egress_full_calendar_8", 40000, test_egress_full_calendar(8))
`PF_TB_TEST("egress_valid_fall", 40000, test_egress_valid_fall())
