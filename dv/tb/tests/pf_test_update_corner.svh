// UPDATE DELAY CORNER
// At 32 slots D is 96 blocks and the shortest legal period is 16 blocks, so six updates are always
// pending and each is due at block n + D with the blocks before it still in the pipeline.
task automatic test_update_corner();
  logic [31:0] live;
  for (int pass = 0; pass < 8; pass++) begin
    cfg_t cfg = cfg_format(FORMAT_ORDER[pass % 4], 8, 40);
    cfg.rde = pass / 4;
    cfg.upd_log2 = 4;
    cfg.cma_periods = 2;
    if (pass > 0) start_test();
    commit(0, cfg);
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (int'(live[30:24]) != 96) $fatal(1, "pf_tb: %s LIVE update delay %0d, expected 96", test_name, live[30:24]);
    channel_start(0, 32, 500, SOURCE_RANDOM, pass + 1);
    drain_and_account();
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (!live[3]) $fatal(1, "pf_tb: %s %s rde %0d never left CMA", test_name, format_name(cfg.format), cfg.rde);
    if (sb_lock_symbols[0] < 0 || sb_lock_lost[0] != 0)
      $fatal(1, "pf_tb: %s %s rde %0d did not hold its lock", test_name, format_name(cfg.format), cfg.rde);
    $display("pf_tb: %s %s rde %0d, %0d blocks at D = 96, updates formed %0d", test_name, format_name(cfg.format),
             cfg.rde, sb_per_ctx[0], pf_model_probe(0, 2));
  end
endtask

`PF_TB_TEST("update_delay_corner", 20000, test_update_corner())
