// FORMAT REGISTERS
task automatic test_format_registers();
  cfg_t cfg;
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1000_0000, 4'h8);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1040_8C44);
  foreach (FORMAT_ORDER[f]) begin
    cfg = cfg_format(FORMAT_ORDER[f], 1, 40);
    cfg.rde = 1 - f % 2;
    commit(0, cfg);
    for (int i = 0; i < 4; i++) expect_read(ctx_addr(0, OFS_ACT_CFG0 + 12'(4 * i)), cfg_word(cfg, i));
  end
  expect_read(REG_BUILD1, 32'h00F0_0000, 32'h00F0_0000);
endtask

`PF_TB_TEST("format_registers", 5000, test_format_registers())
