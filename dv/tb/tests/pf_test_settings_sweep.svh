// SETTINGS SWEEP
// Every format on 4, 16 and 32 slots, with pilots off, at period 40 and at
// period 256, with both code widths, for a few dozen blocks each. The beats
// are checked against the model only, so the run reaches every setting.
task automatic test_settings_sweep();
  int shares[3] = '{8, 4, 1};  // groups
  int periods[3] = '{0, 40, 256};
  format_run_t pending[$];
  format_run_t pass_runs[$];
  int passes = 0;
  foreach (shares[s])
    foreach (FORMAT_ORDER[f])
      foreach (periods[i])
        for (int width4 = 0; width4 < 2; width4++)
          pending.push_back('{FORMAT_ORDER[f], shares[s], periods[i], width4});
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
    foreach (pass_runs[c]) begin
      cfg_t cfg = cfg_format(pass_runs[c].format, pass_runs[c].groups, pass_runs[c].period);
      cfg.llr_width4 = pass_runs[c].width4;
      cfg.cma_periods = 2;
      cfg.rde = (pass_runs[c].format + pass_runs[c].groups) % 2;
      commit(c, cfg);
    end
    foreach (pass_runs[c]) channel_start(c, 4 * pass_runs[c].groups, 32, SOURCE_RANDOM, c + passes);
    drain_and_account();
    passes++;
  end
  $display("pf_tb: %s ran 72 settings in %0d passes, %0d beats checked", test_name, passes, sb_checked);
endtask

`PF_TB_TEST("settings_sweep", 80000, test_settings_sweep())
