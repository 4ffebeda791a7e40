// VECTOR RUN
// One context on a vector file, with its configuration from plusargs. Runs that name it are
// declared with their channel in the test list.
task automatic test_vector_run();
  int format = FORMAT_QPSK;
  int groups = 8;
  int period = 0;
  int value;
  longint errors;
  cfg_t cfg;
  void'($value$plusargs("format=%d", format));
  void'($value$plusargs("groups=%d", groups));
  void'($value$plusargs("period=%d", period));
  cfg = cfg_format(format, groups, period);
  if ($value$plusargs("sym_level=%d", value)) cfg.sym_level = value;
  if ($value$plusargs("cma_radius=%d", value)) cfg.cma_radius = value;
  if ($value$plusargs("rde=%d", value)) cfg.rde = value;
  if ($value$plusargs("llr_scale=%d", value)) cfg.llr_scale = value;
  if ($value$plusargs("llr_width4=%d", value)) cfg.llr_width4 = value;
  if ($value$plusargs("upd_log2=%d", value)) cfg.upd_log2 = value;
  if ($value$plusargs("mu_cma=%d", value)) cfg.mu_cma = value;
  if ($value$plusargs("mu_cma_half=%d", value)) cfg.mu_cma_half = value;
  if ($value$plusargs("mu_dd=%d", value)) cfg.mu_dd = value;
  if ($value$plusargs("mu_dd_half=%d", value)) cfg.mu_dd_half = value;
  if ($value$plusargs("cma_periods=%d", value)) cfg.cma_periods = value;
  if ($value$plusargs("foe_alpha=%d", value)) cfg.foe_alpha = value;
  if ($value$plusargs("foe_en=%d", value)) cfg.foe_en = value;
  $display("pf_tb: %s %s, %0d slots, period %0d, CFG 0x%08h 0x%08h 0x%08h 0x%08h", run_name,
           format_name(format), 4 * groups, period, cfg_word(cfg, 0), cfg_word(cfg, 1), cfg_word(cfg, 2),
           cfg_word(cfg, 3));
  run_vectors(cfg, 4 * groups);
  while (!channels_idle()) begin
    wait_cycles(64);
    if (period != 0 && sb_lock_lost[0] != 0)
      $fatal(1, "pf_tb: %s lost lock after first lock, near symbol %0d", run_name, longint'(in_seq[0]) * P);
  end
  drain_and_account();
  if (period != 0) begin
    if (sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s lost lock after first lock", run_name);
    if (lock_symbol < 0) $fatal(1, "pf_tb: %s never locked", run_name);
    if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", run_name, misaligned);
  end
  errors = errors_between(0, 1 << 30);
  $display("pf_tb: %s lock at symbol %0d, %0d bit errors in %0d bits after lock", run_name, lock_symbol,
           errors, bits_checked);
endtask

`PF_TB_TEST("vector_run", 1000000, test_vector_run())
