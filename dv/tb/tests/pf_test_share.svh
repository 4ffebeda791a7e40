// SHARE
task automatic test_share(int slots);
  cfg_t cfg = random_cfg(slots / 4);
  if (slots == 16) begin
    cfg.mu_cma = 10;
    cfg.mu_dd = 12;
  end
  commit(0, cfg);
  channel_start(0, slots, 600, SOURCE_RANDOM);
  drain_and_account();
endtask

`PF_TB_TEST("share_4", 40000, test_share(4))
`PF_TB_TEST("share_16", 40000, test_share(16))
`PF_TB_TEST("share_32", 40000, test_share(32))
