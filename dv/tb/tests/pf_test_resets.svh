// RESETS AND COMMITS
task automatic test_global_reset();
  logic [31:0] value;
  commit(0, random_cfg(4));
  channel_start(0, 16, 400, SOURCE_RANDOM);
  wait_cycles(700);

  // The reset lands in the middle of the traffic, then a beat and an APB write go out in the
  // first cycle that TREADY is high again.
  rst_ni = 1'b0;
  history_reset();
  scoreboard_reset();
  wait_cycles(6);
  @(negedge clk_i);
  rst_ni = 1'b1;
  do begin
    @(posedge clk_i);
    #2;
  end while (!s_axis_tready_o);
  s_axis_tvalid_i = 1'b1;
  s_axis_tdest_i = '0;
  s_axis_tdata_i = '0;
  psel_i = 1'b1;
  penable_i = 1'b0;
  pwrite_i = 1'b1;
  paddr_i = REG_GLOBAL_IRQ_MASK;
  pwdata_i = 32'h1;
  pstrb_i = 4'hF;
  @(negedge clk_i);
  if (!s_axis_tready_o) $fatal(1, "pf_tb: beat in the first cycle out of reset not taken");
  @(posedge clk_i);
  #2;
  penable_i = 1'b1;
  @(negedge clk_i);
  if (!pready_o || pslverr_o) $fatal(1, "pf_tb: APB write in the first cycle out of reset not taken");
  @(posedge clk_i);
  #2;
  psel_i = 1'b0;
  penable_i = 1'b0;
  expect_read(REG_GLOBAL_IRQ_MASK, 32'h1);
  apb_read(ctx_addr(0, OFS_CNT_DROP), value);
  if (value[15:0] != 16'd1) $fatal(1, "pf_tb: CNT_DROP %0d after the first beat, expected 1", value[15:0]);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);

  commit(0, random_cfg(4));
  channel_start(0, 16, 300, SOURCE_RANDOM);
  drain_and_account();
endtask

// The context's groups move through the round as another context takes groups ahead of it
task automatic test_mid_traffic(bit by_soft_reset);
  int filler[3] = '{0, 3, 6};
  foreach (filler[phase]) begin
    cfg_t cfg = random_cfg(2);
    if (phase > 0) start_test();
    if (filler[phase] > 0) commit(1, random_cfg(filler[phase]));
    commit(0, cfg);
    channel_start(0, 8, 700, SOURCE_RANDOM);
    for (int i = 0; i < 5; i++) begin
      wait_cycles(150 + 7 * i + 5 * phase);
      if (by_soft_reset && i == 2) begin
        // The sink holds the context's head presented while the reset lands
        sink_mode[0] = SINK_NEVER;
        wait_cycles(3 * ROUND_SLOTS);
        soft_reset(0);
        sink_mode[0] = SINK_ALWAYS;
      end else if (by_soft_reset) begin
        soft_reset(0);
      end else begin
        cfg.pilot_period = (i % 2 == 0) ? 0 : 64;
        if (i == 3) begin
          ch_slots[0] = 4;  // keep to the contract of the smaller share
          cfg.groups = 1;
        end
        commit(0, cfg);
      end
    end
    drain_and_account(by_soft_reset);
  end
endtask

task automatic test_keep_format();
  cfg_t cfg = cfg_default();
  cfg.groups = 2;
  cfg.pilot_period = 40;
  run_vectors(cfg, 8);
  wait_cycles(1500);
  if (!sb_lock[0]) $fatal(1, "pf_tb: %s not locked before the commit", test_name);
  cfg.llr_scale = 40;
  commit(0, cfg);
  wait_cycles(101);
  cfg.mu_dd = 12;
  cfg.llr_width4 = 1;
  commit(0, cfg);
  drain_and_account();
  if (!sb_lock[0]) $fatal(1, "pf_tb: %s lost lock after a non-restarting commit", test_name);
endtask

task automatic test_llr(bit width4);
  cfg_t cfg = random_cfg(2);
  cfg.llr_width4 = width4;
  cfg.llr_scale = 200;
  commit(0, cfg);
  channel_start(0, 8, 300, SOURCE_RANDOM);
  drain_and_account();
  cfg.llr_scale = 3;
  commit(0, cfg);
  channel_start(0, 8, 100, SOURCE_RANDOM);
  drain_and_account();
endtask

`PF_TB_TEST("global_reset_mid_traffic", 40000, test_global_reset())
`PF_TB_TEST("soft_reset_mid_traffic", 40000, test_mid_traffic(1'b1))
`PF_TB_TEST("restart_commit", 40000, test_mid_traffic(1'b0))
`PF_TB_TEST("commit_keep_format_mid_frame", 40000, test_keep_format())
`PF_TB_TEST("llr_4bit", 40000, test_llr(1'b1))
`PF_TB_TEST("llr_5bit", 40000, test_llr(1'b0))
