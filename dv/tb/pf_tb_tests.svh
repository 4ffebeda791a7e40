// TEST SETUP
string vectors = "";
string run_name = "";
localparam longint REACQUIRE_SYMBOLS = 65536;

task automatic start_test();
  global_reset();
  expect_read(REG_ID, ID_VALUE);
  expect_read(REG_BUILD0, {8'(PHASES), 8'(TAPS), 8'(CONTEXTS), 8'(P)});
endtask

function automatic cfg_t random_cfg(int groups);
  cfg_t cfg = cfg_default();
  cfg.groups = groups;
  cfg.pilot_period = 64;
  cfg.cma_periods = 8;
  return cfg;
endfunction

// Symbols of the first slip-free stretch that still show errors once locked
function automatic int errors_between(longint from, longint to);
  int total = 0;
  foreach (sym_errors[m]) if (m >= from && m < to) total += sym_errors[m];
  return total;
endfunction

// The first few symbols with errors, for failure messages
function automatic string error_symbols(longint from, longint to);
  string text = "";
  int listed = 0;
  foreach (sym_errors[m]) begin
    if (m < from || m >= to) continue;
    if (listed == 8) return {text, " ..."};
    text = {text, $sformatf(" %0d", m)};
    listed++;
  end
  return text;
endfunction

// Bursts of symbol errors, split where two pilot periods pass without one
function automatic string error_bursts(longint from, int period);
  string text = "";
  longint first = -1;
  longint last = -1;
  int count = 0;
  int listed = 0;
  foreach (sym_errors[m]) begin
    if (m < from) continue;
    if (first >= 0 && m - last > 2 * period) begin
      if (listed < 12) text = {text, $sformatf(" %0d-%0d (%0d)", first, last, count)};
      listed++;
      first = -1;
    end
    if (first < 0) begin
      first = m;
      count = 0;
    end
    last = m;
    count += sym_errors[m];
  end
  if (first >= 0) begin
    if (listed < 12) text = {text, $sformatf(" %0d-%0d (%0d)", first, last, count)};
    listed++;
  end
  if (listed > 12) text = {text, $sformatf(" and %0d more", listed - 12)};
  return text;
endfunction

task automatic run_vectors(cfg_t cfg, int slots);
  if (vectors == "") $fatal(1, "pf_tb: %s needs +vectors=PREFIX", test_name);
  load_vectors(vectors);
  commit(0, cfg);
  analyze = 1'b1;
  file_seq0 = in_seq[0];
  channel_start(0, slots, file_blocks.size(), SOURCE_FILE);
endtask

task automatic report_lock(int period);
  if (lock_symbol < 0) $fatal(1, "pf_tb: %s never locked", test_name);
  $display("pf_tb: %s locked after %0d symbols (%0d frames of %0d)", test_name, lock_symbol,
           lock_symbol / period, period);
  if (lock_symbol > REACQUIRE_SYMBOLS)
    $fatal(1, "pf_tb: %s locked after more than %0d symbols", test_name, REACQUIRE_SYMBOLS);
  if (misaligned != 0) $fatal(1, "pf_tb: %s removed the wrong lanes in %0d locked beats", test_name, misaligned);
endtask

// CHANNEL ANALYSIS OF THE OWN SOURCE
// Context 0's random source records its symbols and pilots, so analyze_beat can check it as it
// checks a vector file.
task automatic truth_start();
  bits_x.delete();
  bits_y.delete();
  bits_pilot.delete();
  sym_errors.delete();
  ch_truth = 1'b1;
  analyze = 1'b1;
  file_seq0 = in_seq[0];
  lock_symbol = -1;
  relock_symbol = -1;
  locked_beats = 0;
  bits_checked = 0;
  misaligned = 0;
endtask

// Every context's random source records its symbols, and count_bits checks each context's own
// bits from its first locked beat on.
task automatic truth_all_start();
  for (int c = 0; c < CONTEXTS; c++) begin
    src_x[c].delete();
    src_y[c].delete();
    src_pilot[c].delete();
    src_seq0[c] = in_seq[c];
    ctx_bits[c] = 0;
    ctx_errors[c] = 0;
    ctx_misaligned[c] = 0;
    ctx_error_first[c] = -1;
    ctx_error_last[c] = -1;
  end
  truth_all = 1'b1;
endtask

