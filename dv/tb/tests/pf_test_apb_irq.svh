// APB ACCESS HELD BY THE RESET
// Drives change 2 time units after the edge, after the channel thread clears TVALID. rst_ni moves
// 2 time units after the falling edge, and a cycle's PREADY, PRDATA and PSLVERR are taken 4 time
// units after it, just before the edge that ends the cycle, so an access phase cut by a reset in
// its low phase is seen with PREADY low.
int reset_release_cycles = -1;  // from the cycle rst_ni rises to the first one with PREADY high

task automatic drive_edge();
  @(posedge clk_i);
  #2;
endtask

task automatic apb_idle();
  psel_i = 1'b0;
  penable_i = 1'b0;
  pwrite_i = 1'b0;
  pwdata_i = '0;
  pstrb_i = '0;
endtask

// SETUP_AT, FALL_AT and RISE_AT count cycles from the first one driven here. The access phase
// starts in the cycle after the setup phase and is held until PREADY is high at the end of a cycle.
task automatic held_read(string label, logic [11:0] addr, logic [31:0] expected, bit expect_error,
                         int setup_at, int fall_at, int rise_at);
  int first_ready = -1;
  int done_at = -1;
  logic [31:0] data;
  bit error;

  for (int k = 0; done_at < 0; k++) begin
    drive_edge();
    if (k == setup_at) begin
      psel_i = 1'b1;
      penable_i = 1'b0;
      pwrite_i = 1'b0;
      paddr_i = addr;
      pwdata_i = '0;
      pstrb_i = '0;
    end else if (k == setup_at + 1) begin
      penable_i = 1'b1;
    end

    @(negedge clk_i);
    #2;
    if (k == fall_at) begin
      rst_ni = 1'b0;
      history_reset();
      scoreboard_reset();
    end
    if (k == rise_at) rst_ni = 1'b1;
    #2;

    // END OF CYCLE K
    if (k < fall_at && !pready_o)
      $fatal(1, "pf_tb: %s %s PREADY low in cycle %0d, before the reset", test_name, label, k);
    if (k >= fall_at && k <= rise_at && pready_o)
      $fatal(1, "pf_tb: %s %s PREADY high at the end of cycle %0d with rst_ni low in it", test_name,
             label, k);
    if (k > rise_at && first_ready < 0 && pready_o) first_ready = k;
    if (k > rise_at && first_ready >= 0 && !pready_o)
      $fatal(1, "pf_tb: %s %s PREADY fell in cycle %0d after rising in cycle %0d", test_name, label,
             k, first_ready);
    if (k > setup_at && pready_o) begin
      done_at = k;
      data = prdata_o;
      error = pslverr_o;
    end
    if (k > rise_at + 32)
      $fatal(1, "pf_tb: %s %s PREADY low 32 cycles after rst_ni rose", test_name, label);
  end
  drive_edge();
  apb_idle();

  // RELEASE DEPTH
  // The depth is not given as a number, so the first case measures it and the others must match.
  if (first_ready >= 0) begin
    if (reset_release_cycles < 0) reset_release_cycles = first_ready - rise_at;
    else if (first_ready - rise_at != reset_release_cycles)
      $fatal(1, "pf_tb: %s %s PREADY rose %0d cycles after rst_ni, %0d in the first case", test_name,
             label, first_ready - rise_at, reset_release_cycles);
  end
  if (done_at != setup_at + 1 && done_at != first_ready)
    $fatal(1, "pf_tb: %s %s access completed in cycle %0d, PREADY first high in cycle %0d", test_name,
           label, done_at, first_ready);

  if (error != expect_error || data != expected)
    $fatal(1, "pf_tb: %s %s read 0x%03h held over the reset: PRDATA 0x%08h PSLVERR %0d, expected 0x%08h PSLVERR %0d",
           test_name, label, addr, data, error, expected, expect_error);
  $display("pf_tb: %s %s completed in cycle %0d, %0d cycles after rst_ni rose", test_name, label,
           done_at, done_at - rise_at);
  wait_cycles(4);
endtask

