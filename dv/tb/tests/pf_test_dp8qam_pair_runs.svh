// DP-8-QAM OUTER-PAIR RUNS
// One DP-8-QAM context on a clean channel whose file sends runs of one outer pair after the pilots
// of some frames, with an inner point every +pair_spacing symbols. Polarization X carries (3L, L)
// and (-3L, -L), which a turn of 36.87 degrees takes onto the pair of polarization Y, (3L, -L) and
// (-3L, L), so a window of such a run fits the search at that image nearly as well as at the true
// phase. The file runs at each share of +shares in turn. dp8qam_clean_channel runs a random
// DP-8-QAM file in the same way, without the count of pair runs.
localparam int PAIR_RUNS_MIN = 24;

// Shares from a comma-separated list
function automatic void parse_shares(string text, ref int shares[$]);
  int first = 0;
  shares.delete();
  for (int i = 0; i <= text.len(); i++) begin
    if (i < text.len() && text.getc(i) != ",") continue;
    if (i > first) shares.push_back(text.substr(first, i - 1).atoi());
    first = i + 1;
  end
endfunction

// Data symbol of a pair run at run position place: inner on both polarizations at every
// spacing-th place, else outer with the sign of x equal to that of y on X and opposite on Y
function automatic bit pair_run_symbol(longint m, int place, int spacing);
  if (place % spacing == 0) return !bits_x[m][1] && !bits_y[m][1];
  return bits_x[m][1] && bits_y[m][1] && bits_x[m][2] == bits_x[m][0] && bits_y[m][2] != bits_y[m][0];
endfunction

// Frames from the acquisition symbol on whose first length data symbols follow the pair-run
// pattern
function automatic int pair_runs_after(longint from, int length, int spacing);
  int runs = 0;
  for (longint start = 0; start + 2 + length <= bits_pilot.size(); start++) begin
    bit matched = 1'b1;
    if (!bits_pilot[start] || (start > 0 && bits_pilot[start-1]) || start < from) continue;
    for (int place = 0; place < length; place++)
      if (bits_pilot[start+2+place] || !pair_run_symbol(start + 2 + place, place, spacing)) matched = 1'b0;
    runs += int'(matched);
  end
  return runs;
endfunction

// The file at each share of share_list, failing on any bit error after acquisition. A
// length of 0 leaves out the count of pair runs.
task automatic run_dp8qam_shares(string share_list, int length, int spacing);
  int period = 83;
  int shares[$];
  bit shares_valid;
  string failed = "";
  if (vectors == "") $fatal(1, "pf_tb: %s needs +vectors=PREFIX", run_name);
  void'($value$plusargs("period=%d", period));
  parse_shares(share_list, shares);
  shares_valid = shares.size() > 0;
  foreach (shares[i]) if (shares[i] < 1 || shares[i] > GROUPS) shares_valid = 1'b0;
  if (!shares_valid) $fatal(1, "pf_tb: %s cannot use +shares=%s", run_name, share_list);

  foreach (shares[i]) begin
    int groups = shares[i];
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
    // As in dp8qam_inner_runs, two pilot periods after both the first lock and the start of
    // decision-directed mode at block cma_periods * U.
    dd_symbol = longint'(cfg.cma_periods) * (longint'(1) << cfg.upd_log2) * P;
    acquired = (lock_symbol > dd_symbol ? lock_symbol : dd_symbol) + 2 * period;
    errors = errors_between(acquired, 1 << 30);
    $display("pf_tb: %s %0d groups, lock at symbol %0d, acquired at %0d, %0d slips", run_name, groups,
             lock_symbol, acquired, slips[15:0]);
    if (length > 0) begin
      runs = pair_runs_after(acquired, length, spacing);
      $display("pf_tb: %s %0d groups, %0d pair runs after acquisition, %0d in the file", run_name, groups,
               runs, pair_runs_after(0, length, spacing));
    end
    $display("pf_tb: %s %0d groups, %0d bit errors after acquisition, %0d before it, in %0d bits after lock",
             run_name, groups, errors, errors_between(0, acquired), bits_checked);
    if (errors != 0)
      $display("pf_tb: %s %0d groups, symbols in error after acquisition:%s", run_name, groups,
               error_bursts(acquired, period));

    // VERDICT OF THE SHARE
    if (lock_symbol < 0) problems = {problems, ", never locked"};
    else if (!sb_lock[0] || relock_symbol > acquired) problems = {problems, ", lost lock after acquisition"};
    if (misaligned != 0) problems = {problems, $sformatf(", removed the wrong lanes in %0d beats", misaligned)};
    if (length > 0 && runs < PAIR_RUNS_MIN)
      problems = {problems, $sformatf(", %0d pair runs after acquisition, fewer than %0d", runs, PAIR_RUNS_MIN)};
    if (errors != 0) problems = {problems, $sformatf(", %0d bit errors after acquisition", errors)};
    if (problems != "") failed = {failed, $sformatf("; %0d groups%s", groups, problems)};
  end

  if (failed != "") $fatal(1, "pf_tb: %s failed%s", run_name, failed);
endtask

task automatic test_dp8qam_pair_runs();
  string share_list = "";
  int length;
  int spacing;
  if (!$value$plusargs("shares=%s", share_list) || !$value$plusargs("pair_length=%d", length) ||
      !$value$plusargs("pair_spacing=%d", spacing))
    $fatal(1, "pf_tb: %s needs +shares=LIST, +pair_length=N and +pair_spacing=N", run_name);
  if (length < 1 || spacing < 1)
    $fatal(1, "pf_tb: %s cannot use +pair_length=%0d and +pair_spacing=%0d", run_name, length, spacing);
  run_dp8qam_shares(share_list, length, spacing);
endtask

task automatic test_dp8qam_clean_channel();
  string share_list = "";
  if (!$value$plusargs("shares=%s", share_list)) $fatal(1, "pf_tb: %s needs +shares=LIST", run_name);
  run_dp8qam_shares(share_list, 0, 1);
endtask

`PF_TB_TEST("dp8qam_pair_runs", 60000, test_dp8qam_pair_runs())
`PF_TB_TEST("dp8qam_clean_channel", 60000, test_dp8qam_clean_channel())
