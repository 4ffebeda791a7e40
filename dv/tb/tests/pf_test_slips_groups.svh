// SLIPS AT ONE AND EIGHT GROUPS
// The slip files of DP-QPSK and DP-16-QAM (steps on the second pilot of a frame, on a first pilot
// and on a data symbol) run on a one-group and an eight-group context, so D is 6 and 48 blocks.
// The pilot unit corrects a slip from its own state, while the estimator's mask follows the frame
// copy of the records, D blocks behind.
task automatic test_slips_groups();
  string base = vectors;
  string failed[$];
  int period = 40;
  int slips[$] = '{3001, 6000, 8005};
  int formats[2] = '{FORMAT_QPSK, FORMAT_16QAM};
  int shares[2] = '{1, 8};
  int pass = 0;
  foreach (formats[f]) begin
    foreach (shares[s]) begin
      logic [31:0] value;
      string verdict;
      string name = $sformatf("%s %0d groups", format_name(formats[f]), shares[s]);
      longint slip_at[$];  // end of the block whose beat raised each slip event, as a symbol
      cfg_t cfg = cfg_format(formats[f], shares[s], period);
      if (pass++ > 0) start_test();
      truth_start();
      ch_truth = 1'b0;
      vectors = {base, "/", format_name(formats[f]), "/channel"};
      run_vectors(cfg, 4 * shares[s]);
      while (!channels_idle() || !all_seen()) begin
        wait_cycles(1);
        if (sb_started[0] && pf_model_probe(0, 3) > slip_at.size())
          slip_at.push_back(longint'(seq_ahead(file_seq0, sb_last_seq[0]) + 1) * int'(P) - int'(LAG));
      end
      drain_and_account();
      if (int'(live_last[0][30:24]) != int'(update_delay(SHARE_W'(shares[s]))))
        $fatal(1, "pf_tb: %s %s LIVE update delay %0d", test_name, name, live_last[0][30:24]);
      apb_read(ctx_addr(0, OFS_CNT_SLIP), value);
      $display("pf_tb: %s %s lock after %0d symbols, %0d losses, slip events at %p, CNT_SLIP %0d, model %0d",
               test_name, name, lock_symbol, sb_lock_lost[0], slip_at, value[15:0], pf_model_probe(0, 3));
      for (int i = 0; i < slips.size(); i++) u_cover.slip(formats[f], int'(bits_pilot[slips[i]]));
      verdict = slips_format_check(formats[f], period, slips, slip_at, int'(value[15:0]), pf_model_probe(0, 3));
      if (verdict != "") begin
        $display("pf_tb: %s %s FAILED: %s", test_name, name, verdict);
        failed.push_back(name);
      end
    end
  end
  vectors = base;
  if (failed.size() != 0) $fatal(1, "pf_tb: %s failed in %p", test_name, failed);
endtask

`PF_TB_TEST("slips_groups", 40000, test_slips_groups())
