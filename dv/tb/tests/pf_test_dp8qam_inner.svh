// DP-8-QAM INNER-POINT RUNS
// One DP-8-QAM context on a clean channel whose file sends 32 inner points on both polarizations
// after the pilots of some frames. A 16-symbol window of inner points fits the search a quarter
// turn away as well as at the true phase. The file runs at one, three and eight groups in turn.
localparam int INNER_RUN_SHARES[3] = '{1, 3, 8};
localparam int INNER_RUN_LENGTH = 32;
localparam int INNER_RUNS_MIN = 8;

// Frames from the acquisition symbol on whose first INNER_RUN_LENGTH data symbols are all inner
// points on both polarizations
function automatic int inner_runs_after(longint from);
  int runs = 0;
  for (longint start = 0; start + 2 + INNER_RUN_LENGTH <= bits_pilot.size(); start++) begin
    bit inner = 1'b1;
    if (!bits_pilot[start] || (start > 0 && bits_pilot[start-1]) || start < from) continue;
    for (longint m = start + 2; m < start + 2 + INNER_RUN_LENGTH; m++)
      if (bits_pilot[m] || bits_x[m][1] || bits_y[m][1]) inner = 1'b0;
    runs += int'(inner);
  end
  return runs;
endfunction

task automatic test_dp8qam_inner_runs();
  int period = 83;
  string failed = "";
  if (vectors == "") $fatal(1, "pf_tb: %s needs +vectors=PREFIX", test_name);
  void'($value$plusargs("period=%d", period));

  foreach (INNER_RUN_SHARES[i]) begin
    int groups = INNER_RUN_SHARES[i];
    cfg_t cfg = cfg_format(FORMAT_8QAM, groups, period);
    logic [31:0] slips;
    longint dd_symbol;
    longint acquired;
    int runs;
    int errors;
    string problems = "";

    // SETTINGS FOR L = 20 ADC UNITS
    cfg.upd_log2 = 4;
    cfg.mu_cma = 6;
    cfg.mu_dd = 4;
    cfg.cma_periods = 64;
    cfg.foe_alpha = 10;
    cfg.foe_en = 1;

    if (i > 0) start_test();
    sym_errors.delete();
    lock_symbol = -1;
    relock_symbol = -1;
    locked_beats = 0;
    bits_checked = 0;
    misaligned = 0;
    run_vectors(cfg, 4 * groups);
    while (!channels_idle()) wait_cycles(64);
    drain_and_account();
    apb_read(ctx_addr(0, OFS_CNT_SLIP), slips);

    // ACQUISITION
    // Adaptation is on from the restart block, so decision-directed mode starts with the period at
    // block cma_periods * U. Two pilot periods after both that and the first lock, any slip of the
    // acquisition has been corrected.
    dd_symbol = longint'(cfg.cma_periods) * (longint'(1) << cfg.upd_log2) * P;
    acquired = (lock_symbol > dd_symbol ? lock_symbol : dd_symbol) + 2 * period;
    runs = inner_runs_after(acquired);
    errors = errors_between(acquired, 1 << 30);
    $display("pf_tb: %s %0d groups, lock at symbol %0d, acquired at %0d, %0d inner runs after it, %0d slips",
             test_name, groups, lock_symbol, acquired, runs, slips[15:0]);
    $display("pf_tb: %s %0d groups, %0d bit errors after acquisition, %0d before it, in %0d bits after lock",
             test_name, groups, errors, errors_between(0, acquired), bits_checked);
    if (errors != 0)
      $display("pf_tb: %s %0d groups, symbols in error after acquisition:%s", test_name, groups,
               error_bursts(acquired, period));

    // VERDICT OF THE SHARE
    if (lock_symbol < 0) problems = {problems, ", never locked"};
    else if (!sb_lock[0] || relock_symbol > acquired) problems = {problems, ", lost lock after acquisition"};
    if (misaligned != 0) problems = {problems, $sformatf(", removed the wrong lanes in %0d beats", misaligned)};
    if (runs < INNER_RUNS_MIN)
      problems = {problems, $sformatf(", %0d inner runs after acquisition, fewer than %0d", runs, INNER_RUNS_MIN)};
    if (errors != 0) problems = {problems, $sformatf(", %0d bit errors after acquisition", errors)};
    if (problems != "") failed = {failed, $sformatf("; %0d groups%s", groups, problems)};
  end

  if (failed != "") $fatal(1, "pf_tb: %s failed%s", test_name, failed);
endtask

`PF_TB_TEST("dp8qam_inner_runs", 60000, test_dp8qam_inner_runs())
