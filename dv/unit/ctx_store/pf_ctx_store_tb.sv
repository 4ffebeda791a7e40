// Self-checking unit testbench of the context store taps, tails and applied records.

`include "pf_assert.svh"

module pf_ctx_store_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int MaxCycles = 24000;
  localparam int MaxUpdates = MaxCycles;
  localparam int Drain = 16;
  localparam int WatchdogCycles = MaxCycles + 1000;
  localparam int Spacing = GROUPS * UPDATE_PERIODS;  // block n to block n + D, in cycles
  localparam int MinDist = Spacing - UPDATE_DEADLINE;  // write cycle to target issue
  localparam int MaxDist = Spacing - 1;
  localparam int SeqSpace = 1 << SEQ_W;
  localparam int Ring = 8;
  localparam int NearDist = 5;  // block distances that meet inside the store, and one more

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  pf_desc_t   issue;
  in_block_t  block;
  pf_update_t update;
  pf_desc_t   desc;
  ext_block_t ext;
  taps_t      taps;

  pf_ctx_store u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .issue_i (issue),
      .block_i (block),
      .update_i(update),
      .desc_o  (desc),
      .ext_o   (ext),
      .taps_o  (taps)
  );

  // SCHEDULE
  int cycles;
  bit iss_valid[MaxCycles];
  int iss_ctx[MaxCycles];
  logic [15:0] iss_seq[MaxCycles];
  logic [3:0] iss_gen[MaxCycles];
  bit iss_restart[MaxCycles];
  int iss_life[MaxCycles];  // generation count that does not wrap
  pf_cfg_t iss_cfg[MaxCycles];
  int iss_apply[MaxCycles];  // update applied at this block, or -1
  bit iss_early[MaxCycles];  // its update is written within 16 cycles
  int wr_update[MaxCycles];  // update written in this cycle, or -1

  int updates;
  int upd_ctx[MaxUpdates];
  logic [3:0] upd_gen[MaxUpdates];
  int upd_life[MaxUpdates];
  logic [15:0] upd_target[MaxUpdates];
  int upd_source[MaxUpdates];  // issue cycle of the block that formed it
  int upd_write[MaxUpdates];
  int upd_apply[MaxUpdates];  // issue cycle of the target, or -1
  tap_store_t upd_delta[MaxUpdates];
  pf_frame_t upd_frame[MaxUpdates];
  phase_t upd_freq[MaxUpdates];

  int cyc_of_seq[CONTEXTS][SeqSpace];

  // Planning state per context
  int owner[GROUPS];
  logic [15:0] seq_next[CONTEXTS];
  logic [3:0] gen_now[CONTEXTS];
  int life_now[CONTEXTS];
  bit restart_due[CONTEXTS];
  bit early_now[CONTEXTS];
  pf_cfg_t cfg_now[CONTEXTS];

  // Coverage
  int dist_hits[MaxDist+1];
  int stale_after_restart;
  int pending_at_restart;
  int earliest_writes;
  int saturations;
  int applies;
  int back_to_back;
  int min_spacing;  // applies whose target came exactly Spacing cycles after the source
  int full_pending;  // applies that found PENDING updates waiting
  int full_store;  // cycles with every pending slot of a context valid in the store
  bit d_seen[9];
  int apply_dist[NearDist+1];  // applies by distance to the context's previous block
  int after_apply_dist[NearDist+1];  // blocks by distance to an applying block
  int restart_dist[NearDist+1];  // restarts by distance to the context's previous block
  int locked_blocks;  // blocks that took a locked frame state
  int zero_dist_applies;  // applies of a record pushed in its target's tag cycle, seen in the store
  int idle_records;  // records formed with adapt_en clear and applied
  int position_wraps;  // blocks whose frame position wrapped past the pilot period

  function automatic logic [UPD_LOG2_W-1:0] smallest_log2(input int groups);
    int log2;
    log2 = 0;
    while ((1 << log2) * PENDING < update_delay(SHARE_W'(groups))) log2++;
    return UPD_LOG2_W'(log2);
  endfunction

  function automatic logic [PERIOD_W-1:0] pick_period();
    int periods[6] = '{0, PERIOD_MIN, PERIOD_MIN + 1, 90, PERIOD_MAX - 1, PERIOD_MAX};
    int choice;
    choice = rand_range(0, 7);
    return PERIOD_W'((choice < 6) ? periods[choice] : rand_range(PERIOD_MIN, PERIOD_MAX));
  endfunction

  // New generation with the groups now in owner[], smallest legal period
  task automatic configure(input int ctx, input bit adapt, input int extra_log2);
    int groups;
    groups = 0;
    for (int g = 0; g < GROUPS; g++) if (owner[g] == ctx) groups++;
    cfg_now[ctx]              = CFG_RESET;
    cfg_now[ctx].groups       = SHARE_W'(groups);
    cfg_now[ctx].delay        = DELAY_W'(update_delay(SHARE_W'(groups)));
    cfg_now[ctx].adapt_en     = adapt;
    cfg_now[ctx].upd_log2     = UPD_LOG2_W'(int'(smallest_log2(groups)) + extra_log2);
    cfg_now[ctx].pilot_period = pick_period();
    gen_now[ctx]              = gen_now[ctx] + 4'd1;
    life_now[ctx]             = life_now[ctx] + 1;
    restart_due[ctx]          = 1'b1;
    early_now[ctx]            = 1'b0;
    if (groups > 0) d_seen[groups] = 1'b1;
  endtask

  task automatic run_rounds(input int rounds, input int bubble_pct);
    int ctx;
    for (int r = 0; r < rounds; r++) begin
      for (int slot = 0; slot < ROUND_SLOTS; slot++) begin
        if (cycles >= MaxCycles - Drain) $fatal(1, "schedule longer than MaxCycles");
        ctx = owner[slot%GROUPS];
        iss_valid[cycles] = 1'b0;
        iss_apply[cycles] = -1;
        wr_update[cycles] = -1;
        if (ctx >= 0 && rand_range(0, 99) >= bubble_pct) begin
          iss_valid[cycles]              = 1'b1;
          iss_ctx[cycles]                = ctx;
          iss_seq[cycles]                = seq_next[ctx];
          iss_gen[cycles]                = gen_now[ctx];
          iss_life[cycles]               = life_now[ctx];
          iss_restart[cycles]            = restart_due[ctx];
          iss_cfg[cycles]                = cfg_now[ctx];
          iss_early[cycles]              = early_now[ctx];
          cyc_of_seq[ctx][seq_next[ctx]] = cycles;
          restart_due[ctx]               = 1'b0;
          seq_next[ctx]                  = seq_next[ctx] + 16'd1;
        end
        cycles++;
      end
    end
  endtask

  function automatic tap_store_t random_delta();
    tap_store_t delta;
    int kind;
    kind = rand_range(0, 99);
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          if (kind < 80) begin
            delta[o][i][t].re = TAP_STORE_W'(rand_range(-4096, 4095));
            delta[o][i][t].im = TAP_STORE_W'(rand_range(-4096, 4095));
          end else if (kind < 95) begin
            delta[o][i][t].re = TAP_STORE_W'(rand_range(-(1 << 18), (1 << 18) - 1));
            delta[o][i][t].im = TAP_STORE_W'(rand_range(-(1 << 18), (1 << 18) - 1));
          end else begin
            delta[o][i][t].re = TAP_STORE_W'(rand32());
            delta[o][i][t].im = TAP_STORE_W'(rand32());
          end
        end
      end
    end
    return delta;
  endfunction

  // Record writes: one per cycle, in source order per context, at most
  // UPDATE_DEADLINE cycles after the source and never after the target's
  // issue cycle. Every period end forms one, with a zero delta when adapt_en
  // is clear.
  task automatic plan_updates();
    int          last_write [CONTEXTS];
    logic [15:0] seq0       [CONTEXTS];
    int          ctx;
    int          span;
    int          n;
    int          id;
    int          target_cyc;
    int          low;
    int          high;
    int          want;
    int          chosen;
    int          choice;
    logic [15:0] target;
    int          dist_turn;
    int          early_turn;
    dist_turn  = MinDist;
    early_turn = 0;
    for (int c = 0; c < CONTEXTS; c++) begin
      last_write[c] = -1;
      seq0[c]       = '0;
    end
    updates = 0;
    for (int t = 0; t < cycles; t++) begin
      if (!iss_valid[t]) continue;
      ctx = iss_ctx[t];
      if (iss_restart[t]) seq0[ctx] = iss_seq[t];
      n    = int'(16'(iss_seq[t] - seq0[ctx]));
      span = 1 << iss_cfg[t].upd_log2;
      if (((n + 1) % span) != 0) continue;
      if (updates >= MaxUpdates) $fatal(1, "too many updates");
      id             = updates++;
      target         = iss_seq[t] + 16'(iss_cfg[t].delay);
      upd_ctx[id]    = ctx;
      upd_gen[id]    = iss_gen[t];
      upd_life[id]   = iss_life[t];
      upd_target[id] = target;
      upd_delta[id]  = iss_cfg[t].adapt_en ? random_delta() : '0;
      upd_frame[id]  = pf_frame_t'(rand32());
      upd_freq[id]   = phase_t'(rand32());
      upd_source[id] = t;
      upd_apply[id]  = -1;
      target_cyc     = cyc_of_seq[ctx][target];
      // The generation field wraps, so the bench matches its own count
      if (target_cyc > t && iss_life[target_cyc] == iss_life[t]) begin
        low = (t + 1 > last_write[ctx] + 1) ? t + 1 : last_write[ctx] + 1;
        high = (t + UPDATE_DEADLINE < target_cyc) ? t + UPDATE_DEADLINE : target_cyc;
        choice = rand_range(0, 99);
        if (iss_early[t]) begin
          // Every other early write is late by 1 to 15 cycles in turn
          want = low + ((early_turn % 2 == 0) ? 0 : (early_turn / 2) % 16);
          early_turn++;
        end else if (choice < 35) want = target_cyc - rand_range(MinDist, MaxDist);
        else if (choice < 70) begin
          // Distances in turn, so that the long ones are reached as often as the short
          want = target_cyc - dist_turn;
          dist_turn = (dist_turn == MaxDist) ? MinDist : dist_turn + 1;
        end else if (choice < 85) want = low;
        else want = high;
        iss_apply[target_cyc] = id;
        upd_apply[id] = target_cyc;
        if (!iss_cfg[t].adapt_en) idle_records++;
      end else begin
        // Target never issued in this generation
        low  = (t + 1 > last_write[ctx] + 1) ? t + 1 : last_write[ctx] + 1;
        high = t + UPDATE_DEADLINE;
        if (high > low + 30) high = low + 30;
        want = rand_range(low, high);
        target_cyc = -1;
      end
      if (want < low) want = low;
      if (want > high) want = high;
      chosen = -1;
      for (int w = want; w <= high && chosen < 0; w++) begin
        if (w < cycles && wr_update[w] < 0) chosen = w;
      end
      for (int w = want - 1; w >= low && chosen < 0; w--) begin
        if (w < cycles && wr_update[w] < 0) chosen = w;
      end
      if (chosen < 0) begin
        if (target_cyc >= 0) $fatal(1, "no write cycle for update %0d", id);
        continue;
      end
      wr_update[chosen] = id;
      upd_write[id]     = chosen;
      last_write[ctx]   = chosen;
      if (target_cyc >= 0) begin
        if (target_cyc - chosen < MinDist) $fatal(1, "update %0d planned too late", id);
        if (target_cyc - t < Spacing) $fatal(1, "target of update %0d issued too early", id);
        if (target_cyc - t == Spacing) min_spacing++;
        if (target_cyc - chosen <= MaxDist) dist_hits[target_cyc-chosen]++;
        if (chosen == t + 1) earliest_writes++;
      end
    end
  endtask

  // Scenarios, built up front into the schedule
  task automatic plan_schedule();
    int a;
    int b;
    int c;
    int groups;
    for (int k = 0; k < CONTEXTS; k++) begin
      seq_next[k]    = 16'(rand32());
      gen_now[k]     = 4'(rand32());
      life_now[k]    = 0;
      restart_due[k] = 1'b1;
      cfg_now[k]     = CFG_RESET;
      for (int s = 0; s < SeqSpace; s++) cyc_of_seq[k][s] = -1;
    end
    for (int g = 0; g < GROUPS; g++) owner[g] = -1;
    cycles = 0;

    // One context owning every slot, D = 48, so block n + D comes exactly
    // Spacing cycles after block n
    a = CONTEXTS - 1;
    for (int g = 0; g < GROUPS; g++) owner[g] = a;
    configure(a, 1'b1, 0);
    run_rounds(36, 0);

    // Two contexts alternating slot by slot
    b = 0;
    for (int g = 0; g < GROUPS; g++) owner[g] = (g % 2 == 0) ? a : b;
    configure(a, 1'b1, 0);
    configure(b, 1'b1, 0);
    run_rounds(16, 0);

    // Three contexts with gaps (A - B A), then the same with bubbles
    if (CONTEXTS >= 3) begin
      c = 1;
      for (int g = 0; g < GROUPS; g++) owner[g] = -1;
      owner[0] = a;
      owner[2] = b;
      owner[3] = a;
      owner[6] = c;
      configure(a, 1'b1, 0);
      configure(b, 1'b1, 0);
      configure(c, 1'b1, 0);
      run_rounds(12, 0);
      run_rounds(12, 25);
    end

    // Five groups at the shortest legal period (4 blocks for D = 30) with every
    // record written within 16 cycles of its source, so that all PENDING
    // entries of the context fill before the oldest is due
    for (int g = 0; g < GROUPS; g++) owner[g] = (g < 5) ? a : b;
    configure(a, 1'b1, 0);
    configure(b, 1'b1, 0);
    early_now[a] = 1'b1;
    run_rounds(36, 0);

    // Every delay from one group to eight, a second context on the rest
    for (groups = 1; groups <= GROUPS; groups++) begin
      for (int g = 0; g < GROUPS; g++) owner[g] = (g < groups) ? a : b;
      configure(a, 1'b1, 0);
      if (groups < GROUPS) configure(b, 1'b1, 0);
      run_rounds(10, 0);
    end

    // The same context at distances 1 to NearDist, ending each round at
    // slot 32 - d so that the restart at slot 0 comes d cycles after the last
    // block, with updates still in flight
    for (int d = 1; d <= NearDist; d++) begin
      for (int g = 0; g < GROUPS; g++) begin
        owner[g] = (g == 0 || (g % d == GROUPS % d)) ? a : b;
      end
      configure(a, 1'b1, 0);
      if (d > 1) configure(b, 1'b1, 0);
      run_rounds(12, 0);
      configure(a, 1'b1, 0);
      run_rounds(12, 0);
    end

    // Random ownership, restarts with updates in flight, adaptation switched
    // on and off without a restart
    for (int phase = 0; phase < 56; phase++) begin
      for (int k = 0; k < CONTEXTS; k++) begin
        if (rand_range(0, 2) == 0) begin
          // Regroup or soft reset
          for (int g = 0; g < GROUPS; g++)
          if (owner[g] == k && rand_range(0, 1) == 0) owner[g] = -1;
          for (int g = 0; g < GROUPS; g++) if (owner[g] < 0 && rand_range(0, 3) == 0) owner[g] = k;
          configure(k, rand_range(0, 7) != 0, (rand_range(0, 3) == 0) ? 1 : 0);
        end else if (rand_range(0, 5) == 0) begin
          cfg_now[k].adapt_en = !cfg_now[k].adapt_en;
        end
      end
      run_rounds(rand_range(2, 7), rand_range(0, 1) * rand_range(0, 40));
    end

    for (int t = cycles; t < cycles + Drain; t++) begin
      iss_valid[t] = 1'b0;
      iss_apply[t] = -1;
      wr_update[t] = -1;
    end
  endtask

  // REFERENCE MODEL
  // A block takes the frame state and frequency of the last record applied
  // at or before it in its generation, and its frame position is
  // (n * P) mod pilot_period with n counted from the restart block.
  tap_store_t                model_taps     [CONTEXTS];
  tail_t                     model_tail     [CONTEXTS];
  pf_frame_t                 model_frame    [CONTEXTS];
  phase_t                    model_freq     [CONTEXTS];
  longint                    model_blocks   [CONTEXTS];
  taps_t                     expect_taps    [    Ring];
  ext_block_t                expect_ext     [    Ring];
  pf_frame_t                 expect_frame   [    Ring];
  phase_t                    expect_freq    [    Ring];
  logic       [PERIOD_W-1:0] expect_position[    Ring];
  in_block_t                 block_ring     [    Ring];

  function automatic logic signed [TAP_STORE_W-1:0] clamp_add(
      input logic signed [TAP_STORE_W-1:0] a, input logic signed [TAP_STORE_W-1:0] b);
    int sum;
    sum = int'(a) + int'(b);
    if (sum > (1 << (TAP_STORE_W - 1)) - 1) begin
      saturations++;
      return TAP_STORE_W'((1 << (TAP_STORE_W - 1)) - 1);
    end
    if (sum < -(1 << (TAP_STORE_W - 1))) begin
      saturations++;
      return TAP_STORE_W'(-(1 << (TAP_STORE_W - 1)));
    end
    return TAP_STORE_W'(sum);
  endfunction

  task automatic model_issue(input int t);
    int         ctx;
    tap_store_t h;
    in_block_t  data;
    ctx = iss_ctx[t];
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < SAMPLES; s++) begin
        data[p][s] = csample_t'(rand32());
      end
    end
    block_ring[t%Ring] = data;

    if (iss_restart[t]) begin
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int k = 0; k < TAPS; k++) begin
            h[o][i][k].re = (o == i && k == (TAPS - 1) / 2) ? TAP_STORE_W'(1 << 20) : '0;
            h[o][i][k].im = '0;
          end
        end
      end
      model_tail[ctx]   = '0;
      model_frame[ctx]  = '0;
      model_freq[ctx]   = '0;
      model_blocks[ctx] = 0;
    end else begin
      h = model_taps[ctx];
      model_blocks[ctx]++;
    end
    if (iss_apply[t] >= 0) begin
      applies++;
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int k = 0; k < TAPS; k++) begin
            h[o][i][k].re = clamp_add(h[o][i][k].re, upd_delta[iss_apply[t]][o][i][k].re);
            h[o][i][k].im = clamp_add(h[o][i][k].im, upd_delta[iss_apply[t]][o][i][k].im);
          end
        end
      end
      if (t > 0 && iss_valid[t-1] && iss_ctx[t-1] == ctx) back_to_back++;
      model_frame[ctx] = upd_frame[iss_apply[t]];
      model_freq[ctx]  = upd_freq[iss_apply[t]];
    end
    model_taps[ctx] = h;
    expect_frame[t%Ring] = model_frame[ctx];
    expect_freq[t%Ring] = model_freq[ctx];
    expect_position[t%Ring] = '0;
    if (iss_cfg[t].pilot_period != '0) begin
      expect_position[t%Ring] = PERIOD_W'((model_blocks[ctx] * P) % iss_cfg[t].pilot_period);
      if (model_blocks[ctx] > 0 && expect_position[t%Ring] < P) position_wraps++;
    end
    if (model_frame[ctx].locked) locked_blocks++;

    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int k = 0; k < TAPS; k++) begin
          expect_taps[t%Ring][o][i][k].re = TAP_W'(h[o][i][k].re >>> 10);
          expect_taps[t%Ring][o][i][k].im = TAP_W'(h[o][i][k].im >>> 10);
        end
      end
    end
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < TAPS - 1; s++) expect_ext[t%Ring][p][s] = model_tail[ctx][p][s];
      for (int s = 0; s < SAMPLES; s++) expect_ext[t%Ring][p][TAPS-1+s] = data[p][s];
      for (int s = 0; s < TAPS - 1; s++) model_tail[ctx][p][s] = data[p][SAMPLES-TAPS+1+s];
    end
  endtask

  // CHECKER
  int checks;

  task automatic check_outputs(input int cyc);
    int t;
    bit expect_valid;
    t = cyc - AT_FFE;
    expect_valid = (t >= 0) && iss_valid[t];
    if (desc.valid !== expect_valid) begin
      $fatal(1, "cycle %0d: desc_o.valid %0b, expected %0b", cyc, desc.valid, expect_valid);
    end
    checks++;
    if (!expect_valid) return;
    if (32'(desc.ctx) != iss_ctx[t] || desc.seq !== iss_seq[t] || desc.gen !== iss_gen[t] ||
        desc.restart !== iss_restart[t] || desc.cfg !== iss_cfg[t]) begin
      $fatal(1, "cycle %0d: descriptor of the block issued in cycle %0d differs", cyc, t);
    end
    if (desc.frame !== expect_frame[t%Ring] || desc.frame_pos !== expect_position[t%Ring]) begin
      $fatal(
          1,
          "cycle %0d: ctx %0d seq %0d (issued %0d, update %0d): frame (%b, %0d) at %0d, expected (%b, %0d) at %0d",
          cyc, iss_ctx[t], iss_seq[t], t, iss_apply[t], desc.frame.locked, desc.frame.qp,
          desc.frame_pos, expect_frame[t%Ring].locked, expect_frame[t%Ring].qp,
          expect_position[t%Ring]);
    end
    if (desc.freq !== expect_freq[t%Ring]) begin
      $fatal(1, "cycle %0d: ctx %0d seq %0d (issued %0d, update %0d): frequency %0d, expected %0d",
             cyc, iss_ctx[t], iss_seq[t], t, iss_apply[t], desc.freq, expect_freq[t%Ring]);
    end
    if (taps !== expect_taps[t%Ring]) begin
      for (int o = 0; o < POLS; o++) begin
        for (int i = 0; i < POLS; i++) begin
          for (int k = 0; k < TAPS; k++) begin
            if (taps[o][i][k] !== expect_taps[t%Ring][o][i][k]) begin
              $display("  h[%0d][%0d][%0d] = (%0d, %0d), expected (%0d, %0d)", o, i, k,
                       taps[o][i][k].re, taps[o][i][k].im, expect_taps[t%Ring][o][i][k].re,
                       expect_taps[t%Ring][o][i][k].im);
            end
          end
        end
      end
      $fatal(1, "cycle %0d: taps of ctx %0d seq %0d (issued %0d, update %0d) differ", cyc,
             iss_ctx[t], iss_seq[t], t, iss_apply[t]);
    end
    if (ext !== expect_ext[t%Ring]) begin
      $fatal(1, "cycle %0d: extended block of ctx %0d seq %0d (issued %0d) differs", cyc,
             iss_ctx[t], iss_seq[t], t);
    end
    checks += 4;
  endtask

  // STIMULUS
  task automatic drive(input int cyc);
    int id;
    issue = '0;
    if (cyc < cycles && iss_valid[cyc]) begin
      issue.valid   = 1'b1;
      issue.ctx     = CTX_W'(iss_ctx[cyc]);
      issue.seq     = iss_seq[cyc];
      issue.epoch   = EPOCH_W'(rand32());
      issue.gen     = iss_gen[cyc];
      issue.restart = iss_restart[cyc];
      issue.cfg     = iss_cfg[cyc];
      model_issue(cyc);
    end else begin
      issue.seq = 16'(rand32());
      issue.ctx = CTX_W'(rand32());
    end

    if (cyc >= LAT_INGRESS && iss_valid[cyc-LAT_INGRESS]) begin
      block = block_ring[(cyc-LAT_INGRESS)%Ring];
    end else begin
      for (int p = 0; p < POLS; p++) begin
        for (int s = 0; s < SAMPLES; s++) block[p][s] = csample_t'(rand32());
      end
    end

    update = '0;
    id = (cyc < cycles) ? wr_update[cyc] : -1;
    if (id >= 0) begin
      update.valid  = 1'b1;
      update.ctx    = CTX_W'(upd_ctx[id]);
      update.gen    = upd_gen[id];
      update.target = upd_target[id];
      update.delta  = upd_delta[id];
      update.frame  = upd_frame[id];
      update.freq   = upd_freq[id];
    end else begin
      update.ctx    = CTX_W'(rand32() % CONTEXTS);
      update.target = 16'(rand32());
      update.frame  = pf_frame_t'(rand32());
      update.freq   = phase_t'(rand32());
    end
  endtask

  // Distances between blocks of one context that meet in the pipeline
  task automatic count_distances();
    int last_cyc    [CONTEXTS];
    bit last_applied[CONTEXTS];
    int ctx;
    int d;
    for (int k = 0; k < CONTEXTS; k++) begin
      last_cyc[k]     = -1;
      last_applied[k] = 1'b0;
    end
    for (int t = 0; t < cycles; t++) begin
      if (!iss_valid[t]) continue;
      ctx = iss_ctx[t];
      d   = t - last_cyc[ctx];
      if (last_cyc[ctx] >= 0 && d <= NearDist) begin
        if (iss_apply[t] >= 0) apply_dist[d]++;
        if (last_applied[ctx]) after_apply_dist[d]++;
        if (iss_restart[t]) restart_dist[d]++;
      end
      last_cyc[ctx]     = t;
      last_applied[ctx] = iss_apply[t] >= 0;
    end
  endtask

  // Updates waiting when each applied one is due, written and not yet applied
  task automatic count_pending();
    int waiting;
    int most;
    most = 0;
    for (int id = 0; id < updates; id++) begin
      if (upd_apply[id] < 0) continue;
      waiting = 0;
      for (int j = id; j < updates && upd_source[j] < upd_apply[id]; j++) begin
        if (upd_ctx[j] == upd_ctx[id] && upd_life[j] == upd_life[id] && upd_write[j] < upd_apply[id] &&
            upd_apply[j] >= upd_apply[id]) begin
          waiting++;
        end
      end
      if (waiting > PENDING)
        $fatal(1, "update %0d found %0d pending, more than PENDING", id, waiting);
      if (waiting == PENDING) full_pending++;
      if (waiting > most) most = waiting;
    end
    $display("ctx_store: at most %0d updates pending, %0d applies with all %0d", most,
             full_pending, PENDING);
  endtask

  // Count the stale updates that reach the store after their restart
  task automatic count_restart_cases();
    int restart_cyc[CONTEXTS];
    int id;
    for (int k = 0; k < CONTEXTS; k++) restart_cyc[k] = -1;
    for (int t = 0; t < cycles; t++) begin
      if (iss_valid[t] && iss_restart[t]) restart_cyc[iss_ctx[t]] = t;
      id = wr_update[t];
      if (id >= 0 && restart_cyc[upd_ctx[id]] >= 0) begin
        if (iss_life[restart_cyc[upd_ctx[id]]] != upd_life[id]) stale_after_restart++;
      end
    end
    // Updates written before a restart whose targets were cut off by it
    for (int t = 0; t < cycles; t++) begin
      id = wr_update[t];
      if (id >= 0 && cyc_of_seq[upd_ctx[id]][upd_target[id]] < 0) pending_at_restart++;
      else if (id >= 0 && iss_life[cyc_of_seq[upd_ctx[id]][upd_target[id]]] != upd_life[id])
        pending_at_restart++;
    end
  endtask

  initial begin
    int seed;
    seed_random(32'h1234_5678);
    if ($value$plusargs("seed=%d", seed)) seed_random(32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9));
    plan_schedule();
    plan_updates();
    count_restart_cases();
    count_distances();
    count_pending();
    $display("ctx_store: %0d cycles, %0d updates planned", cycles, updates);

    issue  = '0;
    block  = '0;
    update = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int cyc = 0; cyc < cycles + Drain; cyc++) begin
      @(negedge clk);
      check_outputs(cyc);
      drive(cyc);
      // The fill is read from the store itself, so a planning slip cannot hide it
      for (int c = 0; c < CONTEXTS; c++) if (&u_dut.pend_valid_q[c]) full_store++;
      if (u_dut.check_apply && u_dut.snap_push_q[u_dut.head]) zero_dist_applies++;
    end

    // The bench checks its own reach
    for (int d = MinDist; d <= MaxDist; d++) begin
      if (dist_hits[d] == 0) $fatal(1, "no update written %0d cycles before its target", d);
    end
    for (int g = 1; g <= GROUPS; g++) begin
      if (!d_seen[g]) $fatal(1, "delay %0d not exercised", update_delay(SHARE_W'(g)));
    end
    for (int d = 1; d <= NearDist; d++) begin
      if (apply_dist[d] == 0 || after_apply_dist[d] == 0 || restart_dist[d] == 0) begin
        $fatal(1, "distance %0d: %0d applies, %0d blocks after an apply, %0d restarts", d,
               apply_dist[d], after_apply_dist[d], restart_dist[d]);
      end
    end
    if (stale_after_restart == 0 || pending_at_restart == 0 || earliest_writes == 0 ||
        saturations == 0 || back_to_back == 0 || min_spacing == 0 || full_pending == 0 ||
        full_store == 0 || locked_blocks == 0 || position_wraps == 0 || zero_dist_applies == 0 ||
        idle_records == 0) begin
      $fatal(
          1,
          "coverage hole: stale %0d, cut off %0d, earliest %0d, saturated %0d, b2b %0d, spacing %0d, full %0d/%0d, locked %0d, wraps %0d, distance zero %0d, idle %0d",
          stale_after_restart, pending_at_restart, earliest_writes, saturations, back_to_back,
          min_spacing, full_pending, full_store, locked_blocks, position_wraps, zero_dist_applies,
          idle_records);
    end
    $display("ctx_store: %0d applies, %0d stale writes after restart, %0d cut off, %0d saturated",
             applies, stale_after_restart, pending_at_restart, saturations);
    $display("ctx_store: %0d cycles with all %0d pending slots of a context valid", full_store,
             PENDING);
    $display("ctx_store: %0d blocks with a locked frame state, %0d frame position wraps",
             locked_blocks, position_wraps);
    $display(
        "ctx_store: %0d applies at write-to-issue distance zero, %0d records without adaptation",
        zero_dist_applies, idle_records);
    for (int d = 1; d <= NearDist; d++) begin
      $display("ctx_store: distance %0d: %0d applies, %0d blocks after an apply, %0d restarts", d,
               apply_dist[d], after_apply_dist[d], restart_dist[d]);
    end
    $display("PASS");
    $display("ctx_store: %0d checks passed", checks);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: ctx_store bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
