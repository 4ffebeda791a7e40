// GENERATION WRAP
// Seventeen restarting commits in traffic, each changing only the pilot
// period, so the context's generation passes every value. A commit drops no
// block at egress.
task automatic test_generation_wrap();
  cfg_t cfg = random_cfg(1);
  logic [31:0] value;
  commit(0, cfg);
  channel_start(0, 4, 1 << 20, SOURCE_RANDOM, 1);
  for (int i = 0; i < 17; i++) begin
    wait_cycles(150);
    cfg.pilot_period = (i % 2 == 0) ? 48 : 64;
    commit(0, cfg);
    apb_read(ctx_addr(0, OFS_CNT_RESET_DROP), value);
    if (value[15:0] != 0)
      $fatal(1, "pf_tb: %s %0d blocks dropped at egress by the commit to generation %0d", test_name, value[15:0],
             gen_now[0]);
  end
  wait_cycles(150);
  ch_left[0] = 0;
  drain_and_account();
endtask

`PF_TB_TEST("generation_wrap", 40000, test_generation_wrap())
