// ELLIPTICAL DP-BPSK
// The two BPSK streams arrive as x = (a + jb)/sqrt(2) and y = (ja + b)/sqrt(2). Both outputs
// have a constant modulus from the start, so only the decision-directed loop can separate them.
task automatic test_bpsk_elliptical();
  cfg_t cfg = cfg_format(FORMAT_BPSK, 8, 40);
  run_vectors(cfg, 32);
  drain_and_account();
  report_lock(40);
  if (sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s lost lock %0d times", test_name, sb_lock_lost[0]);
  $display("pf_tb: %s %0d bit errors in %0d bits after lock", test_name, errors_between(0, 1 << 30),
           bits_checked);
  if (bits_checked == 0) $fatal(1, "pf_tb: %s checked no bit", test_name);
  if (errors_between(0, 1 << 30) != 0) $fatal(1, "pf_tb: %s streams not separated", test_name);
endtask

`PF_TB_TEST("bpsk_elliptical", 20000, test_bpsk_elliptical())
