// SLIPS IN EVERY FORMAT
// One vector file per format, each stepping on both pilots of a frame and on a data symbol. Every
// format is checked on its own and the failures are listed at the end, so one format cannot hide
// another.
localparam int SUB_BLOCK = 8;  // symbols per phase search sub-block

// First symbol whose output can depend on a step at symbol m: the FFE reaches LAG symbols back,
// to lane m, and the phase search turns that lane's whole sub-block.
function automatic longint step_reach(longint m);
  return (m / SUB_BLOCK) * SUB_BLOCK - int'(LAG);
endfunction

function automatic string slips_format_check(int format, int period, int slips[$], longint slip_at[$],
                                             int counted, int expected);
  int placed = 0;
  if (lock_symbol < 0) return "never locked";
  if (lock_symbol > REACQUIRE_SYMBOLS) return $sformatf("locked after %0d symbols", lock_symbol);
  if (misaligned != 0) return $sformatf("removed the wrong lanes in %0d locked beats", misaligned);
  if (sb_lock_lost[0] != 0) return "lost lock";
  if (errors_between(lock_symbol, step_reach(slips[0])) != 0)
    return $sformatf("%0d bit errors between lock and the first step", errors_between(lock_symbol, step_reach(slips[0])));
  if (counted != expected) return $sformatf("CNT_SLIP %0d, model %0d", counted, expected);
  for (int i = 0; i < slips.size(); i++) begin
    longint from = slips[i] + 2 * period + 2;
    longint to = (i + 1 < slips.size()) ? step_reach(slips[i+1]) : bits_x.size();
    int events = 0;
    foreach (slip_at[e]) if (slip_at[e] >= step_reach(slips[i]) && slip_at[e] < from + P) events++;
    placed += events;
    if (errors_between(from, to) != 0)
      return $sformatf("step at symbol %0d not corrected within two pilot periods", slips[i]);
    // A quarter step is always a slip of a quarter-turn format. A half-turn format's search turns
    // with it or against it, and only a half turn left after the search's two sub-blocks is a slip.
    if (events == 0 && (format == FORMAT_QPSK || format == FORMAT_16QAM))
      return $sformatf("step at symbol %0d raised no slip event", slips[i]);
    if (events == 0 && errors_between(step_reach(slips[i]) + 2 * SUB_BLOCK, from) != 0)
      return $sformatf("step at symbol %0d left a half turn without a slip event", slips[i]);
  end
  if (placed != slip_at.size()) return $sformatf("%0d slip events away from the steps", slip_at.size() - placed);
  return "";
endfunction

task automatic test_slips_formats();
  string base = vectors;
  string failed[$];
  int period = 40;
  int slips[$] = '{3001, 6000, 8005};
  foreach (FORMAT_ORDER[f]) begin
    logic [31:0] value;
    string verdict;
    longint slip_at[$];  // end of the block whose beat raised each slip event, as a symbol
    int format = FORMAT_ORDER[f];
    cfg_t cfg = cfg_format(format, 8, period);
    if (f > 0) start_test();
    truth_start();
    ch_truth = 1'b0;
    vectors = {base, "/", format_name(format), "/channel"};
    run_vectors(cfg, 32);
    while (!channels_idle() || !all_seen()) begin
      wait_cycles(1);
      if (sb_started[0] && pf_model_probe(0, 3) > slip_at.size())
        slip_at.push_back(longint'(seq_ahead(file_seq0, sb_last_seq[0]) + 1) * int'(P) - int'(LAG));
    end
    drain_and_account();
    $display("pf_tb: %s %s lock after %0d symbols, %0d losses, slip events at %p", test_name, format_name(format),
             lock_symbol, sb_lock_lost[0], slip_at);
    if (lock_symbol >= 0)
      $display("pf_tb: %s %s %0d bit errors between lock and the first step's reach", test_name,
               format_name(format), errors_between(lock_symbol, step_reach(slips[0])));
    for (int i = 0; i < slips.size(); i++) begin
      longint from = slips[i] + 2 * period + 2;
      longint to = (i + 1 < slips.size()) ? step_reach(slips[i+1]) : bits_x.size();
      $display("pf_tb: %s %s step at symbol %0d: %0d bit errors from symbol %0d to %0d, %0d after", test_name,
               format_name(format), slips[i], errors_between(step_reach(slips[i]), from), step_reach(slips[i]),
               from, errors_between(from, to));
      u_cover.slip(format, int'(bits_pilot[slips[i]]));
    end
    apb_read(ctx_addr(0, OFS_CNT_SLIP), value);
    $display("pf_tb: %s %s CNT_SLIP %0d, model %0d, %0d steps sent", test_name, format_name(format),
             value[15:0], pf_model_probe(0, 3), slips.size());
    verdict = slips_format_check(format, period, slips, slip_at, int'(value[15:0]), pf_model_probe(0, 3));
    if (verdict != "") begin
      $display("pf_tb: %s %s FAILED: %s", test_name, format_name(format), verdict);
      failed.push_back(format_name(format));
    end
  end
  vectors = base;
  if (failed.size() != 0) $fatal(1, "pf_tb: %s failed in %p", test_name, failed);
endtask

`PF_TB_TEST("slips_formats", 20000, test_slips_formats())
