// FORMATS ON SHARES
// Every format runs on 4, 16 and 32 slots, with pilots off, at period 40 and at period 256, and
// with both code widths. The runs are packed into passes that fill the calendar, and context 0
// of each pass is also checked against its sent bits.
typedef struct {
  int format;
  int groups;
  int period;
  int width4;
} format_run_t;

// Bit errors fail the test after the last pass, so that every setting is run
int format_bit_failures = 0;

task automatic format_pass(format_run_t runs[$], int blocks);
  for (int c = 0; c < runs.size(); c++) begin
    cfg_t cfg = cfg_format(runs[c].format, runs[c].groups, runs[c].period);
    cfg.llr_width4 = runs[c].width4;
    cfg.cma_periods = 2;
    cfg.rde = (runs[c].format + runs[c].groups) % 2;
    commit(c, cfg);
  end
  truth_start();
  truth_all_start();
  for (int c = 0; c < runs.size(); c++) channel_start(c, 4 * runs[c].groups, blocks, SOURCE_RANDOM, c + 1);
  drain_and_account();

  // LOCK AND BITS
  for (int c = 0; c < runs.size(); c++) begin
    string name = $sformatf("%s on %0d slots, period %0d, %0d-bit codes", format_name(runs[c].format),
                            4 * runs[c].groups, runs[c].period, runs[c].width4 ? 4 : 5);
    if (runs[c].period == 0) begin
      if (sb_lock_symbols[c] >= 0) $fatal(1, "pf_tb: %s context %0d (%s) locked with pilots off", test_name, c, name);
      $display("pf_tb: %s context %0d %s, %0d beats", test_name, c, name, sb_per_ctx[c]);
      continue;
    end
    if (sb_lock_symbols[c] < 0) $fatal(1, "pf_tb: %s context %0d (%s) never locked", test_name, c, name);
    if (sb_lock_lost[c] != 0) $fatal(1, "pf_tb: %s context %0d (%s) lost lock", test_name, c, name);
    $display("pf_tb: %s context %0d %s, lock after %0d symbols, %0d beats, %0d bit errors in %0d bits",
             test_name, c, name, sb_lock_symbols[c], sb_per_ctx[c], ctx_errors[c], ctx_bits[c]);
    if (ctx_misaligned[c] != 0)
      $fatal(1, "pf_tb: %s context %0d (%s) removed the wrong lanes in %0d beats", test_name, c, name,
             ctx_misaligned[c]);
    if (ctx_bits[c] == 0) $fatal(1, "pf_tb: %s context %0d (%s) checked no bit", test_name, c, name);
    if (ctx_errors[c] != 0) begin
      $display("pf_tb: %s ERROR context %0d (%s) has %0d bit errors in %0d bits after lock", test_name, c,
               name, ctx_errors[c], ctx_bits[c]);
      format_bit_failures++;
    end
  end
  if (runs[0].period != 0) begin
    if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d beats", test_name, misaligned);
    if (bits_checked == 0) $fatal(1, "pf_tb: %s checked no bit on context 0", test_name);
    if (errors_between(0, 1 << 30) != 0) begin
      $display("pf_tb: %s ERROR context 0 has %0d bit errors in %0d bits after lock", test_name,
               errors_between(0, 1 << 30), bits_checked);
      format_bit_failures++;
    end
  end
endtask

task automatic test_formats_shares();
  int shares[3] = '{4, 1, 8};  // groups
  int periods[3] = '{0, 40, 256};
  format_run_t pending[$];
  format_run_t pass_runs[$];
  int passes = 0;
  int blocks = 16 * 256 / int'(P);  // sixteen frames of the longest period
  foreach (shares[s])
    foreach (FORMAT_ORDER[f])
      foreach (periods[i])
        for (int width4 = 0; width4 < 2; width4++)
          pending.push_back('{FORMAT_ORDER[f], shares[s], periods[i], width4});

  // PASSES
  while (pending.size() > 0) begin
    int used = 0;
    pass_runs.delete();
    for (int i = 0; i < pending.size(); i++) begin
      if (pass_runs.size() < CONTEXTS && used + pending[i].groups <= 8) begin
        used += pending[i].groups;
        pass_runs.push_back(pending[i]);
        pending.delete(i);
        i--;
      end
    end
    if (passes > 0) start_test();
    format_pass(pass_runs, blocks);
    passes++;
  end
  $display("pf_tb: %s ran 72 settings in %0d passes", test_name, passes);
  if (format_bit_failures != 0)
    $fatal(1, "pf_tb: %s found bit errors after lock %0d times", test_name, format_bit_failures);
endtask

`PF_TB_TEST("formats_shares", 1000000, test_formats_shares())
