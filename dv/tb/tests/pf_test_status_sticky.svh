// STICKY STATUS
// A rejected commit sets STATUS[3]. Writes to the context's other registers,
// with every data bit set, must leave it set, and only a write of one to it
// clears it.
task automatic test_status_sticky();
  cfg_t cfg = cfg_default();
  cfg.groups = 1;
  cfg.pilot_period = 30;
  commit(0, cfg, 1'b1);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(0, OFS_CFG0 + 12'(4 * i)), 32'hFFFF_FFFF);
  apb_write(ctx_addr(0, OFS_IRQ_MASK), 32'h0);
  expect_read(ctx_addr(0, OFS_STATUS), 32'h8, 32'h8);
  apb_write(ctx_addr(0, OFS_STATUS), 32'h8);
  expect_read(ctx_addr(0, OFS_STATUS), 32'h0, 32'h8);
  for (int i = 0; i < 4; i++) apb_write(ctx_addr(0, OFS_CFG0 + 12'(4 * i)), cfg_reset(i));
endtask

`PF_TB_TEST("status_sticky", 40000, test_status_sticky())