task automatic test_apb_read_reset();
  logic [11:0] unmapped = 12'h02C;
  logic [11:0] past_contexts = CONTEXTS < 16 ? ctx_addr(CONTEXTS, OFS_CFG0) : 12'hFFC;
  logic [11:0] cfg1 = ctx_addr(0, OFS_CFG0 + 12'h4);
  logic [11:0] mask = ctx_addr(CONTEXTS - 1, OFS_IRQ_MASK);

  // SETUP BEFORE THE RESET
  held_read("ID, setup before the reset", REG_ID, ID_VALUE, 1'b0, 0, 1, 2);
  $display("pf_tb: %s PREADY rises %0d cycles after rst_ni", test_name, reset_release_cycles);

  // SETUP IN THE RESET
  held_read("ID, setup in the reset", REG_ID, ID_VALUE, 1'b0, 1, 0, 2);

  // WRITTEN BEFORE THE RESET
  apb_write(cfg1, 32'h0123_4567);
  expect_read(cfg1, 32'h0123_4567);
  held_read("CFG1 written before the reset", cfg1, cfg_reset(1), 1'b0, 0, 1, 2);
  apb_write(mask, 32'hFF);
  expect_read(mask, 32'hFF);
  held_read("IRQ_MASK written before the reset", mask, 32'h0, 1'b0, 1, 0, 2);

  // UNMAPPED
  held_read("unmapped global address", unmapped, 32'h0, 1'b1, 0, 1, 2);
  held_read("context past CONTEXTS", past_contexts, 32'h0, 1'b1, 1, 0, 2);

  // SETUP IN THE LAST CYCLE OF THE RESET
  // No access cycle falls in the reset, so the read takes no wait state.
  held_read("ID, setup in the last reset cycle", REG_ID, ID_VALUE, 1'b0, reset_release_cycles, 0, 1);
  held_read("CFG1, setup in the last reset cycle", cfg1, cfg_reset(1), 1'b0, reset_release_cycles, 0,
            1);

  expect_read(REG_ID, ID_VALUE);
endtask

// IRQ MONITOR
// The monitor keeps STATUS and IRQ_MASK of every context from the writes and dropped beats it sees.
// irq_o must be high in a cycle exactly when IRQ_PENDING was non-zero in the cycle before. Every
// context is left without groups here, so a beat only ever sets STATUS[0] of its context, and in
// the builds that run these tests every TDEST names a context.
bit irq_watch = 1'b0;
int irq_set_delay = -1;  // from a dropped beat's cycle to the cycle its STATUS[0] set applies in
logic [7:0] irq_status[CONTEXTS];
logic [7:0] irq_mask[CONTEXTS];
logic [CONTEXTS-1:0] irq_sets[longint];
logic [15:0] irq_pending_before = '0;
bit irq_last = 1'b0;
int irq_rises = 0;
int irq_falls = 0;
int irq_low_cycles = 0;

function automatic logic [15:0] irq_pending();
  logic [15:0] pending = '0;
  for (int c = 0; c < CONTEXTS; c++) pending[c] = |(irq_status[c] & irq_mask[c]);
  return pending;
endfunction

always @(negedge clk_i) begin
  if (irq_watch && rst_ni) begin
    automatic logic [15:0] pending = irq_pending();
    automatic logic [CONTEXTS-1:0] sets = '0;
    automatic logic [7:0] clears[CONTEXTS];
    automatic bit expected = irq_pending_before != 0;
    automatic longint now = longint'(cycle);

    if (irq_o !== expected)
      $fatal(1, "pf_tb: %s irq_o %b in cycle %0d, expected %0d (IRQ_PENDING 0x%04h in the cycle before, 0x%04h in this one)",
             test_name, irq_o, now, expected, irq_pending_before, pending);
    if (!irq_o) irq_low_cycles++;
    if (irq_o && !irq_last) irq_rises++;
    if (!irq_o && irq_last) irq_falls++;
    irq_last = irq_o;

    // DROPPED BEAT
    if (s_axis_tvalid_i && s_axis_tready_o && int'(s_axis_tdest_i) < CONTEXTS) begin
      automatic longint due = now + longint'(irq_set_delay);
      if (!irq_sets.exists(due)) irq_sets[due] = '0;
      irq_sets[due][s_axis_tdest_i] = 1'b1;
    end
    if (irq_sets.exists(now)) begin
      sets = irq_sets[now];
      irq_sets.delete(now);
    end

    // WRITE ACCESS
    for (int c = 0; c < CONTEXTS; c++) clears[c] = '0;
    if (psel_i && penable_i && pready_o && pwrite_i && pstrb_i[0] && paddr_i >= CTX_BASE) begin
      automatic logic [11:0] offset = 12'({paddr_i[11:2], 2'b00} - CTX_BASE);
      automatic int c = int'(offset >> 7);
      if (c < CONTEXTS && (offset & 12'h07F) == OFS_STATUS) clears[c] = pwdata_i[7:0];
      if (c < CONTEXTS && (offset & 12'h07F) == OFS_IRQ_MASK) irq_mask[c] = pwdata_i[7:0];
    end

    for (int c = 0; c < CONTEXTS; c++) irq_status[c] = (irq_status[c] & ~clears[c]) | 8'(sets[c]);
    irq_pending_before = pending;
  end
end

// One beat for a context without groups in relative cycle 0, and a write whose access phase is in
// cycle OFFSET. A negative offset puts the write first.
task automatic timed_write(int beat_ctx, logic [11:0] addr, logic [31:0] data, int offset);
  int first = offset - 1 < 0 ? offset - 1 : 0;
  int last = offset + 1 > 0 ? offset + 1 : 0;
  for (int j = first; j <= last; j++) begin
    drive_edge();
    if (j == 0) begin
      s_axis_tvalid_i = 1'b1;
      s_axis_tdest_i = CTX_W'(beat_ctx);
      s_axis_tdata_i = '0;
    end
    if (j == offset - 1) begin
      psel_i = 1'b1;
      penable_i = 1'b0;
      pwrite_i = 1'b1;
      paddr_i = addr;
      pwdata_i = data;
      pstrb_i = 4'hF;
    end else if (j == offset) begin
      penable_i = 1'b1;
      @(negedge clk_i);
      if (!pready_o || pslverr_o)
        $fatal(1, "pf_tb: %s write 0x%03h not taken (PREADY %0d, PSLVERR %0d)", test_name, addr,
               pready_o, pslverr_o);
    end else if (j == offset + 1) begin
      apb_idle();
    end
  end
endtask

task automatic drop_beat(int ctx);
  drive_edge();
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = CTX_W'(ctx);
  s_axis_tdata_i = '0;
  drive_edge();
endtask

// SET CYCLE OF AN INGRESS DROP
// A write of one to a STATUS bit in the cycle its set applies in leaves it set, and a later one
// clears it, so sweeping the write over the beat's cycle gives the delay to that cycle.
task automatic measure_set_delay();
  logic [31:0] status;
  bit kept[int];
  string pattern = "";
  for (int offset = -2; offset <= 8; offset++) begin
    apb_write(ctx_addr(0, OFS_STATUS), 32'hFF);
    expect_read(ctx_addr(0, OFS_STATUS), 32'h0);
    timed_write(0, ctx_addr(0, OFS_STATUS), 32'h1, offset);
    wait_cycles(12);
    apb_read(ctx_addr(0, OFS_STATUS), status);
    kept[offset] = status[0];
    pattern = {pattern, $sformatf(" %0d:%0d", offset, status[0])};
  end
  for (int offset = -2; offset <= 8; offset++) begin
    if (kept[offset] && (offset == -2 || kept[offset-1])) irq_set_delay = offset;
    else if (kept[offset])
      $fatal(1, "pf_tb: %s STATUS[0] after a write of one in the cycle offset from the beat:%s", test_name,
             pattern);
  end
  if (irq_set_delay < 0 || irq_set_delay == 8)
    $fatal(1, "pf_tb: %s no cycle found in which an ingress drop sets STATUS[0]:%s", test_name, pattern);
  $display("pf_tb: %s an ingress drop sets STATUS[0] in the cycle %0d after the beat (kept at offsets:%s)",
           test_name, irq_set_delay, pattern);
  apb_write(ctx_addr(0, OFS_STATUS), 32'hFF);
endtask

function automatic void irq_model_clear();
  for (int c = 0; c < CONTEXTS; c++) begin
    irq_status[c] = '0;
    irq_mask[c] = '0;
  end
  irq_sets.delete();
  irq_pending_before = '0;
  irq_last = irq_o;
endfunction

task automatic irq_watch_start();
  for (int c = 0; c < CONTEXTS; c++) begin
    apb_write(ctx_addr(c, OFS_STATUS), 32'hFF);
    apb_write(ctx_addr(c, OFS_IRQ_MASK), 32'h0);
  end
  wait_cycles(4);
  expect_read(REG_IRQ_PENDING, 32'h0);
  irq_model_clear();
  irq_watch = 1'b1;
endtask

task automatic irq_compare(string label);
  logic [31:0] value;
  wait_cycles(irq_set_delay + 4);
  apb_read(REG_IRQ_PENDING, value);
  if (value != 32'(irq_pending()))
    $fatal(1, "pf_tb: %s %s IRQ_PENDING 0x%08h, the monitor has 0x%08h", test_name, label, value,
           32'(irq_pending()));
  for (int c = 0; c < CONTEXTS; c++) begin
    apb_read(ctx_addr(c, OFS_STATUS), value);
    if (value != 32'(irq_status[c]))
      $fatal(1, "pf_tb: %s %s context %0d STATUS 0x%08h, the monitor has 0x%02h", test_name, label, c,
             value, irq_status[c]);
    apb_read(ctx_addr(c, OFS_IRQ_MASK), value);
    if (value != 32'(irq_mask[c]))
      $fatal(1, "pf_tb: %s %s context %0d IRQ_MASK 0x%08h, the monitor has 0x%02h", test_name, label, c,
             value, irq_mask[c]);
  end
endtask

task automatic irq_clear_all();
  for (int c = 0; c < CONTEXTS; c++) begin
    apb_write(ctx_addr(c, OFS_IRQ_MASK), 32'h0);
    apb_write(ctx_addr(c, OFS_STATUS), 32'hFF);
  end
  wait_cycles(4);
endtask

// Beats and writes go to three contexts at most, so that irq_o keeps rising and falling.
task automatic irq_random_traffic(int cycles);
  int span = CONTEXTS < 3 ? CONTEXTS : 3;
  bit running = 1'b1;
  fork
    begin
      repeat (cycles) begin
        drive_edge();
        if ($urandom_range(99) < 6) begin
          s_axis_tvalid_i = 1'b1;
          s_axis_tdest_i = CTX_W'($urandom_range(span - 1));
          s_axis_tdata_i = '0;
        end
      end
      running = 1'b0;
    end
    begin
      while (running) begin
        automatic int ctx = int'($urandom_range(span - 1));
        automatic int choice = int'($urandom_range(9));
        logic [31:0] value;
        if (choice < 4) apb_write(ctx_addr(ctx, OFS_IRQ_MASK), 32'($urandom_range(255)));
        else if (choice < 8) apb_write(ctx_addr(ctx, OFS_STATUS), $urandom_range(1) ? 32'h1 : 32'hFF);
        else apb_read(REG_IRQ_PENDING, value);
      end
    end
  join
endtask

task automatic test_irq_registered();
  int other = CONTEXTS > 1 ? 1 : 0;
  if (CONTEXTS < 2) $fatal(1, "pf_tb: %s needs two contexts", test_name);
  measure_set_delay();
  irq_watch_start();

  // MASK CLEARED AROUND THE SET
  // In the set's own cycle the mask write wins and irq_o never rises. One cycle later the bit is
  // pending for one cycle.
  for (int offset = irq_set_delay - 1; offset <= irq_set_delay + 1; offset++) begin
    apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h1);
    wait_cycles(2);
    irq_rises = 0;
    timed_write(0, ctx_addr(0, OFS_IRQ_MASK), 32'h0, offset);
    wait_cycles(6);
    if (offset <= irq_set_delay && irq_rises != 0)
      $fatal(1, "pf_tb: %s irq_o rose with the mask cleared %0d cycles after the beat", test_name, offset);
    irq_compare($sformatf("mask cleared at offset %0d", offset));
    apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h1);
    irq_compare($sformatf("mask set again after offset %0d", offset));
    if (!irq_o) $fatal(1, "pf_tb: %s irq_o low with STATUS[0] of context 0 enabled", test_name);
    apb_write(ctx_addr(0, OFS_STATUS), 32'h1);
    irq_compare($sformatf("status cleared after offset %0d", offset));
    if (irq_o) $fatal(1, "pf_tb: %s irq_o high with every status bit clear", test_name);
  end
  irq_clear_all();

  // MASK OF ONE CONTEXT CLEARED AT ANOTHER'S EVENT
  // Context 0 is pending and context 1 is enabled. Its mask is cleared in the cycle that context
  // 1's STATUS[0] sets, so the pending state only moves from one context to the other.
  for (int offset = irq_set_delay - 1; offset <= irq_set_delay + 1; offset++) begin
    apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h1);
    apb_write(ctx_addr(other, OFS_IRQ_MASK), 32'h1);
    drop_beat(0);
    wait_cycles(4);
    if (!irq_o) $fatal(1, "pf_tb: %s irq_o low with STATUS[0] of context 0 enabled", test_name);
    irq_low_cycles = 0;
    timed_write(other, ctx_addr(0, OFS_IRQ_MASK), 32'h0, offset);
    wait_cycles(6);
    if (offset >= irq_set_delay && irq_low_cycles != 0)
      $fatal(1, "pf_tb: %s irq_o dropped for %0d cycles with the mask of context 0 cleared %0d cycles after context %0d's beat",
             test_name, irq_low_cycles, offset, other);
    irq_compare($sformatf("hand-over at offset %0d", offset));
    irq_clear_all();
  end

  // RANDOM EVENTS
  irq_rises = 0;
  irq_falls = 0;
  irq_random_traffic(2000);
  irq_compare("random events");
  $display("pf_tb: %s irq_o rose %0d times and fell %0d times under random events", test_name,
           irq_rises, irq_falls);
  if (irq_rises < 20) $fatal(1, "pf_tb: %s only %0d rises of irq_o under random events", test_name, irq_rises);
  irq_clear_all();
  irq_watch = 1'b0;
endtask

// IRQ IN RESET
// Context 0 drops a beat in every cycle with its STATUS[0] enabled while the reset lands, and keeps
// sending through it. irq_o must be low from the fall of rst_ni until past the first cycle out of
// reset, in which a beat sets STATUS[0] under a mask that is back at 0. The monitor runs from the
// release on, and the mask set again after the reset must raise irq_o one cycle late.
bit irq_quiet = 1'b0;

always @(irq_o or irq_quiet) begin
  if (irq_quiet && irq_o !== 1'b0)
    $fatal(1, "pf_tb: %s irq_o %b at %0t, in the reset or the cycle after it", test_name, irq_o, $realtime);
end

task automatic irq_reset_pass(int fall_delay, int low_cycles);
  bit streaming = 1'b1;
  int waited = 0;
  apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h1);
  fork
    while (streaming) begin
      drive_edge();
      s_axis_tvalid_i = 1'b1;
      s_axis_tdest_i = '0;
      s_axis_tdata_i = '0;
    end
    begin
      wait_cycles(6);
      if (!irq_o) $fatal(1, "pf_tb: %s irq_o low with STATUS[0] of context 0 enabled", test_name);

      // RESET
      @(posedge clk_i);
      repeat (fall_delay) #1;
      rst_ni = 1'b0;
      history_reset();
      scoreboard_reset();
      #1;
      irq_quiet = 1'b1;
      repeat (low_cycles) @(posedge clk_i);
      @(negedge clk_i);
      #2;
      rst_ni = 1'b1;
      irq_model_clear();
      irq_watch = 1'b1;

      // FIRST CYCLE OUT OF RESET
      do begin
        @(negedge clk_i);
        if (++waited > 32) $fatal(1, "pf_tb: %s PREADY low 32 cycles after rst_ni rose", test_name);
      end while (!pready_o);
      repeat (4) @(negedge clk_i);
      irq_quiet = 1'b0;

      // FIRST EVENTS AFTER THE RESET
      expect_read(ctx_addr(0, OFS_IRQ_MASK), 32'h0);
      apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h1);
      wait_cycles(4);
      if (!irq_o) $fatal(1, "pf_tb: %s irq_o low after the reset with STATUS[0] of context 0 enabled", test_name);
      streaming = 1'b0;
    end
  join
  irq_compare("after the reset");
  irq_clear_all();
  irq_watch = 1'b0;
  $display("pf_tb: %s reset %0d time units after the edge for %0d edges passed", test_name, fall_delay,
           low_cycles);
endtask

task automatic test_irq_reset();
  measure_set_delay();
  irq_reset_pass(1, 1);
  irq_reset_pass(7, 1);
  irq_reset_pass(7, 6);
  irq_reset_pass(3, 3);
endtask

`PF_TB_TEST("apb_read_reset", 20000, test_apb_read_reset())
`PF_TB_TEST("irq_registered", 40000, test_irq_registered())
`PF_TB_TEST("irq_reset", 20000, test_irq_reset())
