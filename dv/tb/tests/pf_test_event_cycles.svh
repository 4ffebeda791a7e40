// EVENT CYCLES OF THE FLAGS AND COUNTERS
// Every event is placed at a known cycle t, from the calendar or from the ports, and the register
// is read back to back around it. A read whose access phase is in cycle t + d must return the old
// value and one in cycle t + d + 1 the new one. Two trains of opposite parity give both cycles.
// Drives change 2 time units after the edge, after the channel thread has cleared TVALID.
typedef struct {
  logic [11:0] addr;
  longint at;  // cycle of the access phase
  logic [31:0] data;
} event_read_t;

event_read_t event_log[$];
longint event_slot_cycle = 0;  // a cycle whose slot index is event_slot
int event_slot = 0;
logic [31:0] event_owned[CONTEXTS];  // slots of the context's groups
longint event_issue[CONTEXTS][int];  // issue cycle by sequence number
longint event_transfers[CONTEXTS][$];
int event_lock_seq[CONTEXTS];  // first transferred block with TUSER lock, -1 before one
bit event_irq[longint];
bit event_watch = 1'b0;
int event_failures = 0;
int event_row_delay[string];
bit event_covered[string][int];  // offsets from t of the reads checked in each row

// MONITORS
always @(negedge clk_i) begin
  if (event_watch && rst_ni) begin
    automatic int c = int'(m_axis_tdest_o);
    event_irq[longint'(cycle)] = irq_o;
    if (m_axis_tvalid_o && c < CONTEXTS && m_axis_tready_i[c]) begin
      event_transfers[c].push_back(longint'(cycle));
      if (m_axis_tuser_o[LLR_COUNT_W+SEQ_W+EPOCH_W] && event_lock_seq[c] < 0)
        event_lock_seq[c] = int'(m_axis_tuser_o[LLR_COUNT_W+:SEQ_W]);
    end
  end
end

// CALENDAR
task automatic event_edge();
  @(posedge clk_i);
  #2;
endtask

task automatic event_until(longint at);
  if (longint'(cycle) >= at)
    $fatal(1, "pf_tb: %s cycle %0d is due, already at cycle %0d", test_name, at, cycle);
  while (longint'(cycle) < at) event_edge();
endtask

function automatic int event_slot_of(longint at);
  return int'(((longint'(event_slot) + at - event_slot_cycle) % ROUND_SLOTS + ROUND_SLOTS) % ROUND_SLOTS);
endfunction

// First cycle at or after FROM in the slot
function automatic longint event_next(longint from, int slot);
  longint at = from;
  while (event_slot_of(at) != slot) at++;
  return at;
endfunction

// First slot of the context after cycle AT, where a beat that arrives at AT to an empty FIFO is issued
function automatic longint event_next_owned(int ctx, longint at);
  longint issue = at + 1;
  if (event_owned[ctx] == 0) $fatal(1, "pf_tb: %s context %0d holds no slots", test_name, ctx);
  while (!event_owned[ctx][event_slot_of(issue)]) issue++;
  return issue;
endfunction

function automatic logic [31:0] event_group_slots(int group);
  logic [31:0] slots = '0;
  for (int s = group; s < ROUND_SLOTS; s += GROUPS) slots[s] = 1'b1;
  return slots;
endfunction

// TIMED ACCESSES
// Reads with their access phases at FIRST, FIRST + 2 and so on, one address per read
task automatic event_reads(logic [11:0] addrs[$], longint first);
  event_until(first - 1);
  foreach (addrs[i]) begin
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = addrs[i];
    pwdata_i = '0;
    pstrb_i = '0;
    event_edge();
    penable_i = 1'b1;
    @(negedge clk_i);
    if (!pready_o || pslverr_o)
      $fatal(1, "pf_tb: %s read 0x%03h in cycle %0d not taken (PREADY %0d, PSLVERR %0d)", test_name,
             addrs[i], cycle, pready_o, pslverr_o);
    event_log.push_back('{addrs[i], longint'(cycle), prdata_o});
    event_edge();
  end
  psel_i = 1'b0;
  penable_i = 1'b0;
