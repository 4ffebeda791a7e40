// PILOTS
task automatic test_pilots(int period);
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = period;
  run_vectors(cfg, 32);
  drain_and_account();
  if (period == 0) begin
    if (lock_symbol >= 0) $fatal(1, "pf_tb: %s locked with pilots off", test_name);
    return;
  end
  report_lock(period);
  if (errors_between(0, 1 << 30) != 0)
    $fatal(1, "pf_tb: %s has %0d bit errors after lock", test_name, errors_between(0, 1 << 30));
endtask

task automatic test_accuracy();
  longint bits;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = 40;
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(40);
  bits = longint'(locked_beats) * 4 * P;
  $display("pf_tb: %s %0d bit errors in about %0d bits after lock", test_name,
           errors_between(0, 1 << 30), bits);
endtask

// Symbol 3001 is the second pilot of its frame, and 3005 a data symbol
task automatic test_slips(int first);
  int period = 40;
  int slips[$] = '{first, 6000};  // the second lands on a pilot
  logic [31:0] value;
  cfg_t cfg = cfg_default();
  cfg.groups = 8;
  cfg.pilot_period = period;
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(period);
  for (int i = 0; i < slips.size(); i++) begin
    longint from = slips[i] + 2 * period + 2;
    longint to = (i + 1 < slips.size()) ? slips[i+1] : bits_x.size();
    int errors = errors_between(from, to);
    $display("pf_tb: slip at symbol %0d: %0d bit errors before symbol %0d, %0d after", slips[i],
             errors_between(slips[i], from), from, errors);
    if (errors != 0) $fatal(1, "pf_tb: slip at symbol %0d not corrected within two pilot periods", slips[i]);
    u_cover.slip(FORMAT_QPSK, int'(bits_pilot[slips[i]]));
  end
  if (errors_between(lock_symbol, slips[0]) != 0) $fatal(1, "pf_tb: bit errors before the first slip");
  apb_read(ctx_addr(0, OFS_CNT_SLIP), value);
  if (value[15:0] < 16'(slips.size())) $fatal(1, "pf_tb: CNT_SLIP %0d, expected at least %0d", value[15:0], slips.size());
endtask

task automatic test_saturation(int format);
  cfg_t cfg = (format == FORMAT_QPSK) ? cfg_default() : cfg_format(format, 4, 40);
  cfg.groups = 4;
  cfg.pilot_period = 40;
  run_vectors(cfg, 16);
  while (!channels_idle()) wait_cycles(16);
  analyze = 1'b0;
  channel_start(0, 16, 200, SOURCE_FULL_SCALE);
  drain_and_account();
endtask

`PF_TB_TEST("pilots_off", 40000, test_pilots(0))
`PF_TB_TEST("pilot_40", 40000, test_pilots(40))
`PF_TB_TEST("pilot_256", 40000, test_pilots(256))
`PF_TB_TEST("slips", 40000, test_slips(3001))
`PF_TB_TEST("accuracy", 40000, test_accuracy())
`PF_TB_TEST("saturation", 40000, test_saturation(FORMAT_QPSK))
`PF_TB_TEST("pilot_90", 40000, test_pilots(90))
`PF_TB_TEST("pilot_100", 40000, test_pilots(100))
`PF_TB_TEST("pilot_straddle", 40000, test_pilots(40))
`PF_TB_TEST("saturation_16qam", 20000, test_saturation(FORMAT_16QAM))
`PF_TB_TEST("slips_data_symbol", 40000, test_slips(3005))