task automatic wait_lock(int ctx, bit locked, int limit);
  int waited = 0;
  while (sb_lock[ctx] != locked) begin
    wait_cycles(16);
    waited += 16;
    if (waited > limit)
      $fatal(1, "pf_tb: %s context %0d lock %0d not seen within %0d cycles", test_name, ctx, locked, limit);
  end
endtask

task automatic wait_live(int ctx, int bit_index, bit value, int limit);
  logic [31:0] live;
  int waited = 0;
  do begin
    apb_read(ctx_addr(ctx, OFS_LIVE), live);
    if (live[bit_index] == value) return;
    wait_cycles(16);
    waited += 19;
  end while (waited < limit);
  $fatal(1, "pf_tb: %s context %0d LIVE[%0d] not %0d within %0d cycles", test_name, ctx, bit_index,
         value, limit);
endtask

task automatic expect_counter(int ctx, logic [11:0] offset, string name, int expected);
  logic [31:0] value;
  apb_read(ctx_addr(ctx, offset), value);
  if (int'(value[15:0]) != expected)
    $fatal(1, "pf_tb: %s context %0d %s %0d, expected %0d", test_name, ctx, name, value[15:0], expected);
endtask

function automatic int group_owner(logic [31:0] owners, int group);
  return int'(owners[4*group+:4]);
endfunction

// TEST SELECTION
// Every test is its own process, so that it compiles into a function of its
// own and the test program spreads over several C++ files. A test registers
// with PF_TB_TEST(NAME, CYCLE_BUDGET, CALL) in its file, and the process of
// the test named by +test starts it one time step in, after a global reset.
bit test_found = 1'b0;

function automatic bit test_selected(string name, longint unsigned budget);
  string requested = test_name;
  void'($value$plusargs("test=%s", requested));
  if (requested != name) return 1'b0;
  test_name = name;
  test_found = 1'b1;
  cycle_budget = budget;
  void'($value$plusargs("cycles=%d", cycle_budget));
  return 1'b1;
endfunction

`define PF_TB_TEST(NAME, BUDGET, CALL) \
  initial begin \
    if (test_selected(NAME, BUDGET)) begin \
      #1; \
      start_test(); \
      CALL; \
      pass(); \
    end \
  end

initial begin
  automatic string requested = test_name;
  void'($value$plusargs("test=%s", requested));
  void'($value$plusargs("vectors=%s", vectors));
  if (!$value$plusargs("name=%s", run_name)) run_name = requested;
  for (int c = 0; c < CONTEXTS; c++) sink_mode[c] = SINK_ALWAYS;
  #1;
  if (!test_found) $fatal(1, "pf_tb: unknown test %s", requested);
end

// TESTS
`include "pf_test_share.svh"
`include "pf_test_pilots.svh"
`include "pf_test_backpressure.svh"
`include "pf_test_resets.svh"
`include "pf_test_isolation.svh"
`include "pf_test_error_paths.svh"
`include "pf_test_pol_swap.svh"
`include "pf_test_relock.svh"
`include "pf_test_drain.svh"
`include "pf_test_share_change.svh"
`include "pf_test_first_cycle.svh"
`include "pf_test_status_sticky.svh"
`include "pf_test_cma_saturation.svh"
`include "pf_test_formats_shares.svh"
`include "pf_test_slips_formats.svh"
`include "pf_test_bpsk_elliptical.svh"
`include "pf_test_format_reconfig.svh"
`include "pf_test_pilot_pair_wrap.svh"
`include "pf_test_foe_alpha_commit.svh"
`include "pf_test_isolation_formats.svh"
`include "pf_test_update_corner.svh"
`include "pf_test_commit_stalled.svh"
`include "pf_test_format_registers.svh"
`include "pf_test_vector_run.svh"
`include "pf_test_props_formats.svh"
`include "pf_test_generation_wrap.svh"
`include "pf_test_settings_sweep.svh"
`include "pf_test_egress_rule.svh"
`include "pf_test_sym_level.svh"
`include "pf_test_format_reconfig_28.svh"
`include "pf_test_cma_hold.svh"
`include "pf_test_adapt_mode.svh"
`include "pf_test_foe_records.svh"
`include "pf_test_adapt_en_groups.svh"
`include "pf_test_restart_freq.svh"
`include "pf_test_slips_groups.svh"
`include "pf_test_dp8qam_inner.svh"
`include "pf_test_dp8qam_pair_runs.svh"
`include "pf_test_apb_irq.svh"
`include "pf_test_ingress_contract.svh"
`include "pf_test_event_cycles.svh"
`include "pf_test_egress_round_robin.svh"
