// ERROR PATHS
task automatic test_bad_tdest();
  logic [31:0] value;
  commit(0, random_cfg(2));
  channel_start(0, 8, 200, SOURCE_RANDOM);
  wait_cycles(100);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h1);
  apb_write(ctx_addr(1, OFS_IRQ_MASK), 32'h1);
  if ((1 << CTX_W) > CONTEXTS) begin
    for (int d = CONTEXTS; d < (1 << CTX_W); d++) begin
      bad_beat_dest = d;
      bad_beat_request = 1'b1;
      wait_cycles(3);
    end
    expect_read(REG_GLOBAL_STATUS, 32'h1, 32'h1);
    if (!irq_o) $fatal(1, "pf_tb: irq_o low with GLOBAL_STATUS[0] enabled");
    expect_read(REG_IRQ_PENDING, 32'h8000_0000, 32'h8000_0000);
    expect_read(REG_BAD_TDEST_COUNT, 32'((1 << CTX_W) - CONTEXTS), 32'hFFFF);
    apb_write(REG_BAD_TDEST_COUNT, 32'h0);
    expect_read(REG_BAD_TDEST_COUNT, 32'h0, 32'hFFFF);
    apb_write(REG_GLOBAL_STATUS, 32'h1);
    expect_read(REG_GLOBAL_STATUS, 32'h0, 32'h1);
  end else begin
    $display("pf_tb: every TDEST names a context in this build, only the no-group drop is checked");
  end

  // A context without groups drops its beats
  bad_beat_dest = 1;
  bad_beat_request = 1'b1;
  wait_cycles(3);
  expect_read(ctx_addr(1, OFS_STATUS), 32'h1, 32'h1);
  if (!irq_o) $fatal(1, "pf_tb: irq_o low with STATUS[0] of context 1 enabled");
  expect_read(REG_IRQ_PENDING, 32'h2, 32'h2);
  apb_write(ctx_addr(1, OFS_STATUS), 32'h1);
  apb_write(REG_GLOBAL_IRQ_MASK, 32'h0);
  wait_cycles(2);
  if (irq_o) $fatal(1, "pf_tb: irq_o high after the status bits were cleared");
  if (in_bad_tdest != (1 << CTX_W) - CONTEXTS) $fatal(1, "pf_tb: bad beats not sent");
  drain_and_account();
endtask

task automatic test_apb_unmapped();
  logic [31:0] value;
  logic [11:0] unmapped[$] = '{12'h02C, 12'h030, 12'h0FC, 12'h04C + CTX_BASE, 12'h07C + CTX_BASE};
  if (CONTEXTS < 16) unmapped.push_back(ctx_addr(CONTEXTS, OFS_CFG0));
  unmapped.push_back(12'hFFC);

  // RESET VALUES
  // The formats field is checked by format_registers
  expect_read(REG_BUILD1, {12'h0, 4'(ADAPT_SYMS), 4'(UPDATE_PERIODS), 4'(PENDING), 4'(INGRESS_DEPTH),
                           4'(EGRESS_DEPTH)}, 32'h000F_FFFF);
  expect_read(REG_LATENCY, 32'(EGRESS_OWN_DELAY), 32'h0000_00FF);
  for (int c = 0; c < CONTEXTS; c++)
    for (int i = 0; i < 4; i++) begin
      expect_read(ctx_addr(c, OFS_CFG0 + 12'(4 * i)), cfg_reset(i));
      expect_read(ctx_addr(c, OFS_ACT_CFG0 + 12'(4 * i)), cfg_reset(i));
    end

  // UNMAPPED ACCESSES
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 1'b1);
    apb_read(unmapped[i], value, 1'b1);
    if (value != 0) $fatal(1, "pf_tb: unmapped read 0x%03h returned 0x%08h", unmapped[i], value);
  end
  for (int c = 0; c < CONTEXTS; c++) expect_read(ctx_addr(c, OFS_CFG0), cfg_reset(0));
  expect_read(REG_GLOBAL_IRQ_MASK, 32'h0);

  // STROBES, RESERVED BITS, READ-ONLY REGISTERS
  apb_write(ctx_addr(0, OFS_CFG0 + 12'hC), 32'hFFFF_FF0B, 4'h1);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'hC), 32'h0000_000B);
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h8), 32'hFFFF_FFFF, 4'h2);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h8), 32'h0080_FF80);
  apb_write(ctx_addr(0, OFS_CFG0), 32'hFFFF_FFFF);
  expect_read(ctx_addr(0, OFS_CFG0), 32'hFF11_FFF3);
  apb_write(ctx_addr(0, OFS_CFG0 + 12'h4), 32'hFFFF_FFFF);
  expect_read(ctx_addr(0, OFS_CFG0 + 12'h4), 32'h1FFF_FFFF);
  apb_write(REG_ID, 32'h0);
  expect_read(REG_ID, ID_VALUE);
  apb_write(ctx_addr(0, OFS_ACT_CFG0), 32'h0);
  expect_read(ctx_addr(0, OFS_ACT_CFG0), cfg_reset(0));

  // ILLEGAL COMMIT
  begin
    cfg_t cfg = cfg_default();
    cfg.groups = 2;
    cfg.upd_log2 = 7;
    commit(0, cfg, 1'b1);
    cfg.upd_log2 = 0;  // PENDING < 6 * groups
    commit(0, cfg, 1'b1);
    cfg.upd_log2 = 2;
    cfg.pilot_period = 20;
    commit(0, cfg, 1'b1);
    cfg.pilot_period = 40;
    commit(0, cfg);
  end
endtask

`PF_TB_TEST("bad_tdest", 40000, test_bad_tdest())
`PF_TB_TEST("apb_unmapped", 40000, test_apb_unmapped())
