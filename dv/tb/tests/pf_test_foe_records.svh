// FREQUENCY RECORDS WITH ADAPTATION OFF
// Every period end pushes a record, so a context that does not adapt still applies its frequency
// estimate at n + D. Context 0 runs with adapt_en clear from its restart on. Context 1 adapts and
// clears adapt_en in mid-run, so the records formed before the commit still bring their deltas
// after it. A second pass holds foe_en clear on a context that does not adapt and sets it in
// mid-run, from which block the frequency already applied derotates.
localparam int FOE_RECORD_BLOCKS = 1200;

// Records with a zero delta applied so far, as the model counts them
function automatic int zero_records(int ctx);
  return pf_model_probe(ctx, 8);
endfunction

function automatic int applied_frequency(int ctx);
  return pf_model_probe(ctx, 11);
endfunction

task automatic foe_records_finish(int ctx, bit count_errors);
  string name = $sformatf("context %0d %s", ctx, format_name(active_cfg[ctx].format));
  $display("pf_tb: %s %s lock after %0d symbols, %0d bit errors in %0d bits", test_name, name, sb_lock_symbols[ctx],
           ctx_errors[ctx], ctx_bits[ctx]);
  $display("pf_tb: %s %s %0d records applied, %0d with a zero delta, F %0d at the end", test_name, name,
           pf_model_probe(ctx, 10), zero_records(ctx), $signed(16'(applied_frequency(ctx))));
  if (sb_lock_symbols[ctx] < 0) $fatal(1, "pf_tb: %s %s never locked", test_name, name);
  if (sb_lock_lost[ctx] != 0) $fatal(1, "pf_tb: %s %s lost lock", test_name, name);
  if (applied_frequency(ctx) == 0) $fatal(1, "pf_tb: %s %s applied no frequency", test_name, name);
  if (count_errors && ctx_errors[ctx] != 0)
    $fatal(1, "pf_tb: %s %s has %0d bit errors after lock", test_name, name, ctx_errors[ctx]);
endtask

task automatic test_foe_track_adapt_off();
  int cleared;
  int zero_before;
  int frequency;
  int restart_seq;
  cfg_t idle = cfg_format(FORMAT_QPSK, 1, 40);
  cfg_t adapting = cfg_format(FORMAT_16QAM, 4, 64);
  if (CONTEXTS < 2) $fatal(1, "pf_tb: %s needs two contexts", test_name);

  // ADAPT_EN CLEAR FROM THE RESTART
  idle.adapt_en = 0;
  commit(0, idle);
  commit(1, adapting);
  truth_all_start();
  channel_start(0, 4, FOE_RECORD_BLOCKS, SOURCE_RANDOM, 1);
  channel_start(1, 16, 2 * FOE_RECORD_BLOCKS, SOURCE_RANDOM, 2);
  ch_turns[0] = 8.0e-4;
  ch_turns[1] = -6.0e-4;

  // ADAPT_EN CLEARED IN MID-RUN
  wait_egress_block(1, FOE_RECORD_BLOCKS);
  adapting.adapt_en = 0;
  commit(1, adapting);
  epoch_start(1, cleared);
  zero_before = zero_records(1);
  $display("pf_tb: %s context 1 adapt_en cleared from block %0d, %0d zero-delta records applied before", test_name,
           cleared, zero_before);
  wait_egress_block(1, cleared + 3 * int'(update_delay(SHARE_W'(adapting.groups))));
  if (zero_records(1) == zero_before)
    $fatal(1, "pf_tb: %s context 1 applied no zero-delta record after adapt_en was cleared", test_name);

  drain_and_account();
  if (pf_model_probe(0, 2) != 0)
    $fatal(1, "pf_tb: %s context 0 formed %0d updates with adapt_en clear", test_name, pf_model_probe(0, 2));
  if (zero_records(0) == 0) $fatal(1, "pf_tb: %s context 0 applied no zero-delta record", test_name);
  foe_records_finish(0, 1'b1);
  foe_records_finish(1, 1'b1);

  // FOE_EN SET IN MID-RUN
  start_test();
  idle = cfg_format(FORMAT_QPSK, 8, 40);
  idle.adapt_en = 0;
  idle.foe_en = 0;
  commit(0, idle);
  truth_all_start();
  channel_start(0, 32, FOE_RECORD_BLOCKS, SOURCE_RANDOM, 3);
  ch_turns[0] = 5.0e-4;
  wait_egress_block(0, FOE_RECORD_BLOCKS / 2);
  frequency = applied_frequency(0);
  $display("pf_tb: %s context 0 F %0d with foe_en clear at block %0d", test_name, $signed(16'(frequency)),
           egress_block(0));
  if (frequency == 0) $fatal(1, "pf_tb: %s context 0 applied no frequency with foe_en clear", test_name);
  restart_seq = sb_restart_seq[0];
  idle.foe_en = 1;
  commit(0, idle);
  drain_and_account();
  if (sb_restart_seq[0] != restart_seq) $fatal(1, "pf_tb: %s the foe_en commit restarted context 0", test_name);
  foe_records_finish(0, 1'b0);
endtask

`PF_TB_TEST("foe_track_adapt_off", 40000, test_foe_track_adapt_off())
