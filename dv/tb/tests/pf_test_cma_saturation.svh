// CMA SATURATION
// A large radius drives the CMA error into saturation on both sides.
task automatic test_cma_saturation();
  cfg_t cfg = random_cfg(1);
  cfg.cma_radius = 16'hFFFF;
  commit(0, cfg);
  channel_start(0, 4, 600, SOURCE_RANDOM);
  drain_and_account();
endtask

`PF_TB_TEST("cma_saturation", 40000, test_cma_saturation())
