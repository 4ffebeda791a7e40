// POLARIZATION SWAP
task automatic test_pol_swap();
  logic [31:0] live;
  bit live_checked = 1'b0;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = 40;
  run_vectors(cfg, 32);
  while (!channels_idle()) begin
    wait_cycles(32);
    if (sb_lock[0] && !live_checked) begin
      apb_read(ctx_addr(0, OFS_LIVE), live);
      if (live[2:1] != 2'b11) $fatal(1, "pf_tb: %s LIVE[2:1] %b once locked, expected 11", test_name, live[2:1]);
      live_checked = 1'b1;
    end
  end
  drain_and_account();
  report_lock(40);
  if (!live_checked) $fatal(1, "pf_tb: %s LIVE not read while locked", test_name);
  if (pf_model_probe(0, 1) != 1) $fatal(1, "pf_tb: %s model found no swap", test_name);
  if (locked_beats == 0) $fatal(1, "pf_tb: %s checked no locked beat", test_name);
  if (errors_between(0, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after lock", test_name, errors_between(0, 1 << 30));
endtask

`PF_TB_TEST("pol_swap", 40000, test_pol_swap())
