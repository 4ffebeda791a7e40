// Formal harness of the context store: each tap update is applied once, at its target block.

module pf_ctx_store_formal
  import pf_pkg::*;
#(
    parameter int unsigned NUM_W = 4,  // free low bits of sequence numbers and targets
    parameter int unsigned FREE_GEN_W = 2  // free low bits of generations
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // issue
    input logic                  issue_valid_i,
    input logic [     CTX_W-1:0] issue_ctx_i,
    input logic [     NUM_W-1:0] issue_seq_i,
    input logic [FREE_GEN_W-1:0] issue_gen_i,
    input logic                  issue_restart_i,
    input logic [   SHARE_W-1:0] issue_groups_i,
    input logic [UPD_LOG2_W-1:0] issue_upd_log2_i,
    // update
    input logic                  update_valid_i,
    input logic [     CTX_W-1:0] update_ctx_i,
    input logic [FREE_GEN_W-1:0] update_gen_i,
    input logic [     NUM_W-1:0] update_target_i,
    input logic                  track_a_i,
    input logic                  track_b_i
);

  localparam int unsigned MARGIN = 4;  // update write to target issue, in cycles
  localparam logic signed [TAP_STORE_W-1:0] TapUnit = TAP_STORE_W'(1) << TAP_GUARD;

  function automatic logic seq_after(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1] && (diff != '0);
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
  // counts how often each tracked update reached the block's taps.
  pf_desc_t   issue;
  pf_update_t update;
  logic       take_a;
  logic       take_b;

  always_comb begin
    issue              = '0;
    issue.valid        = issue_valid_i;
    issue.ctx          = issue_ctx_i;
    issue.seq          = SEQ_W'(issue_seq_i);
    issue.gen          = GEN_W'(issue_gen_i);
    issue.restart      = issue_restart_i;
    issue.cfg          = CFG_RESET;
    issue.cfg.groups   = issue_groups_i;
    issue.cfg.delay    = DELAY_W'(update_delay(issue_groups_i));
    issue.cfg.upd_log2 = issue_upd_log2_i;

    update             = '0;
    update.valid       = update_valid_i;
    update.ctx         = update_ctx_i;
    update.gen         = GEN_W'(update_gen_i);
    update.target      = SEQ_W'(update_target_i);
    if (take_a) begin
      update.delta[0][0][0].re = TapUnit;
    end
    if (take_b) begin
      update.delta[0][0][0].im = TapUnit;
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
  logic [CONTEXTS-1:0]                    seen_q;  // a block was issued
  logic [CONTEXTS-1:0][SEQ_W-1:0]         last_seq_q;
  logic [CONTEXTS-1:0][GEN_W-1:0]         last_gen_q;
  logic [CONTEXTS-1:0][(1<<GEN_W)-1:0]    used_gen_q;
  logic [CONTEXTS-1:0][SHARE_W-1:0]       groups_q;
  logic [CONTEXTS-1:0][UPD_LOG2_W-1:0]    upd_log2_q;
  logic [CONTEXTS-1:0]                    wrote_q;
  logic [CONTEXTS-1:0][GEN_W-1:0]         wrote_gen_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0]         last_target_q;
  logic                                   current;  // update of the generation in issue

  assign current = seen_q[update_ctx_i] && (update.gen == last_gen_q[update_ctx_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q        <= '0;
      last_seq_q    <= '0;
      last_gen_q    <= '0;
      used_gen_q    <= '0;
      groups_q      <= '0;
      upd_log2_q    <= '0;
      wrote_q       <= '0;
      wrote_gen_q   <= '0;
      last_target_q <= '0;
    end else begin
      if (issue_valid_i) begin
        seen_q[issue_ctx_i]                  <= 1'b1;
        last_seq_q[issue_ctx_i]              <= issue.seq;
        last_gen_q[issue_ctx_i]              <= issue.gen;
        used_gen_q[issue_ctx_i][issue.gen]   <= 1'b1;
        groups_q[issue_ctx_i]                <= issue_groups_i;
        upd_log2_q[issue_ctx_i]              <= issue_upd_log2_i;
      end
      if (update_valid_i && current) begin
        wrote_q[update_ctx_i]       <= 1'b1;
        wrote_gen_q[update_ctx_i]   <= update.gen;
        last_target_q[update_ctx_i] <= update.target;
      end
    end
  end

  // Recent update writes, newest first
  logic [MARGIN-2:0]            recent_valid_q;
  logic [MARGIN-2:0][CTX_W-1:0] recent_ctx_q;
  logic [MARGIN-2:0][GEN_W-1:0] recent_gen_q;
  logic [MARGIN-2:0][SEQ_W-1:0] recent_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[MARGIN-3:0], update_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    recent_ctx_q    <= {recent_ctx_q[MARGIN-3:0], update_ctx_i};
    recent_gen_q    <= {recent_gen_q[MARGIN-3:0], update.gen};
    recent_target_q <= {recent_target_q[MARGIN-3:0], update.target};
  end

  // ISSUE CONTRACT
  logic issue_too_soon;

  always_comb begin
    issue_too_soon = update_valid_i && (update_ctx_i == issue_ctx_i) &&
        (update.gen == issue.gen) && (update.target == issue.seq);
    for (int k = 0; k < MARGIN - 1; k++) begin
      issue_too_soon |= recent_valid_q[k] && (recent_ctx_q[k] == issue_ctx_i) &&
          (recent_gen_q[k] == issue.gen) && (recent_target_q[k] == issue.seq);
    end

    if (!init_q && rst_ni && issue_valid_i) begin
      // A context starts with a restart block, and a restart opens a new generation
      assume (seen_q[issue_ctx_i] || issue_restart_i);
      assume (!issue_restart_i || !used_gen_q[issue_ctx_i][issue.gen]);
      // Within a generation blocks come in sequence with one configuration
      assume (issue_restart_i || ((issue.gen == last_gen_q[issue_ctx_i]) &&
                                  (issue.seq == last_seq_q[issue_ctx_i] + SEQ_W'(1)) &&
                                  (issue_groups_i == groups_q[issue_ctx_i]) &&
                                  (issue_upd_log2_i == upd_log2_q[issue_ctx_i])));
      // Committed settings are legal
      assume ((issue_groups_i != '0) && (32'(issue_groups_i) <= GROUPS));
      assume (32'(issue_upd_log2_i) <= UPD_LOG2_MAX);
      assume ((PENDING << issue_upd_log2_i) >= update_delay(issue_groups_i));
      // The target block comes at least four cycles after its update
      assume (!issue_too_soon);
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
        assume (!wrote_q[update_ctx_i] || (wrote_gen_q[update_ctx_i] != update.gen) ||
                (seq_after(update.target, last_target_q[update_ctx_i]) &&
                 (32'(spacing) >= (32'd1 << upd_log2_q[update_ctx_i]))));
      end
    end
  end

  // TRACKED UPDATES
  logic                a_q;
  logic                a_current_q;  // of the generation in issue when written
  logic [  CTX_W-1:0]  a_ctx_q;
  logic [  GEN_W-1:0]  a_gen_q;
  logic [  SEQ_W-1:0]  a_target_q;
  logic                b_q;
  logic                b_current_q;  // of the generation in issue when written
  logic [  CTX_W-1:0]  b_ctx_q;
  logic [  GEN_W-1:0]  b_gen_q;
  logic [  SEQ_W-1:0]  b_target_q;

  assign take_a = update_valid_i && track_a_i && !a_q;
  assign take_b = update_valid_i && track_b_i && !b_q && !take_a;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q         <= 1'b0;
      a_current_q <= 1'b0;
      a_ctx_q     <= '0;
      a_gen_q     <= '0;
      a_target_q  <= '0;
      b_q         <= 1'b0;
      b_current_q <= 1'b0;
      b_ctx_q     <= '0;
      b_gen_q     <= '0;
      b_target_q  <= '0;
    end else begin
      if (take_a) begin
        a_q         <= 1'b1;
        a_current_q <= current;
        a_ctx_q     <= update_ctx_i;
        a_gen_q     <= update.gen;
        a_target_q  <= update.target;
      end
      if (take_b) begin
        b_q         <= 1'b1;
        b_current_q <= current;
        b_ctx_q     <= update_ctx_i;
        b_gen_q     <= update.gen;
        b_target_q  <= update.target;
      end
    end
  end

  // DESCRIPTOR DELAY
  pf_desc_t [LAT_STORE-1:0] issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
    end else begin
      issue_q <= {issue_q[LAT_STORE-2:0], issue};
    end
  end

  // PROPERTIES
  // A tracked update is in the taps of every block of its context and
  // generation from its target on, once, and in no other block.
  logic             due_a;
  logic             due_b;
  logic [TAP_W-1:0] expect_re;
  logic [TAP_W-1:0] expect_im;

  assign due_a = a_current_q && (desc.ctx == a_ctx_q) && (desc.gen == a_gen_q) &&
      !seq_after(a_target_q, desc.seq);
  assign due_b = b_current_q && (desc.ctx == b_ctx_q) && (desc.gen == b_gen_q) &&
      !seq_after(b_target_q, desc.seq);
  assign expect_re = TAP_W'(due_a);
  assign expect_im = TAP_W'(due_b);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      desc_delay: assert ((desc.valid == issue_q[LAT_STORE-1].valid) &&
                          (!desc.valid || (desc == issue_q[LAT_STORE-1])));
      applied_a: assert (!desc.valid || (taps[0][0][0].re == expect_re));
      applied_b: assert (!desc.valid || (taps[0][0][0].im == expect_im));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_both: cover (desc.valid && due_a && due_b && (a_ctx_q == b_ctx_q) && (a_gen_q == b_gen_q));
      cover_stale: cover (desc.valid && a_q && (desc.ctx == a_ctx_q) && (desc.gen != a_gen_q) &&
                          !seq_after(a_target_q, desc.seq));
      cover_at_target: cover (desc.valid && b_q && (desc.ctx == b_ctx_q) && (desc.seq == b_target_q) &&
                              (desc.gen == b_gen_q) && seq_after(b_target_q, a_target_q + SEQ_W'(2)));
    end
  end

  logic unused;
  assign unused = ^{ext, taps};

endmodule
