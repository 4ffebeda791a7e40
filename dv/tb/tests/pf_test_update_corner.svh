// UPDATE DELAY CORNER
// Context 0 takes every share from one to eight groups, fed at its full rate, so block n + D is
// issued 8 * UPDATE_PERIODS cycles after block n and its record arrives in the cycle it is due.
// The period is the shortest legal one, but at least 4 blocks where the locks are checked. A period
// below 16 blocks lowers both steps by as many powers of two, as the specification does on one
// group, and CMA lasts 32 blocks. Up to 8 records are pending (5 groups at 4 blocks).
typedef struct {
  int groups;
  int upd_log2;
  bit checked;  // lock and mode checked, else bit-exact only
} corner_pass_t;

function automatic int shortest_upd_log2(int groups);
  int upd_log2 = 0;
  while ((1 << upd_log2) * int'(PENDING) < int'(update_delay(SHARE_W'(groups)))) upd_log2++;
  return upd_log2;
endfunction

function automatic cfg_t corner_cfg(int index, corner_pass_t run);
  cfg_t cfg = cfg_format(FORMAT_ORDER[index % 4], run.groups, 40);
  int lower = 4 - run.upd_log2;
  cfg.rde = (index / 4) % 2;
  cfg.upd_log2 = run.upd_log2;
  cfg.mu_cma = (cfg.mu_cma - lower < 1) ? 1 : cfg.mu_cma - lower;
  cfg.mu_dd = (cfg.mu_dd - lower < 1) ? 1 : cfg.mu_dd - lower;
  cfg.cma_periods = 32 >> run.upd_log2;
  return cfg;
endfunction

task automatic test_update_corner();
  logic [31:0] live;
  corner_pass_t runs[$];
  for (int groups = 1; groups <= 8; groups++) begin
    int shortest = shortest_upd_log2(groups);
    runs.push_back('{groups, (shortest < 2) ? 2 : shortest, 1'b1});
  end
  for (int groups = 1; groups <= 8; groups++) begin
    int shortest = shortest_upd_log2(groups);
    if (shortest < 2) runs.push_back('{groups, shortest, 1'b0});
  end

  foreach (runs[i]) begin
    cfg_t cfg = corner_cfg(i, runs[i]);
    int delay = int'(update_delay(SHARE_W'(cfg.groups)));
    string name = $sformatf("%0d groups, %s rde %0d, period %0d", cfg.groups, format_name(cfg.format), cfg.rde,
                            1 << cfg.upd_log2);
    if (i > 0) start_test();
    commit(0, cfg);
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (int'(live[30:24]) != delay)
      $fatal(1, "pf_tb: %s %s LIVE update delay %0d, expected %0d", test_name, name, live[30:24], delay);
    channel_start(0, 4 * cfg.groups, 500, SOURCE_RANDOM, i + 1);
    drain_and_account();
    $display("pf_tb: %s %s, %0d blocks at D = %0d, %0d records applied, %0d updates formed", test_name, name,
             sb_per_ctx[0], delay, pf_model_probe(0, 10), pf_model_probe(0, 2));
    if (pf_model_probe(0, 10) == 0) $fatal(1, "pf_tb: %s %s applied no record", test_name, name);
    if (!runs[i].checked) continue;
    apb_read(ctx_addr(0, OFS_LIVE), live);
    if (!live[3]) $fatal(1, "pf_tb: %s %s never left CMA", test_name, name);
    if (sb_lock_symbols[0] < 0 || sb_lock_lost[0] != 0) $fatal(1, "pf_tb: %s %s did not hold its lock", test_name, name);
  end
endtask

`PF_TB_TEST("update_delay_corner", 60000, test_update_corner())
