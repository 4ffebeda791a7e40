// BACKPRESSURE
task automatic test_backpressure(bit long_stall);
  cfg_t cfg = random_cfg(long_stall ? 1 : 2);
  commit(0, cfg);
  if (long_stall) begin
    sink_mode[0] = SINK_STALL;
    sink_stall_from[0] = cycle + 1000;
    sink_stall_to[0] = cycle + 21000;
    channel_start(0, 4, 2900, SOURCE_RANDOM);
  end else begin
    sink_mode[0] = SINK_RANDOM;
    sink_percent[0] = 30;
    channel_start(0, 8, 800, SOURCE_RANDOM);
  end
  drain_and_account(1'b1);
  if (sb_missing[0] == 0) $fatal(1, "pf_tb: %s overflowed no block", test_name);
  $display("pf_tb: %s dropped %0d blocks at egress", test_name, sb_missing[0]);
endtask

`PF_TB_TEST("backpressure_random", 40000, test_backpressure(1'b0))
`PF_TB_TEST("backpressure_long", 60000, test_backpressure(1'b1))
