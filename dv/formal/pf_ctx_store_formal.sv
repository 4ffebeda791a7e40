// Formal harness of the context store: each record is applied once, at its target block.

module pf_ctx_store_formal
  import pf_pkg::*;
#(
    parameter int unsigned NUM_W = 4,  // free low bits of sequence numbers and targets
    parameter int unsigned FREE_GEN_W = 2  // free low bits of generations
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    // issue
    input logic                       issue_valid_i,
    input logic      [     CTX_W-1:0] issue_ctx_i,
    input logic      [     NUM_W-1:0] issue_seq_i,
    input logic      [FREE_GEN_W-1:0] issue_gen_i,
    input logic                       issue_restart_i,
    input logic      [   SHARE_W-1:0] issue_groups_i,
    input logic      [UPD_LOG2_W-1:0] issue_upd_log2_i,
    input logic      [  PERIOD_W-1:0] issue_period_i,
    // update
    input logic                       update_valid_i,
    input logic      [     CTX_W-1:0] update_ctx_i,
    input logic      [FREE_GEN_W-1:0] update_gen_i,
    input logic      [     NUM_W-1:0] update_target_i,
    input logic                       track_a_i,
    input logic                       track_b_i,
    input pf_frame_t                  track_frame_i,
    input phase_t                     track_freq_i
);

  localparam int unsigned PTR_W = $clog2(PENDING);
  localparam int unsigned DeltaW = $bits(tap_store_t);
  localparam logic signed [TAP_STORE_W-1:0] TapUnit = TAP_STORE_W'(1) << TAP_GUARD;

  typedef logic [PERIOD_W-1:0] position_t;

  typedef struct packed {
    phase_t    freq;
    pf_frame_t frame;
  } carried_t;  // what a record hands to the blocks from its target on

  function automatic logic seq_after(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1] && (diff != '0);
  endfunction

  // Frame position of the block after one at the given position
  function automatic position_t position_step(input position_t position, input position_t period);
    if (period == '0) return '0;
    if (32'(position) + P >= 32'(period)) return PERIOD_W'(32'(position) + P - 32'(period));
    return PERIOD_W'(32'(position) + P);
  endfunction

  function automatic logic period_legal(input position_t period);
    return (period == '0) || ((32'(period) >= PERIOD_MIN) && (32'(period) <= PERIOD_MAX));
  endfunction

  function automatic logic position_in_range(input position_t position, input position_t period);
    return (period == '0) ? (position == '0) : (position < period);
  endfunction

  // STIMULUS
  // Sequence numbers, targets and generations keep their upper bits at zero.
  // The store only compares them for equality, so this leaves out the wrap
  // of the counters and limits a trace to 2**FREE_GEN_W generations of a
  // context.
  //
  // Every delta is zero except those of the two tracked updates, which add
  // one multiplier step to the real (A) or imaginary (B) part of tap 0 of
  // the X to X filter. That tap starts at zero, so its value at the output
  // counts how often each tracked update reached the block's taps. Likewise
  // only the tracked updates carry a frame state and frequency other than
  // zero, chosen freely when they are written.
  pf_desc_t   issue;
  pf_update_t update;
  logic       take_a;
  logic       take_b;

  always_comb begin
    issue                  = '0;
    issue.valid            = issue_valid_i;
    issue.ctx              = issue_ctx_i;
    issue.seq              = SEQ_W'(issue_seq_i);
    issue.gen              = GEN_W'(issue_gen_i);
    issue.restart          = issue_restart_i;
    issue.cfg              = CFG_RESET;
    issue.cfg.groups       = issue_groups_i;
    issue.cfg.delay        = DELAY_W'(update_delay(issue_groups_i));
    issue.cfg.upd_log2     = issue_upd_log2_i;
    issue.cfg.pilot_period = issue_period_i;

    update                 = '0;
    update.valid           = update_valid_i;
    update.ctx             = update_ctx_i;
    update.gen             = GEN_W'(update_gen_i);
    update.target          = SEQ_W'(update_target_i);
    if (take_a) begin
      update.delta[0][0][0].re = TapUnit;
      update.frame             = track_frame_i;
      update.freq              = track_freq_i;
    end
    if (take_b) begin
      update.delta[0][0][0].im = TapUnit;
      update.frame             = track_frame_i;
      update.freq              = track_freq_i;
    end
  end

  // DUT
  pf_desc_t   desc;
  ext_block_t ext;
  taps_t      taps;

  pf_ctx_store u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .issue_i (issue),
      .block_i ('0),
      .update_i(update),
      .desc_o  (desc),
      .ext_o   (ext),
      .taps_o  (taps)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // One reset at the start, none later
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // CONTEXT HISTORY
  logic      [CONTEXTS-1:0]                 seen_q;  // a block was issued
  logic      [CONTEXTS-1:0][     SEQ_W-1:0] last_seq_q;
  logic      [CONTEXTS-1:0][     GEN_W-1:0] last_gen_q;
  logic      [CONTEXTS-1:0][(1<<GEN_W)-1:0] used_gen_q;
  logic      [CONTEXTS-1:0][   SHARE_W-1:0] groups_q;
  logic      [CONTEXTS-1:0][UPD_LOG2_W-1:0] upd_log2_q;
  position_t [CONTEXTS-1:0]                 period_q;
  position_t [CONTEXTS-1:0]                 last_position_q;
  logic      [CONTEXTS-1:0]                 wrote_q;
  logic      [CONTEXTS-1:0][     GEN_W-1:0] wrote_gen_q;
  logic      [CONTEXTS-1:0][     SEQ_W-1:0] last_target_q;
  logic                                     current;  // update of the generation in issue
  position_t                                issue_position;

  assign current = seen_q[update_ctx_i] && (update.gen == last_gen_q[update_ctx_i]);
  assign issue_position = issue_restart_i ? '0 : position_step(
      last_position_q[issue_ctx_i], issue_period_i
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q          <= '0;
      last_seq_q      <= '0;
      last_gen_q      <= '0;
      used_gen_q      <= '0;
      groups_q        <= '0;
      upd_log2_q      <= '0;
      period_q        <= '0;
      last_position_q <= '0;
      wrote_q         <= '0;
      wrote_gen_q     <= '0;
      last_target_q   <= '0;
    end else begin
      if (issue_valid_i) begin
        seen_q[issue_ctx_i]                <= 1'b1;
        last_seq_q[issue_ctx_i]            <= issue.seq;
        last_gen_q[issue_ctx_i]            <= issue.gen;
        used_gen_q[issue_ctx_i][issue.gen] <= 1'b1;
        groups_q[issue_ctx_i]              <= issue_groups_i;
        upd_log2_q[issue_ctx_i]            <= issue_upd_log2_i;
        period_q[issue_ctx_i]              <= issue_period_i;
        last_position_q[issue_ctx_i]       <= issue_position;
      end
      if (update_valid_i && current) begin
        wrote_q[update_ctx_i]       <= 1'b1;
        wrote_gen_q[update_ctx_i]   <= update.gen;
        last_target_q[update_ctx_i] <= update.target;
      end
    end
  end

  // Last record written
  logic             recent_valid_q;
  logic             recent_current_q;  // of the generation in issue when written
  logic [CTX_W-1:0] recent_ctx_q;
  logic [GEN_W-1:0] recent_gen_q;
  logic [SEQ_W-1:0] recent_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q   <= 1'b0;
      recent_current_q <= 1'b0;
    end else begin
      recent_valid_q   <= update_valid_i;
      recent_current_q <= update_valid_i && current;
    end
  end

  always_ff @(posedge clk_i) begin
    recent_ctx_q    <= update_ctx_i;
    recent_gen_q    <= update.gen;
    recent_target_q <= update.target;
  end

  // ISSUE CONTRACT
  // A record may be written as late as the cycle its target is issued, so
  // the target's issue is not constrained by the records written.
  always_comb begin
    if (!init_q && rst_ni && issue_valid_i) begin
      // A context starts with a restart block, and a restart opens a new generation
      assume (seen_q[issue_ctx_i] || issue_restart_i);
      assume (!issue_restart_i || !used_gen_q[issue_ctx_i][issue.gen]);
      // Within a generation blocks come in sequence with one configuration
      assume (issue_restart_i || ((issue.gen == last_gen_q[issue_ctx_i]) &&
                                  (issue.seq == last_seq_q[issue_ctx_i] + SEQ_W'(1)) &&
                                  (issue_groups_i == groups_q[issue_ctx_i]) &&
                                  (issue_upd_log2_i == upd_log2_q[issue_ctx_i]) &&
                                  (issue_period_i == period_q[issue_ctx_i])));
      // Committed settings are legal
      assume ((issue_groups_i != '0) && (32'(issue_groups_i) <= GROUPS));
      assume (32'(issue_upd_log2_i) <= UPD_LOG2_MAX);
      assume ((PENDING << issue_upd_log2_i) >= update_delay(issue_groups_i));
      assume (period_legal(issue_period_i));
    end
  end

  // UPDATE CONTRACT
  logic [SEQ_W-1:0] lead;
  logic [SEQ_W-1:0] spacing;

  assign lead    = update.target - last_seq_q[update_ctx_i];
  assign spacing = update.target - last_target_q[update_ctx_i];

  always_comb begin
    if (!init_q && rst_ni && update_valid_i) begin
      // An update comes from a block already issued in its generation
      assume (used_gen_q[update_ctx_i][update.gen]);
      if (current) begin
        // Its target is a later block, at most D ahead of the last one issued
        assume (seq_after(update.target, last_seq_q[update_ctx_i]));
        assume (32'(lead) <= update_delay(groups_q[update_ctx_i]));
        // Targets of one generation rise by at least one update period
        assume (!wrote_q[update_ctx_i] || (wrote_gen_q[update_ctx_i] != update.gen) || (seq_after(
            update.target, last_target_q[update_ctx_i]
        ) && (32'(spacing) >= (32'd1 << upd_log2_q[update_ctx_i]))));
      end
    end
  end

  // TRACKED UPDATES
  logic                  a_q;
  logic                  a_current_q;  // of the generation in issue when written
  logic      [CTX_W-1:0] a_ctx_q;
  logic      [GEN_W-1:0] a_gen_q;
  logic      [SEQ_W-1:0] a_target_q;
  pf_frame_t             a_frame_q;
  phase_t                a_freq_q;
  logic      [SEQ_W-1:0] a_span_q;  // update period of its generation
  logic                  b_q;
  logic                  b_current_q;  // of the generation in issue when written
  logic      [CTX_W-1:0] b_ctx_q;
  logic      [GEN_W-1:0] b_gen_q;
  logic      [SEQ_W-1:0] b_target_q;
  pf_frame_t             b_frame_q;
  phase_t                b_freq_q;
  logic                  b_zero_q;  // written in the cycle its target was issued
  logic      [SEQ_W-1:0] b_span_q;

  assign take_a = update_valid_i && track_a_i && !a_q;
  assign take_b = update_valid_i && track_b_i && !b_q && !take_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q         <= 1'b0;
      a_current_q <= 1'b0;
      a_ctx_q     <= '0;
      a_gen_q     <= '0;
      a_target_q  <= '0;
      a_frame_q   <= '0;
      a_freq_q    <= '0;
      a_span_q    <= '0;
      b_q         <= 1'b0;
      b_current_q <= 1'b0;
      b_ctx_q     <= '0;
      b_gen_q     <= '0;
      b_target_q  <= '0;
      b_frame_q   <= '0;
      b_freq_q    <= '0;
      b_zero_q    <= 1'b0;
      b_span_q    <= '0;
    end else begin
      if (take_a) begin
        a_q         <= 1'b1;
        a_current_q <= current;
        a_ctx_q     <= update_ctx_i;
        a_gen_q     <= update.gen;
        a_target_q  <= update.target;
        a_frame_q   <= track_frame_i;
        a_freq_q    <= track_freq_i;
        a_span_q    <= SEQ_W'(1) << upd_log2_q[update_ctx_i];
      end
      if (take_b) begin
        b_q <= 1'b1;
        b_current_q <= current;
        b_ctx_q <= update_ctx_i;
        b_gen_q <= update.gen;
        b_target_q <= update.target;
        b_frame_q <= track_frame_i;
        b_freq_q <= track_freq_i;
        b_zero_q    <= current && issue_valid_i && (issue_ctx_i == update_ctx_i) &&
            (issue.gen == update.gen) && (issue.seq == update.target);
        b_span_q <= SEQ_W'(1) << upd_log2_q[update_ctx_i];
      end
    end
  end

  // DESCRIPTOR DELAY
  pf_desc_t  [LAT_STORE-1:0] issue_q;
  position_t [LAT_STORE-1:0] position_line_q;  // frame position of each block

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q    <= '0;
      position_line_q <= '0;
    end else begin
      issue_q    <= {issue_q[LAT_STORE-2:0], issue};
      position_line_q <= {position_line_q[LAT_STORE-2:0], issue_position};
    end
  end

  // STAGE RECORDS
  // Last block of each context past the check stage (pending pop, generation)
  // and past the merge stage (taps written back), and the tracked updates
  // that are in the store's update register.
  logic      [CONTEXTS-1:0]            checked_q;
  logic      [CONTEXTS-1:0][GEN_W-1:0] checked_gen_q;
  logic      [CONTEXTS-1:0][SEQ_W-1:0] checked_seq_q;
  logic      [CONTEXTS-1:0]            merged_q;
  logic      [CONTEXTS-1:0][GEN_W-1:0] merged_gen_q;
  logic      [CONTEXTS-1:0][SEQ_W-1:0] merged_seq_q;
  position_t [CONTEXTS-1:0]            checked_position_q;
  position_t [CONTEXTS-1:0]            checked_period_q;
  position_t [CONTEXTS-1:0]            merged_position_q;
  position_t [CONTEXTS-1:0]            merged_period_q;
  logic                                a_reg_q;
  logic                                b_reg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q          <= '0;
      checked_gen_q      <= '0;
      checked_seq_q      <= '0;
      merged_q           <= '0;
      merged_gen_q       <= '0;
      merged_seq_q       <= '0;
      checked_position_q <= '0;
      checked_period_q   <= '0;
      merged_position_q  <= '0;
      merged_period_q    <= '0;
      a_reg_q            <= 1'b0;
      b_reg_q            <= 1'b0;
    end else begin
      if (issue_q[1].valid) begin
        checked_q[issue_q[1].ctx]          <= 1'b1;
        checked_gen_q[issue_q[1].ctx]      <= issue_q[1].gen;
        checked_seq_q[issue_q[1].ctx]      <= issue_q[1].seq;
        checked_position_q[issue_q[1].ctx] <= position_line_q[1];
        checked_period_q[issue_q[1].ctx]   <= issue_q[1].cfg.pilot_period;
      end
      if (issue_q[2].valid) begin
        merged_q[issue_q[2].ctx]          <= 1'b1;
        merged_gen_q[issue_q[2].ctx]      <= issue_q[2].gen;
        merged_seq_q[issue_q[2].ctx]      <= issue_q[2].seq;
        merged_position_q[issue_q[2].ctx] <= position_line_q[2];
        merged_period_q[issue_q[2].ctx]   <= issue_q[2].cfg.pilot_period;
      end
      a_reg_q <= take_a;
      b_reg_q <= take_b;
    end
  end

  // Tracked update A or B reaches the block (ctx, gen, seq)
  function automatic logic reaches(input logic taken, input logic taken_current,
                                   input logic [CTX_W-1:0] upd_ctx, input logic [GEN_W-1:0] upd_gen,
                                   input logic [SEQ_W-1:0] upd_target, input logic [CTX_W-1:0] ctx,
                                   input logic [GEN_W-1:0] gen, input logic [SEQ_W-1:0] seq);
    return taken && taken_current && (ctx == upd_ctx) && (gen == upd_gen) &&
        !seq_after(upd_target, seq);
  endfunction

  // Frame states and frequencies that the block (ctx, gen, seq) may hold.
  // Within one update period from its target the block holds those of the
  // tracked record, because the next record of the generation targets a
  // block at least one period later. Past that it holds the zeros of an
  // untracked record or still those of a tracked record that reached it.
  function automatic logic frame_allowed(input carried_t state, input logic [CTX_W-1:0] ctx,
                                         input logic [GEN_W-1:0] gen, input logic [SEQ_W-1:0] seq);
    logic     after_a;
    logic     after_b;
    carried_t a_state;
    carried_t b_state;
    after_a = reaches(a_q, a_current_q, a_ctx_q, a_gen_q, a_target_q, ctx, gen, seq);
    after_b = reaches(b_q, b_current_q, b_ctx_q, b_gen_q, b_target_q, ctx, gen, seq);
    a_state = '{freq: a_freq_q, frame: a_frame_q};
    b_state = '{freq: b_freq_q, frame: b_frame_q};
    if (after_a && (SEQ_W'(seq - a_target_q) < a_span_q)) return state == a_state;
    if (after_b && (SEQ_W'(seq - b_target_q) < b_span_q)) return state == b_state;
    return (state == '0) || (after_a && (state == a_state)) || (after_b && (state == b_state));
  endfunction

  // INVARIANTS
  // These hold in every reachable state and let the proof close by
  // induction. Each context's pending entries form one run of the ring from
  // the read pointer, all of the context's current generation, with targets
  // rising from the read pointer and later than the last block checked. The
  // delta of an entry holds a tracked step exactly when the entry is that
  // tracked update, and the stored taps hold the steps that reached the last
  // block merged.
  typedef logic [PTR_W-1:0] ptr_t;

  logic inv_history;
  logic inv_stages;
  logic inv_update;
  logic inv_ring;
  logic inv_gen;
  logic inv_order;
  logic inv_ahead;
  logic inv_delta;
  logic inv_present;
  logic inv_snap;
  logic inv_taps;
  logic inv_merge;
  logic a_live;
  logic b_live;

  always_comb begin
    pf_desc_t                stage_desc[3];
    logic     [CONTEXTS-1:0] stage_sel [3];
    logic                    a_found;
    logic                    b_found;

    stage_desc[0] = u_dut.tag;
    stage_desc[1] = u_dut.check;
    stage_desc[2] = u_dut.merge;
    stage_sel[0]  = u_dut.tag_sel_q;
    stage_sel[1]  = u_dut.check_sel_q;
    stage_sel[2]  = u_dut.merge_sel_q;

    // The context history agrees with the blocks in flight: the last block
    // issued is the newest one in the tag or check stage or else the last
    // one checked, and the last one checked is the newest one in the merge
    // or output stage if there is one.
    inv_history   = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      logic             found;
      logic [GEN_W-1:0] gen;
      logic [SEQ_W-1:0] seq;
      found = checked_q[c];
      gen   = checked_gen_q[c];
      seq   = checked_seq_q[c];
      for (int j = 1; j >= 0; j--) begin
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c))) begin
          found = 1'b1;
          gen   = issue_q[j].gen;
          seq   = issue_q[j].seq;
        end
      end
      inv_history &= seen_q[c] == found;
      inv_history &= seen_q[c] || (used_gen_q[c] == '0);
      if (seen_q[c]) begin
        inv_history &= (groups_q[c] != '0) && (32'(groups_q[c]) <= GROUPS) && (32'(upd_log2_q[c]) <= UPD_LOG2_MAX) &&
            ((PENDING << upd_log2_q[c]) >= update_delay(groups_q[c]));
      end
      if (found) begin
        inv_history &= (last_gen_q[c] == gen) && (last_seq_q[c] == seq) && used_gen_q[c][gen];
      end
      for (int j = 3; j >= 2; j--) begin
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c)) &&
            !(j == 3 && issue_q[2].valid && (issue_q[2].ctx == CTX_W'(c)))) begin
          inv_history &= checked_q[c] && (checked_gen_q[c] == issue_q[j].gen) && (checked_seq_q[c] == issue_q[j].seq);
        end
      end
      if (issue_q[3].valid && (issue_q[3].ctx == CTX_W'(c))) begin
        inv_history &= merged_q[c] && (merged_gen_q[c] == issue_q[3].gen) && (merged_seq_q[c] == issue_q[3].seq);
      end
      inv_history &= !merged_q[c] || checked_q[c];
      // A block that is not a restart follows the next older block of its
      // context, in flight or recorded
      for (int j = 0; j < 3; j++) begin
        logic             older;
        logic [GEN_W-1:0] older_gen;
        logic [SEQ_W-1:0] older_seq;
        older     = (j == 2) ? merged_q[c] : checked_q[c];
        older_gen = (j == 2) ? merged_gen_q[c] : checked_gen_q[c];
        older_seq = (j == 2) ? merged_seq_q[c] : checked_seq_q[c];
        if (j == 0 && issue_q[1].valid && (issue_q[1].ctx == CTX_W'(c))) begin
          older     = 1'b1;
          older_gen = issue_q[1].gen;
          older_seq = issue_q[1].seq;
        end
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c)) && !issue_q[j].restart) begin
          inv_history &= older && (older_gen == issue_q[j].gen) && (older_seq + SEQ_W'(1) == issue_q[j].seq);
        end
      end
      // Without a block in the merge stage the merge record is the check record
      if (!(issue_q[2].valid && (issue_q[2].ctx == CTX_W'(c)))) begin
        inv_history &= (merged_q[c] == checked_q[c]) && (merged_gen_q[c] == checked_gen_q[c]) &&
            (merged_seq_q[c] == checked_seq_q[c]);
      end
      inv_history &= !checked_q[c] || (seen_q[c] && used_gen_q[c][checked_gen_q[c]]);
      inv_history &= !merged_q[c] || used_gen_q[c][merged_gen_q[c]];
      // Within a generation the merge stage trails the check stage, which
      // trails the issue
      if (merged_q[c] && (merged_gen_q[c] == checked_gen_q[c])) begin
        inv_history &= !seq_after(merged_seq_q[c], checked_seq_q[c]);
      end
      if (checked_q[c] && (checked_gen_q[c] == last_gen_q[c])) begin
        inv_history &= !seq_after(checked_seq_q[c], last_seq_q[c]);
      end
      if (merged_q[c] && (merged_gen_q[c] == last_gen_q[c])) begin
        inv_history &= !seq_after(merged_seq_q[c], last_seq_q[c]);
      end
      inv_history &= (last_seq_q[c][SEQ_W-1:NUM_W] == '0) && (last_gen_q[c][GEN_W-1:FREE_GEN_W] == '0);
      inv_history &= (checked_seq_q[c][SEQ_W-1:NUM_W] == '0) && (checked_gen_q[c][GEN_W-1:FREE_GEN_W] == '0);
      inv_history &= (merged_seq_q[c][SEQ_W-1:NUM_W] == '0) && (merged_gen_q[c][GEN_W-1:FREE_GEN_W] == '0);
      inv_history &= (last_target_q[c][SEQ_W-1:NUM_W] == '0) && (wrote_gen_q[c][GEN_W-1:FREE_GEN_W] == '0);
    end

    // Stage registers follow the issued blocks
    inv_stages = 1'b1;
    for (int j = 0; j < LAT_STORE; j++) begin
      if (issue_q[j].valid) begin
        inv_stages &= used_gen_q[issue_q[j].ctx][issue_q[j].gen] && seen_q[issue_q[j].ctx];
        inv_stages &= (issue_q[j].seq[SEQ_W-1:NUM_W] == '0) && (issue_q[j].gen[GEN_W-1:FREE_GEN_W] == '0);
      end
    end
    for (int j = 0; j < 3; j++) begin
      inv_stages &= stage_desc[j].valid == issue_q[j].valid;
      if (issue_q[j].valid) begin
        inv_stages &= (stage_desc[j] == issue_q[j]) && (stage_sel[j] == (CONTEXTS'(1) << issue_q[j].ctx));
      end
    end
    if (issue_q[1].valid) begin
      inv_stages &= u_dut.ahead_same_q == (issue_q[2].valid && (issue_q[2].ctx == issue_q[1].ctx));
      inv_stages &= u_dut.upd_same_q == (issue_q[1].ctx == u_dut.upd_body_q.ctx);
    end
    inv_stages &= u_dut.upd_issue_same_q ==
        (recent_valid_q && issue_q[0].valid && (issue_q[0].ctx == recent_ctx_q));

    // The update register holds the last update written
    inv_update = (u_dut.upd_valid_q == recent_valid_q);
    if (recent_valid_q) begin
      inv_update &= (u_dut.upd_body_q.ctx == recent_ctx_q) && (u_dut.upd_body_q.gen == recent_gen_q) &&
          (u_dut.upd_body_q.target == recent_target_q);
      inv_update &= u_dut.upd_body_q.delta[0][0][0].re == (a_reg_q ? TapUnit : '0);
      inv_update &= u_dut.upd_body_q.delta[0][0][0].im == (b_reg_q ? TapUnit : '0);
    end
    inv_update &= (a_q || !a_current_q) && (b_q || !b_current_q);
    inv_update &= !a_q || (used_gen_q[a_ctx_q][a_gen_q] && (a_target_q[SEQ_W-1:NUM_W] == '0));
    inv_update &= !b_q || (used_gen_q[b_ctx_q][b_gen_q] && (b_target_q[SEQ_W-1:NUM_W] == '0));
    inv_update &= !recent_valid_q || used_gen_q[recent_ctx_q][recent_gen_q];
    // A current record in the register is the context's last one written,
    // and targets the last block issued or a later one
    inv_update &= !recent_current_q || recent_valid_q;
    // Generations are not reused, so a record of another generation never
    // becomes current
    if (recent_valid_q && !recent_current_q) begin
      inv_update &= !(seen_q[recent_ctx_q] && (last_gen_q[recent_ctx_q] == recent_gen_q));
    end
    if (recent_current_q) begin
      inv_update &= wrote_q[recent_ctx_q] && (wrote_gen_q[recent_ctx_q] == recent_gen_q) &&
          (last_target_q[recent_ctx_q] == recent_target_q);
      if (last_gen_q[recent_ctx_q] == recent_gen_q) begin
        inv_update &= !seq_after(last_seq_q[recent_ctx_q], recent_target_q);
      end
    end
    inv_update &= !a_reg_q || recent_valid_q;
    inv_update &= !b_reg_q || recent_valid_q;
    // A current tracked update in the register is of the generation last
    // checked or of the block in the check stage, so the store takes it
    if (a_reg_q && a_current_q) begin
      inv_update &= (u_dut.ctx_gen_q[a_ctx_q] == a_gen_q) ||
          (issue_q[1].valid && (issue_q[1].ctx == a_ctx_q) && (issue_q[1].gen == a_gen_q));
    end
    if (b_reg_q && b_current_q) begin
      inv_update &= (u_dut.ctx_gen_q[b_ctx_q] == b_gen_q) ||
          (issue_q[1].valid && (issue_q[1].ctx == b_ctx_q) && (issue_q[1].gen == b_gen_q));
    end

    inv_ring  = 1'b1;
    inv_gen   = 1'b1;
    inv_order = 1'b1;
    inv_ahead = 1'b1;
    inv_delta = 1'b1;
    a_found   = 1'b0;
    b_found   = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ptr_t count;
      logic full;
      count = u_dut.wr_ptr_q[c] - u_dut.rd_ptr_q[c];
      full  = &u_dut.pend_valid_q[c];
      inv_ring &= !full || (count == '0);
      inv_gen &= checked_q[c] ? (u_dut.ctx_gen_q[c] == checked_gen_q[c]) : (u_dut.ctx_gen_q[c] == '0);
      for (int k = 0; k < PENDING; k++) begin
        ptr_t                   offset;
        logic                   valid;
        logic       [SEQ_W-1:0] target;
        logic       [GEN_W-1:0] gen;
        tap_store_t             delta;
        logic                   is_a;
        logic                   is_b;
        offset = ptr_t'(k) - u_dut.rd_ptr_q[c];
        valid = u_dut.pend_valid_q[c][k];
        target = u_dut.pend_target_q[c][k];
        gen = u_dut.pend_gen_q[c][k];
        delta = tap_store_t'(u_dut.u_pending.g_flops.mem_q[c*PENDING+k][DeltaW-1:0]);
        is_a   = a_q && a_current_q && (CTX_W'(c) == a_ctx_q) && (gen == a_gen_q) && (target == a_target_q);
        is_b   = b_q && b_current_q && (CTX_W'(c) == b_ctx_q) && (gen == b_gen_q) && (target == b_target_q);
        inv_ring &= full || (valid == (offset < count));
        if (valid) begin
          inv_gen &= (gen == u_dut.ctx_gen_q[c]) && (gen[GEN_W-1:FREE_GEN_W] == '0);
          inv_ahead &= (target[SEQ_W-1:NUM_W] == '0);
          inv_ahead &= !checked_q[c] || seq_after(target, checked_seq_q[c]);
          inv_ahead &= used_gen_q[c][gen];
          if (gen == last_gen_q[c]) begin
            inv_ahead &= wrote_q[c] && (wrote_gen_q[c] == gen) &&
                !seq_after(target, last_target_q[c]);
          end
          inv_delta &= (delta[0][0][0].re == (is_a ? TapUnit : '0)) && (delta[0][0][0].im == (is_b ? TapUnit : '0));
          a_found |= is_a;
          b_found |= is_b;
          // Entries of the generation in issue keep the update period
          // between them and lead the last block issued by at most D
          if (gen == last_gen_q[c]) begin
            inv_order &= !seq_after(
                target, last_seq_q[c]
            ) || (32'(target - last_seq_q[c]) <= update_delay(
                groups_q[c]
            ));
            if (32'(offset) + 1 < (full ? PENDING : 32'(count))) begin
              inv_order &= seq_after(u_dut.pend_target_q[c][ptr_t'(k+1)], target) &&
                  (32'(u_dut.pend_target_q[c][ptr_t'(k+1)] - target) >= (32'd1 << upd_log2_q[c]));
            end
          end
        end
      end
    end

    // A current tracked update is pending from its push until its target
    // passes the check stage or a restart of its context flushes it
    a_live = a_q && a_current_q && !a_reg_q && (u_dut.ctx_gen_q[a_ctx_q] == a_gen_q) &&
        !(checked_q[a_ctx_q] && (checked_gen_q[a_ctx_q] == a_gen_q) && !seq_after(
        a_target_q, checked_seq_q[a_ctx_q]));
    b_live = b_q && b_current_q && !b_reg_q && (u_dut.ctx_gen_q[b_ctx_q] == b_gen_q) &&
        !(checked_q[b_ctx_q] && (checked_gen_q[b_ctx_q] == b_gen_q) && !seq_after(
        b_target_q, checked_seq_q[b_ctx_q]));
    inv_present = (!a_live || a_found) && (!b_live || b_found);

    // The check stage sees the copied tags less the entries popped ahead of
    // it, plus the push forwarded at the copy, which is exactly what the
    // store holds for its context now
    inv_snap = 1'b1;
    if (issue_q[1].valid && !issue_q[1].restart) begin
      inv_snap &= u_dut.head == u_dut.rd_ptr_q[issue_q[1].ctx];
      for (int k = 0; k < PENDING; k++) begin
        inv_snap &= u_dut.head_valid_vec[k] == u_dut.pend_valid_q[issue_q[1].ctx][k];
        if (u_dut.head_valid_vec[k]) begin
          inv_snap &= (u_dut.pend_target_q[issue_q[1].ctx][k] == u_dut.snap_target_q[k]) &&
              (u_dut.pend_gen_q[issue_q[1].ctx][k] == u_dut.snap_gen_q[k]);
        end
      end
    end

    // Stored taps and the merge stage
    inv_taps = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (merged_q[c]) begin
        inv_taps &= u_dut.taps_q[c][0][0][0].re == (reaches(
            a_q,
            a_current_q,
            a_ctx_q,
            a_gen_q,
            a_target_q,
            CTX_W'(c),
            merged_gen_q[c],
            merged_seq_q[c]
        ) ? TapUnit : '0);
        inv_taps &= u_dut.taps_q[c][0][0][0].im == (reaches(
            b_q,
            b_current_q,
            b_ctx_q,
            b_gen_q,
            b_target_q,
            CTX_W'(c),
            merged_gen_q[c],
            merged_seq_q[c]
        ) ? TapUnit : '0);
      end
    end

    inv_merge = 1'b1;
    if (issue_q[2].valid) begin
      logic before_a;
      logic before_b;
      logic at_a;
      logic at_b;
      before_a = !issue_q[2].restart && reaches(
        a_q,
        a_current_q,
        a_ctx_q,
        a_gen_q,
        a_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq - SEQ_W'(1)
      );
      before_b = !issue_q[2].restart && reaches(
        b_q,
        b_current_q,
        b_ctx_q,
        b_gen_q,
        b_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq - SEQ_W'(1)
      );
      at_a = reaches(
        a_q,
        a_current_q,
        a_ctx_q,
        a_gen_q,
        a_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq
      );
      at_b = reaches(
        b_q,
        b_current_q,
        b_ctx_q,
        b_gen_q,
        b_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq
      );
      inv_merge &= u_dut.taps_base_q[0][0][0].re == (before_a ? TapUnit : '0);
      inv_merge &= u_dut.taps_base_q[0][0][0].im == (before_b ? TapUnit : '0);
      inv_merge &= (u_dut.merge_apply_q ? u_dut.pend_rdata.delta[0][0][0].re : '0) == ((at_a && !before_a) ? TapUnit : '0);
      inv_merge &= (u_dut.merge_apply_q ? u_dut.pend_rdata.delta[0][0][0].im : '0) == ((at_b && !before_b) ? TapUnit : '0);
    end
  end

  // Frame positions of the blocks in flight, the records and the store
  logic inv_position;

  always_comb begin
    inv_position = 1'b1;
    for (int j = 0; j < LAT_STORE; j++) begin
      if (issue_q[j].valid) begin
        inv_position &= period_legal(
            issue_q[j].cfg.pilot_period
        ) && position_in_range(
            position_line_q[j], issue_q[j].cfg.pilot_period
        );
        inv_position &= !issue_q[j].restart || (position_line_q[j] == '0);
      end
    end
    if (issue_q[2].valid) begin
      inv_position &= u_dut.position_base_q == position_line_q[2];
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      logic      found;
      position_t position;
      position_t period;
      inv_position &= period_legal(
          period_q[c]
      ) && position_in_range(
          last_position_q[c], period_q[c]
      );
      inv_position &= period_legal(
          checked_period_q[c]
      ) && position_in_range(
          checked_position_q[c], checked_period_q[c]
      );
      inv_position &= period_legal(
          merged_period_q[c]
      ) && position_in_range(
          merged_position_q[c], merged_period_q[c]
      );

      // The last block issued and the records
      found    = checked_q[c];
      position = checked_position_q[c];
      period   = checked_period_q[c];
      for (int j = 1; j >= 0; j--) begin
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c))) begin
          found    = 1'b1;
          position = position_line_q[j];
          period   = issue_q[j].cfg.pilot_period;
        end
      end
      if (found) begin
        inv_position &= (last_position_q[c] == position) && (period_q[c] == period);
      end
      for (int j = 3; j >= 2; j--) begin
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c)) &&
            !(j == 3 && issue_q[2].valid && (issue_q[2].ctx == CTX_W'(c)))) begin
          inv_position &= (checked_position_q[c] == position_line_q[j]) &&
              (checked_period_q[c] == issue_q[j].cfg.pilot_period);
        end
      end
      if (issue_q[3].valid && (issue_q[3].ctx == CTX_W'(c))) begin
        inv_position &= (merged_position_q[c] == position_line_q[3]) &&
            (merged_period_q[c] == issue_q[3].cfg.pilot_period);
      end
      if (!(issue_q[2].valid && (issue_q[2].ctx == CTX_W'(c)))) begin
        inv_position &= (merged_position_q[c] == checked_position_q[c]) &&
            (merged_period_q[c] == checked_period_q[c]);
      end

      // A block that is not a restart steps on from the next older block
      for (int j = 0; j < 3; j++) begin
        position_t older_position;
        position_t older_period;
        older_position = (j == 2) ? merged_position_q[c] : checked_position_q[c];
        older_period   = (j == 2) ? merged_period_q[c] : checked_period_q[c];
        if (j == 0 && issue_q[1].valid && (issue_q[1].ctx == CTX_W'(c))) begin
          older_position = position_line_q[1];
          older_period   = issue_q[1].cfg.pilot_period;
        end
        if (issue_q[j].valid && (issue_q[j].ctx == CTX_W'(c)) && !issue_q[j].restart) begin
          inv_position &= (issue_q[j].cfg.pilot_period == older_period) &&
              (position_line_q[j] == position_step(older_position, older_period));
        end
      end

      // The store keeps the position after the last block merged
      inv_position &= u_dut.position_q[c] == (merged_q[c] ? position_step(
          merged_position_q[c], merged_period_q[c]
      ) : '0);
    end
  end

  // Frame states of the pending entries, the update register, the check
  // and merge stages and the store. An update of the generation in issue
  // targets a block at least one update period away from a tracked one, so
  // it cannot cut a tracked state short.
  logic [5:0] inv_frame;

  function automatic logic spaced(input logic [SEQ_W-1:0] target, input logic [SEQ_W-1:0] tracked,
                                  input logic [SEQ_W-1:0] span);
    return seq_after(target, tracked) ?
        (SEQ_W'(target - tracked) >= span) : (SEQ_W'(tracked - target) >= span);
  endfunction

  always_comb begin
    inv_frame = '1;
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int k = 0; k < PENDING; k++) begin
        logic [SEQ_W-1:0] target;
        logic [GEN_W-1:0] gen;
        logic             is_a;
        logic             is_b;
        target = u_dut.pend_target_q[c][k];
        gen = u_dut.pend_gen_q[c][k];
        is_a   = a_q && a_current_q && (CTX_W'(c) == a_ctx_q) && (gen == a_gen_q) && (target == a_target_q);
        is_b   = b_q && b_current_q && (CTX_W'(c) == b_ctx_q) && (gen == b_gen_q) && (target == b_target_q);
        if (u_dut.pend_valid_q[c][k]) begin
          inv_frame[0] &= u_dut.pend_frame_q[c][k] == (is_a ? a_frame_q : (is_b ? b_frame_q : '0));
          inv_frame[0] &= phase_t'(u_dut.u_pending.g_flops.mem_q[c*PENDING+k] >> DeltaW) ==
              (is_a ? a_freq_q : (is_b ? b_freq_q : '0));
          if (gen == last_gen_q[c]) begin
            if (a_q && a_current_q && (CTX_W'(c) == a_ctx_q) && (gen == a_gen_q) && !is_a) begin
              inv_frame[0] &= spaced(target, a_target_q, a_span_q);
            end
            if (b_q && b_current_q && (CTX_W'(c) == b_ctx_q) && (gen == b_gen_q) && !is_b) begin
              inv_frame[0] &= spaced(target, b_target_q, b_span_q);
            end
          end
        end
      end
      inv_frame[5] &= merged_q[c] ? frame_allowed(
          {u_dut.freq_q[c], u_dut.frame_q[c]}, CTX_W'(c), merged_gen_q[c], merged_seq_q[c]
      ) : ((u_dut.frame_q[c] == '0) && (u_dut.freq_q[c] == '0));
    end

    // Tracked updates and the last update written
    if (a_q && a_current_q) begin
      if (last_gen_q[a_ctx_q] == a_gen_q) begin
        inv_frame[1] &= (a_span_q == (SEQ_W'(1) << upd_log2_q[a_ctx_q])) && wrote_q[a_ctx_q] &&
            (wrote_gen_q[a_ctx_q] == a_gen_q);
      end
      if (wrote_q[a_ctx_q] && (wrote_gen_q[a_ctx_q] == a_gen_q)) begin
        inv_frame[1] &= (last_target_q[a_ctx_q] == a_target_q) ||
            (seq_after(last_target_q[a_ctx_q], a_target_q) &&
             (SEQ_W'(last_target_q[a_ctx_q] - a_target_q) >= a_span_q));
      end
    end
    if (b_q && b_current_q) begin
      if (last_gen_q[b_ctx_q] == b_gen_q) begin
        inv_frame[1] &= (b_span_q == (SEQ_W'(1) << upd_log2_q[b_ctx_q])) && wrote_q[b_ctx_q] &&
            (wrote_gen_q[b_ctx_q] == b_gen_q);
      end
      if (wrote_q[b_ctx_q] && (wrote_gen_q[b_ctx_q] == b_gen_q)) begin
        inv_frame[1] &= (last_target_q[b_ctx_q] == b_target_q) ||
            (seq_after(last_target_q[b_ctx_q], b_target_q) &&
             (SEQ_W'(last_target_q[b_ctx_q] - b_target_q) >= b_span_q));
      end
    end

    if (a_q && a_current_q && b_q && b_current_q && (a_ctx_q == b_ctx_q) && (a_gen_q == b_gen_q)) begin
      inv_frame[1] &= (a_span_q == b_span_q) && spaced(b_target_q, a_target_q, a_span_q);
    end

    // Update register
    if (recent_valid_q) begin
      inv_frame[2] &= u_dut.upd_body_q.frame == (a_reg_q ? a_frame_q : (b_reg_q ? b_frame_q : '0));
      inv_frame[2] &= u_dut.upd_body_q.freq == (a_reg_q ? a_freq_q : (b_reg_q ? b_freq_q : '0));
      if (recent_gen_q == last_gen_q[recent_ctx_q]) begin
        if (a_q && a_current_q && !a_reg_q && (recent_ctx_q == a_ctx_q) && (recent_gen_q == a_gen_q)) begin
          inv_frame[2] &= spaced(recent_target_q, a_target_q, a_span_q);
        end
        if (b_q && b_current_q && !b_reg_q && (recent_ctx_q == b_ctx_q) && (recent_gen_q == b_gen_q)) begin
          inv_frame[2] &= spaced(recent_target_q, b_target_q, b_span_q);
        end
      end
    end

    // Check stage copy
    if (issue_q[1].valid && !issue_q[1].restart) begin
      for (int k = 0; k < PENDING; k++) begin
        if (u_dut.head_valid_vec[k]) begin
          inv_frame[3] &= u_dut.snap_frame_q[k] == u_dut.pend_frame_q[issue_q[1].ctx][k];
        end
      end
    end

    // Merge stage
    if (issue_q[2].valid) begin
      logic before_a;
      logic before_b;
      logic at_a;
      logic at_b;
      before_a = !issue_q[2].restart && reaches(
        a_q,
        a_current_q,
        a_ctx_q,
        a_gen_q,
        a_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq - SEQ_W'(1)
      );
      before_b = !issue_q[2].restart && reaches(
        b_q,
        b_current_q,
        b_ctx_q,
        b_gen_q,
        b_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq - SEQ_W'(1)
      );
      at_a = reaches(
        a_q,
        a_current_q,
        a_ctx_q,
        a_gen_q,
        a_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq
      );
      at_b = reaches(
        b_q,
        b_current_q,
        b_ctx_q,
        b_gen_q,
        b_target_q,
        issue_q[2].ctx,
        issue_q[2].gen,
        issue_q[2].seq
      );
      inv_frame[4] &= issue_q[2].restart ?
          ((u_dut.frame_base_q == '0) && (u_dut.freq_base_q == '0)) :
          frame_allowed(
          {u_dut.freq_base_q, u_dut.frame_base_q},
          issue_q[2].ctx,
          issue_q[2].gen,
          issue_q[2].seq - SEQ_W'(1)
      );
      inv_frame[4] &= frame_allowed(
          {u_dut.freq_next, u_dut.frame_next}, issue_q[2].ctx, issue_q[2].gen, issue_q[2].seq
      );
      if (u_dut.merge_apply_q) begin
        inv_frame[4] &= u_dut.frame_apply_q ==
            ((at_a && !before_a) ? a_frame_q : ((at_b && !before_b) ? b_frame_q : '0));
        inv_frame[4] &= u_dut.pend_rdata.freq ==
            ((at_a && !before_a) ? a_freq_q : ((at_b && !before_b) ? b_freq_q : '0));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      position_inv_a : assert (inv_position);
      frame_ring_a : assert (inv_frame[0]);
      frame_tracked_a : assert (inv_frame[1]);
      frame_register_a : assert (inv_frame[2]);
      frame_snap_a : assert (inv_frame[3]);
      frame_merge_a : assert (inv_frame[4]);
      frame_store_a : assert (inv_frame[5]);
      history_a : assert (inv_history);
      stages_a : assert (inv_stages);
      update_a : assert (inv_update);
      ring_a : assert (inv_ring);
      gen_a : assert (inv_gen);
      order_a : assert (inv_order);
      ahead_a : assert (inv_ahead);
      delta_a : assert (inv_delta);
      present_a : assert (inv_present);
      snap_a : assert (inv_snap);
      taps_a : assert (inv_taps);
      merge_a : assert (inv_merge);
    end
  end

  // PROPERTIES
  // A tracked update is in the taps of every block of its context and
  // generation from its target on, once, and in no other block.
  logic             due_a;
  logic             due_b;
  logic [TAP_W-1:0] expect_re;
  logic [TAP_W-1:0] expect_im;

  assign due_a = a_current_q && (desc.ctx == a_ctx_q) && (desc.gen == a_gen_q) && !seq_after(
      a_target_q, desc.seq
  );
  assign due_b = b_current_q && (desc.ctx == b_ctx_q) && (desc.gen == b_gen_q) && !seq_after(
      b_target_q, desc.seq
  );
  assign expect_re = TAP_W'(due_a);
  assign expect_im = TAP_W'(due_b);

  // The frame position steps by P from the restart block, and the frame
  // state and frequency follow the records applied at or before the block.
  pf_desc_t desc_body;

  always_comb begin
    desc_body           = desc;
    desc_body.frame     = '0;
    desc_body.freq      = '0;
    desc_body.frame_pos = '0;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      desc_delay :
      assert ((desc.valid == issue_q[LAT_STORE-1].valid) &&
                          (!desc.valid || (desc_body == issue_q[LAT_STORE-1])));
      applied_a : assert (!desc.valid || (taps[0][0][0].re == expect_re));
      applied_b : assert (!desc.valid || (taps[0][0][0].im == expect_im));
      frame_pos_a : assert (!desc.valid || (desc.frame_pos == position_line_q[LAT_STORE-1]));
      frame_a :
      assert (!desc.valid || frame_allowed({desc.freq, desc.frame}, desc.ctx, desc.gen, desc.seq));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_both :
      cover (desc.valid && due_a && due_b && (a_ctx_q == b_ctx_q) && (a_gen_q == b_gen_q));
      cover_stale :
      cover (desc.valid && a_q && (desc.ctx == a_ctx_q) && (desc.gen != a_gen_q) && !seq_after(
          a_target_q, desc.seq
      ));
      cover_at_target :
      cover (desc.valid && b_q && (desc.ctx == b_ctx_q) && (desc.seq == b_target_q) &&
                              (desc.gen == b_gen_q) && seq_after(
          b_target_q, a_target_q + SEQ_W'(2)
      ));
      cover_both_pending : cover (a_live && b_live && (a_ctx_q == b_ctx_q) && (a_gen_q == b_gen_q));
      cover_frame_held :
      cover (desc.valid && b_q && (desc.ctx == b_ctx_q) && (desc.gen == b_gen_q) &&
                             (desc.seq == b_target_q + SEQ_W'(1)) && desc.frame.locked);
      cover_position_wrap :
      cover (desc.valid && (desc.frame_pos != '0) && (32'(desc.frame_pos) < P));
      cover_zero_distance :
      cover (desc.valid && b_q && b_zero_q && (desc.ctx == b_ctx_q) && (desc.gen == b_gen_q) &&
             (desc.seq == b_target_q) && (taps[0][0][0].im != '0) && (desc.freq != '0) &&
             (desc.freq == b_freq_q));
      // The forwarded push meets the pop of the block one cycle ahead
      cover_zero_distance_ahead :
      cover (u_dut.check_apply && u_dut.snap_push_q[u_dut.head] && u_dut.ahead_same_q);
    end
  end

  logic unused;
  assign unused = ^{ext, taps};

endmodule