endtask

function automatic void event_repeat(ref logic [11:0] addrs[$], input logic [11:0] addr, input int count);
  repeat (count) addrs.push_back(addr);
endfunction

task automatic event_write_at(logic [11:0] addr, logic [31:0] data, longint access);
  event_until(access - 1);
  psel_i = 1'b1;
  penable_i = 1'b0;
  pwrite_i = 1'b1;
  paddr_i = addr;
  pwdata_i = data;
  pstrb_i = 4'hF;
  event_edge();
  penable_i = 1'b1;
  @(negedge clk_i);
  if (!pready_o || pslverr_o)
    $fatal(1, "pf_tb: %s write 0x%03h in cycle %0d not taken (PREADY %0d, PSLVERR %0d)", test_name, addr,
           cycle, pready_o, pslverr_o);
  event_edge();
  psel_i = 1'b0;
  penable_i = 1'b0;
  pwrite_i = 1'b0;
  pwdata_i = '0;
  pstrb_i = '0;
endtask

// Request whose access phase is in slot 12, so it applies at the returned round start
task automatic event_request(int ctx, logic [31:0] control, output longint round_start);
  longint access = event_next(longint'(cycle) + 4, 12);
  round_start = event_next(access + 1, 0);
  event_write_at(ctx_addr(ctx, OFS_CONTROL), control, access);
endtask

task automatic event_beat(int ctx, int dest, longint at);
  event_until(at);
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = CTX_W'(dest);
  s_axis_tdata_i = (dest < CONTEXTS && accepting[dest]) ? make_block(dest) : '0;
  if (dest < CONTEXTS && accepting[dest]) event_issue[dest][in_seq[dest]] = event_next_owned(dest, at);
endtask

task automatic event_calendar();
  logic [11:0] addrs[$] = '{REG_ROUND};
  event_log.delete();
  event_reads(addrs, longint'(cycle) + 3);
  event_slot_cycle = event_log[0].at;
  event_slot = int'(event_log[0].data[4:0]);
  event_log.delete();
endtask

// CHECK
// Each read of ADDR must show BASE plus the events of EVENTS that its cycle can see, a flag
// showing any. BASE below 0 takes the first read as the base.
function automatic void event_expect(string row, logic [11:0] addr, int lsb, int width, bit flag,
                                     longint events[$], int delay, int base = -1);
  logic [31:0] field_mask = width >= 32 ? '1 : (32'h1 << width) - 1;
  string trace = "";
  bit failed = 1'b0;
  bit first = 1'b1;
  longint base_value = base;
  event_row_delay[row] = delay;
  foreach (event_log[i]) begin
    automatic longint seen = longint'((event_log[i].data >> lsb) & field_mask);
    automatic longint expected;
    automatic int visible = 0;
    if (event_log[i].addr != addr) continue;
    foreach (events[e]) if (events[e] + delay + 1 <= event_log[i].at) visible++;
    if (first && base < 0) base_value = seen - longint'(visible);
    first = 1'b0;
    expected = flag ? longint'(base_value != 0 || visible != 0) : (base_value + visible) & longint'(field_mask);
    if (events.size() != 0) begin
      trace = {trace, $sformatf(" t%s%0d:%0d", event_log[i].at >= events[0] ? "+" : "",
                                event_log[i].at - events[0], seen)};
      foreach (events[e]) event_covered[row][int'(event_log[i].at - events[e])] = 1'b1;
    end
    if (seen != expected) failed = 1'b1;
  end
  if (first) begin
    $display("pf_tb: %s %s: no read of 0x%03h was made", test_name, row, addr);
    event_failures++;
    return;
  end
  if (events.size() == 0) begin
    $display("pf_tb: %s %s: no event was seen", test_name, row);
    event_failures++;
    return;
  end
  if (failed) begin
    $display("pf_tb: %s MISMATCH %s: event in cycle t = %0d, expected from t+%0d, 0x%03h[%0d +: %0d] at offset:value%s",
             test_name, row, events[0], delay + 1, addr, lsb, width, trace);
    event_failures++;
  end else begin
    $display("pf_tb: %s %s: t = %0d, reads%s", test_name, row, events[0], trace);
  end
endfunction

// irq_o in each cycle of FROM to TO follows IRQ_PENDING of the cycle before, non-zero from VISIBLE
function automatic void event_expect_irq(string row, longint from, longint to, longint visible);
  for (longint c = from; c <= to; c++) begin
    if (!event_irq.exists(c)) begin
      $display("pf_tb: %s %s: irq_o not sampled in cycle %0d", test_name, row, c);
      event_failures++;
      return;
    end
    if (event_irq[c] != (c >= visible + 1)) begin
      $display("pf_tb: %s MISMATCH %s: irq_o %0d in cycle %0d, IRQ_PENDING non-zero from cycle %0d",
               test_name, row, event_irq[c], c, visible);
      event_failures++;
      return;
    end
  end
endfunction

// ROWS
// A beat for a context without groups. The IRQ_PENDING train also checks irq_o.
task automatic event_drop_row(int ctx);
  logic [11:0] regs[3] = '{ctx_addr(ctx, OFS_CNT_DROP), ctx_addr(ctx, OFS_STATUS), REG_IRQ_PENDING};
  apb_write(ctx_addr(ctx, OFS_IRQ_MASK), 32'h1);
  foreach (regs[r]) begin
    for (int parity = 0; parity < 2; parity++) begin
      logic [11:0] addrs[$];
      longint beat;
      longint events[$];
      apb_write(ctx_addr(ctx, OFS_STATUS), 32'hFF);
      wait_cycles(4);
      beat = longint'(cycle) + 8;
      events.push_back(beat);
      event_log.delete();
      event_irq.delete();
      event_repeat(addrs, regs[r], 5);
      fork
        event_beat(ctx, ctx, beat);
        event_reads(addrs, beat - 2 + parity);
      join
      case (r)
        0: event_expect("ingress drop CNT_DROP", regs[r], 0, 16, 1'b0, events, 1);
        1: event_expect("ingress drop STATUS[0]", regs[r], 0, 1, 1'b1, events, 1, 0);
        default: begin
          event_expect("ingress drop IRQ_PENDING", regs[r], ctx, 1, 1'b1, events, 1, 0);
          wait_cycles(4);
          event_expect_irq("ingress drop irq_o", beat - 2, beat + 8, beat + 2);
        end
      endcase
    end
  end
  apb_write(ctx_addr(ctx, OFS_IRQ_MASK), 32'h0);
  apb_write(ctx_addr(ctx, OFS_STATUS), 32'hFF);
endtask

// A beat whose TDEST is at or above CONTEXTS
task automatic event_bad_tdest_row();
  logic [11:0] regs[2] = '{REG_BAD_TDEST_COUNT, REG_GLOBAL_STATUS};
  foreach (regs[r]) begin
    for (int parity = 0; parity < 2; parity++) begin
      logic [11:0] addrs[$];
      longint beat;
      longint events[$];
      apb_write(REG_GLOBAL_STATUS, 32'h1);
      wait_cycles(4);
      beat = longint'(cycle) + 8;
      events.push_back(beat);
      event_log.delete();
      event_repeat(addrs, regs[r], 5);
      fork
        event_beat(0, CONTEXTS, beat);
        event_reads(addrs, beat - 2 + parity);
      join
      if (r == 0) event_expect("bad TDEST BAD_TDEST_COUNT", regs[r], 0, 16, 1'b0, events, 1);
      else event_expect("bad TDEST GLOBAL_STATUS[0]", regs[r], 0, 1, 1'b1, events, 1, 0);
    end
  end
  apb_write(REG_GLOBAL_STATUS, 32'h1);
endtask

// A commit of one group to a context without groups. Its first owned slot follows the round start
// that applies the commit, and every owned slot after it counts, as the FIFO stays empty.
task automatic event_underrun_row(int ctx, int group, int first_offset);
  cfg_t cfg = random_cfg(1);
  logic [11:0] addrs[$];
  longint round_start;
  longint events[$];
  logic [31:0] status;
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(ctx, OFS_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
  apb_write(ctx_addr(ctx, OFS_STATUS), 32'hFF);
  prepare_epoch(ctx, cfg, 1'b1);
  event_log.delete();
  event_request(ctx, 32'h1, round_start);
  event_repeat(addrs, ctx_addr(ctx, OFS_CNT_UNDERRUN), 16);
  event_reads(addrs, round_start + first_offset);
  for (longint c = round_start; c < round_start + 2 * ROUND_SLOTS; c++)
    if (event_slot_of(c) % GROUPS == group) events.push_back(c);
  $display("pf_tb: %s context %0d takes group %0d at the round start in cycle %0d", test_name, ctx, group,
           round_start);
  event_expect("underrun CNT_UNDERRUN", addrs[0], 0, 16, 1'b0, events, 1, 0);

  wait_applied(ctx, 0);
  apb_read(ctx_addr(ctx, OFS_STATUS), status);
  if (status[3]) $fatal(1, "pf_tb: %s context %0d commit of one group rejected", test_name, ctx);
  enter_epoch(ctx, cfg, 1'b1);
  check_epoch(ctx);
  accepting[ctx] = 1'b1;
  event_owned[ctx] = event_group_slots(group);
  event_group_check(ctx, group);
endtask

task automatic event_group_check(int ctx, int group);
  logic [31:0] owners;
  logic [31:0] state;
  apb_read(REG_GROUP_OWNER, owners);
  apb_read(REG_GROUP_STATE, state);
  if (!state[group] || group_owner(owners, group) != ctx)
    $fatal(1, "pf_tb: %s context %0d does not hold group %0d (GROUP_OWNER 0x%08h, GROUP_STATE 0x%04h)", test_name,
           ctx, group, owners, state[15:0]);
endtask

// A pilot period of 30 is illegal, so the commit is rejected at the round start
task automatic event_reject_row(int ctx);
  cfg_t cfg = cfg_default();
  cfg.groups = 1;
  cfg.pilot_period = 30;
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(ctx, OFS_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
  for (int parity = 0; parity < 2; parity++) begin
    logic [11:0] addrs[$];
    longint round_start;
    longint events[$];
    apb_write(ctx_addr(ctx, OFS_STATUS), 32'hFF);
    event_log.delete();
    event_request(ctx, 32'h1, round_start);
    events.push_back(round_start);
    event_repeat(addrs, ctx_addr(ctx, OFS_STATUS), 5);
    event_reads(addrs, round_start - 2 + parity);
    event_expect("commit rejected STATUS[3]", addrs[0], 3, 1, 1'b1, events, 1, 0);
    wait_applied(ctx, 0);
  end
  apb_write(ctx_addr(ctx, OFS_STATUS), 32'hFF);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(ctx, OFS_CFG0 + 12'(4 * i)), cfg_reset(i));
  check_epoch(ctx);
endtask

// A lone block to an empty egress queue with its ready bit high, so it transfers in the first
// cycle it is held. Returns the cycles from issue to transfer.
task automatic event_transfer_row(int ctx, output int latency);
  latency = -1;
  for (int parity = -1; parity < 2; parity++) begin
    logic [11:0] addrs[$];
    longint arrival = event_next(longint'(cycle) + 8, 2);
    longint issue;
    longint events[$];
    int seq = in_seq[ctx];
    event_transfers[ctx].delete();
    event_log.delete();
    event_beat(ctx, ctx, arrival);
    issue = event_issue[ctx][seq];

    // SCOUT
    // The first block gives the latency the other two read around.
    if (parity < 0) begin
      wait_cycles(4 * ROUND_SLOTS);
      if (event_transfers[ctx].size() != 1)
        $fatal(1, "pf_tb: %s context %0d: %0d transfers of a lone block", test_name, ctx,
               event_transfers[ctx].size());
      latency = int'(event_transfers[ctx][0] - issue);
      $display("pf_tb: %s block issued in cycle %0d transferred in cycle %0d", test_name, issue,
               event_transfers[ctx][0]);
      continue;
    end

    event_repeat(addrs, ctx_addr(ctx, OFS_CNT_BLOCKS), 5);
    event_reads(addrs, issue + latency + 2 - 2 + parity);
    wait_cycles(2 * ROUND_SLOTS);
    events = event_transfers[ctx];
    event_expect("transfer CNT_BLOCKS", addrs[0], 0, 32, 1'b0, events, 2);
  end
endtask

// The sink holds the context's ready bit low. Four blocks fill its egress queue and the next two
// find it full. Two beats then wait in the FIFO for the soft reset that flushes them, and the four
// held blocks are dropped at the head one per cycle after the reset reaches the egress queues.
task automatic event_overflow_reset_row(int ctx, int group, int parity, int latency);
  logic [11:0] addrs[$];
  longint start = event_next(longint'(cycle) + 8, group + 1);
  longint arrivals[$] = '{start, start + 8, start + 16, start + 24, start + 40, start + 72};
  longint overflows[$];
  longint flushes[$];
  longint drops[$];
  longint round_start;
  longint access;
  int seq = in_seq[ctx];
  sink_mode[ctx] = SINK_NEVER;
  wait_cycles(2);

  // OVERFLOW
  // A block is written to the queue in the cycle before the one in which it is first held.
  for (int i = 4; i < 6; i++) overflows.push_back(event_next_owned(ctx, arrivals[i]) + longint'(latency) - 1);
  event_log.delete();
  event_repeat(addrs, ctx_addr(ctx, OFS_CNT_OVERFLOW), 4);
  fork
    foreach (arrivals[i]) event_beat(ctx, ctx, arrivals[i]);
    begin
      event_reads(addrs, overflows[0]);
      event_reads(addrs, overflows[1] + 1);
    end
  join
  event_expect("egress overflow CNT_OVERFLOW", addrs[0], 0, 16, 1'b0, overflows, 2);
  wait_cycles(2 * ROUND_SLOTS);

  // SOFT RESET
  prepare_epoch(ctx, active_cfg[ctx], 1'b1);
  soft_reset_seen[ctx] = 1'b1;
  access = event_next(longint'(cycle) + 4, 12);
  round_start = event_next(access + 1, 0);
  flushes = '{round_start, round_start};
  for (int i = 1; i <= EGRESS_DEPTH; i++) drops.push_back(round_start + i);
  event_log.delete();
  addrs.delete();
  event_repeat(addrs, ctx_addr(ctx, OFS_CNT_DROP), 3 - parity);
  event_repeat(addrs, ctx_addr(ctx, OFS_CNT_RESET_DROP), 4);
  fork
    event_write_at(ctx_addr(ctx, OFS_CONTROL), 32'h2, access);
    begin
      event_beat(ctx, ctx, round_start - 6);
      event_beat(ctx, ctx, round_start - 5);
    end
    event_reads(addrs, round_start - 2 + parity);
  join
  event_expect("flush CNT_DROP", addrs[0], 0, 16, 1'b0, flushes, 1);
  event_expect("reset drop CNT_RESET_DROP", addrs[$], 0, 16, 1'b0, drops, 2);
  wait_applied(ctx, 1);
  enter_epoch(ctx, active_cfg[ctx], 1'b1);
  check_epoch(ctx);
  gen_floor[ctx] = gen_now[ctx];
  sink_mode[ctx] = SINK_ALWAYS;
endtask

// Two contexts get the same random stream with pilots, one beat per period of eight cycles, so
// each block is issued in the first owned slot after its beat and both lock in the same block.
// STATUS of the two is read in turn, which puts the reads of the first at offsets 4k from its
// blocks' issue cycles and those of the second at 4k + 1.
task automatic event_lock_row(int first_ctx, int first_group);
  int blocks = (16 * 40) / int'(P) + 4;
  int ctxs[2] = '{first_ctx, first_ctx + 1};
  longint start;
  logic [11:0] addrs[$];
  for (int i = 0; i < 2; i++) begin
    cfg_t cfg = random_cfg(1);
    cfg.pilot_period = 40;
    commit(ctxs[i], cfg);
    event_owned[ctxs[i]] = event_group_slots(first_group + i);
    event_group_check(ctxs[i], first_group + i);
    channel_start(ctxs[i], 0, 0, SOURCE_RANDOM, 5);
    apb_write(ctx_addr(ctxs[i], OFS_STATUS), 32'hFF);
    event_lock_seq[ctxs[i]] = -1;
  end
  ch_rng[ctxs[1]] = ch_rng[ctxs[0]];

  start = event_next(longint'(cycle) + 8, first_group + 1);
  for (int k = 0; k < 2 * blocks + 12; k++) begin
    addrs.push_back(ctx_addr(ctxs[0], OFS_STATUS));
    addrs.push_back(ctx_addr(ctxs[1], OFS_STATUS));
  end
  event_log.delete();
  fork
    for (int k = 0; k < blocks; k++) begin
      event_beat(ctxs[0], ctxs[0], start + 8 * k);
      event_beat(ctxs[1], ctxs[1], start + 8 * k + 1);
    end
    event_reads(addrs, event_next(start, (first_group + 4) % ROUND_SLOTS));
  join
  wait_cycles(2 * ROUND_SLOTS);

  foreach (ctxs[i]) begin
    automatic int c = ctxs[i];
    longint events[$];
    if (event_lock_seq[c] < 0 || !event_issue[c].exists(event_lock_seq[c])) begin
      $display("pf_tb: %s lock acquired: context %0d did not lock within %0d blocks", test_name, c, blocks);
      event_failures++;
      continue;
    end
    events.push_back(event_issue[c][event_lock_seq[c]]);
    $display("pf_tb: %s context %0d locks in block %0d", test_name, c, event_lock_seq[c]);
    event_expect("lock acquired STATUS[4]", ctx_addr(c, OFS_STATUS), 4, 1, 1'b1, events, 36, 0);
  end
endtask

// TEST
task automatic test_event_cycles();
  int latency;
  logic [11:0] addrs[$] = '{REG_ROUND};
  for (int c = 0; c < CONTEXTS; c++) begin
    event_owned[c] = '0;
    event_lock_seq[c] = -1;
  end
  event_watch = 1'b1;
  event_calendar();

  event_drop_row(2);
  if ((1 << CTX_W) > CONTEXTS) event_bad_tdest_row();
  else $display("pf_tb: %s every TDEST names a context in this build, so the bad TDEST row is not checked", test_name);

  // Group 0 is first owned in the round-start cycle, group 1 in the cycle after it
  event_underrun_row(0, 0, -4);
  event_underrun_row(1, 1, -4);
  event_reject_row(3);

  channel_start(1, 0, 0, SOURCE_RANDOM, 3);
  event_transfer_row(1, latency);
  event_overflow_reset_row(1, 1, 0, latency);
  event_overflow_reset_row(1, 1, 1, latency);
  event_lock_row(4, 2);

  // CALENDAR AT THE END
  event_log.delete();
  event_reads(addrs, longint'(cycle) + 3);
  if (int'(event_log[0].data[4:0]) != event_slot_of(event_log[0].at))
    $fatal(1, "pf_tb: %s ROUND slot %0d in cycle %0d, the calendar has %0d", test_name, event_log[0].data[4:0],
           event_log[0].at, event_slot_of(event_log[0].at));
  event_watch = 1'b0;

  // COVERAGE
  // Every row must have been read in cycles t + d and t + d + 1 of one of its events.
  foreach (event_row_delay[row]) begin
    automatic int delay = event_row_delay[row];
    if (!event_covered[row].exists(delay) || !event_covered[row].exists(delay + 1)) begin
      $display("pf_tb: %s %s: no read in cycle t+%0d or t+%0d", test_name, row, delay, delay + 1);
      event_failures++;
    end
  end
  if (event_failures != 0) $fatal(1, "pf_tb: %s %0d rows disagree with the event cycles", test_name, event_failures);
endtask

`PF_TB_TEST("event_cycles", 40000, test_event_cycles())
