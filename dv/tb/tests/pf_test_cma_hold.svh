// CONTEXT HELD IN CMA
// Context 5 stays in CMA for the whole run on DP-16-QAM sent 6 dB below the recommended level. The
// seven others take the recommended settings in four formats, three of them with both steps at 0.75
// times (one power lower with the half bit set), and every context sees a residual frequency
// offset.
task automatic test_cma_hold();
  int held = 5;
  int blocks = 1000;
  int polls = 0;
  int left_cma = -1;  // block near which the held context was first read past CMA
  int still_cma = -1;  // block near which context 0 was read still in CMA
  bit lowered = 1'b0;
  bit handed_over = 1'b0;
  logic [31:0] live;
  logic [31:0] slips;
  string failed = "";
  cfg_t cfg[8];
  if (CONTEXTS < 8) $fatal(1, "pf_tb: %s needs eight contexts", test_name);

  // CONFIGURATION
  for (int c = 0; c < 8; c++) begin
    cfg[c] = cfg_format(FORMAT_ORDER[c % 4], 1, 40 + 24 * c);
    cfg[c].rde = c / 4;
    if (c % 2 == 1) begin
      cfg[c].mu_cma++;
      cfg[c].mu_cma_half = 1;
      cfg[c].mu_dd++;
      cfg[c].mu_dd_half = 1;
    end
  end
  cfg[held].cma_periods = 4095;
  for (int c = 0; c < 8; c++) commit(c, cfg[c]);

  // TRAFFIC
  truth_all_start();
  for (int c = 0; c < 8; c++) begin
    channel_start(c, 4, blocks, SOURCE_RANDOM, c + 1);
    ch_turns[c] = (c % 2 == 0 ? 1.0 : -1.0) * 1.0e-4 * real'(6 + c);
  end
  ch_amplitude[held] = 16;

  // LIVE POLL
  // LIVE[3] of the held context is read every 128 cycles. Context 0 asks for cma_periods 4 instead
  // of 8 at the first poll past block 20. The commit takes about 20 blocks to apply, still before
  // its fourth period ends, so it must leave CMA at block 64 instead of 128.
  while (!channels_idle()) begin
    wait_cycles(128);
    apb_read(ctx_addr(held, OFS_LIVE), live);
    polls++;
    if (live[3] && left_cma < 0) left_cma = in_seq[held];
    if (!lowered && in_seq[0] >= 20) begin
      $display("pf_tb: %s context 0 cma_periods 8 to 4 requested near block %0d", test_name, in_seq[0]);
      cfg[0].cma_periods = 4;
      commit(0, cfg[0]);
      lowered = 1'b1;
    end else if (lowered && !handed_over && in_seq[0] >= 80) begin
      apb_read(ctx_addr(0, OFS_LIVE), live);
      if (!live[3]) still_cma = in_seq[0];
      handed_over = 1'b1;
    end
  end
  drain_and_account();

  // EVERY CONTEXT
  // A context's line lists what it failed, and the test fails at the end naming every such context.
  for (int c = 0; c < 8; c++) begin
    string name;
    string mode = "decision-directed";
    string problems = "";
    if (cfg[c].rde) mode = "radius-directed";
    if (cfg[c].mu_cma_half) mode = {mode, ", 0.75 steps"};
    if (c == held) mode = "held in CMA";
    name = $sformatf("%s, period %0d, %s", format_name(cfg[c].format), cfg[c].pilot_period, mode);
    apb_read(ctx_addr(c, OFS_CNT_SLIP), slips);
    apb_read(ctx_addr(c, OFS_LIVE), live);

    if (c == held) begin
      if (left_cma >= 0) problems = {problems, $sformatf(", left CMA near block %0d", left_cma)};
      if (live[3]) problems = {problems, ", past CMA at the end"};
      if (pf_model_probe(held, 5) != 0) problems = {problems, ", past CMA in the model"};
      $display("pf_tb: %s context %0d %s, in CMA after %0d updates, %0d beats, LIVE read %0d times, lock after %0d symbols, %0d slips%s",
               test_name, c, name, pf_model_probe(held, 2), sb_per_ctx[held], polls + 1, sb_lock_symbols[c],
               slips[15:0], problems == "" ? "" : {", FAIL", problems});
    end else begin
      if (c == 0 && !handed_over) problems = {problems, ", never read past CMA"};
      if (c == 0 && still_cma >= 0) problems = {problems, $sformatf(", still in CMA near block %0d", still_cma)};
      if (sb_lock_symbols[c] < 0) problems = {problems, ", never locked"};
      if (sb_lock_lost[c] != 0) problems = {problems, $sformatf(", lost lock %0d times", sb_lock_lost[c])};
      if (ctx_misaligned[c] != 0)
        problems = {problems, $sformatf(", removed the wrong lanes in %0d beats", ctx_misaligned[c])};
      if (ctx_bits[c] == 0) problems = {problems, ", checked no bit"};
      if (ctx_errors[c] != 0)
        problems = {problems, $sformatf(", %0d bit errors after lock in symbols %0d to %0d", ctx_errors[c],
                                        ctx_error_first[c], ctx_error_last[c])};
      if (!live[3]) problems = {problems, ", still in CMA at the end"};
      $display("pf_tb: %s context %0d %s, lock after %0d symbols, %0d bit errors in %0d bits, %0d slips, %0d beats%s",
               test_name, c, name, sb_lock_symbols[c], ctx_errors[c], ctx_bits[c], slips[15:0], sb_per_ctx[c],
               problems == "" ? "" : {", FAIL", problems});
    end
    if (problems != "") failed = {failed, $sformatf("; context %0d (%s)%s", c, name, problems)};
  end
  if (failed != "") $fatal(1, "pf_tb: %s failed%s", test_name, failed);
endtask

`PF_TB_TEST("cma_hold", 40000, test_cma_hold())
