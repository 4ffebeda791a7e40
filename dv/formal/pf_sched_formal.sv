// Formal harness of the scheduler: service bound, group ownership and issue.

module pf_sched_formal
  import pf_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic        [CONTEXTS-1:0]          commit_i,
    input logic        [CONTEXTS-1:0]          soft_reset_i,
    input pf_format_e  [CONTEXTS-1:0]          format_i,
    input logic        [CONTEXTS-1:0][SHARE_W-1:0] groups_i,
    input logic        [CONTEXTS-1:0]          period_on_i,
    input logic        [CONTEXTS-1:0][UPD_LOG2_W-1:0] upd_log2_i,
    input logic        [CONTEXTS-1:0][2:0]     level_i,
    input logic        [CONTEXTS-1:0]          queue_empty_i
);

  // STIMULUS
  // Only the fields that decide legality, restarts and shares are free. The
  // pilot period takes a legal and an illegal value, and the others keep
  // their reset values because the scheduler only passes them on.
  pf_ctx_req_t [CONTEXTS-1:0] req;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      req[c].commit                = commit_i[c];
      req[c].soft_reset            = soft_reset_i[c];
      req[c].shadow                = CFG_RESET;
      req[c].shadow.format         = format_i[c];
      req[c].shadow.groups         = groups_i[c];
      req[c].shadow.pilot_period   = period_on_i[c] ? PERIOD_W'(PERIOD_MIN) : PERIOD_W'(1);
      req[c].shadow.upd_log2       = upd_log2_i[c];
    end
  end

  // DUT
  logic        [CONTEXTS-1:0]              commit_ack;
  logic        [CONTEXTS-1:0]              reset_ack;
  logic        [CONTEXTS-1:0]              accept;
  logic        [CONTEXTS-1:0]              flush;
  logic                                    pop;
  logic        [   CTX_W-1:0]              pop_ctx;
  pf_desc_t                                issue;
  logic                                    owner_valid;
  logic        [   CTX_W-1:0]              owner_ctx;
  pf_cfg_t     [CONTEXTS-1:0]              active_cfg;
  logic        [CONTEXTS-1:0][EPOCH_W-1:0] epoch;
  logic        [CONTEXTS-1:0][  GEN_W-1:0] gen;
  logic        [CONTEXTS-1:0]              commit_pending;
  logic        [CONTEXTS-1:0]              reset_pending;
  logic        [CONTEXTS-1:0]              draining;
  logic        [  SLOT_W-1:0]              slot;
  logic        [        23:0]              round;
  logic        [  GROUPS-1:0][        3:0] group_owner;
  logic        [  GROUPS-1:0]              group_held;
  logic        [  GROUPS-1:0]              group_draining;
  logic        [CONTEXTS-1:0]              underrun;
  logic        [CONTEXTS-1:0]              commit_reject;

  pf_sched u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req),
      .commit_ack_o    (commit_ack),
      .reset_ack_o     (reset_ack),
      .level_i         (level_i),
      .head_seq_i      ('0),
      .accept_o        (accept),
      .flush_o         (flush),
      .pop_o           (pop),
      .pop_ctx_o       (pop_ctx),
      .issue_o         (issue),
      .owner_valid_o   (owner_valid),
      .owner_ctx_o     (owner_ctx),
      .queue_empty_i   (queue_empty_i),
      .active_cfg_o    (active_cfg),
      .epoch_o         (epoch),
      .gen_o           (gen),
      .commit_pending_o(commit_pending),
      .reset_pending_o (reset_pending),
      .draining_o      (draining),
      .slot_o          (slot),
      .round_o         (round),
      .group_owner_o   (group_owner),
      .group_held_o    (group_held),
      .group_draining_o(group_draining),
      .underrun_o      (underrun),
      .commit_reject_o (commit_reject)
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

  // INGRESS LEVELS
  logic [CONTEXTS-1:0][2:0] level_q;
  logic [CONTEXTS-1:0]      pop_c;
  logic [CONTEXTS-1:0]      pop_c_q;
  logic [CONTEXTS-1:0]      flush_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      pop_c[c] = pop && (pop_ctx == CTX_W'(c));
    end
  end

  always_ff @(posedge clk_i) begin
    level_q <= level_i;
    pop_c_q <= pop_c;
    flush_q <= flush;
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_level
    logic [3:0] floor_level;
    assign floor_level = 4'(level_q[c]) - 4'(pop_c_q[c]);

    always_comb begin
      // The FIFO holds at most four blocks and is empty out of reset
      assume (32'(level_i[c]) <= INGRESS_DEPTH);
      if (init_q || !rst_ni) begin
        assume (level_i[c] == '0);
      end
      // Only a pop or a flush removes a block, and at most one beat comes in
      if (!init_q && rst_ni && !flush_q[c]) begin
        assume (4'(level_i[c]) >= floor_level);
        assume (4'(level_i[c]) <= floor_level + 4'd1);
      end
    end
  end

  // GROUPS PER CONTEXT
  logic [CONTEXTS-1:0][GROUPS-1:0] own;
  logic [CONTEXTS-1:0][GROUPS-1:0] own_q;
  logic [CONTEXTS-1:0][SHARE_W-1:0] own_count;
  logic [CONTEXTS-1:0] commit_pending_q;
  logic [CONTEXTS-1:0] draining_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      own_count[c] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        own[c][g] = (group_held[g] || group_draining[g]) && (group_owner[g] == 4'(c));
        own_count[c] = own_count[c] + SHARE_W'(own[c][g]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    own_q            <= own;
    commit_pending_q <= commit_pending;
    draining_q       <= draining;
  end

  // SHARE OF THE SAMPLED COMMIT
  logic [CONTEXTS-1:0][SHARE_W-1:0] want_q;
  logic [CONTEXTS-1:0][SHARE_W-1:0] share_q;  // share in force a cycle ago
  logic [CONTEXTS-1:0][  GEN_W-1:0] gen_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (commit_ack[c]) begin
        want_q[c] <= groups_i[c];
      end
      share_q[c] <= active_cfg[c].groups;
      gen_q[c]   <= gen[c];
    end
  end

  // SERVICE WAIT
  // Counts the cycles in which a context holds groups and a block but is not
  // served. The run cannot be broken by the level alone, because only a pop or
  // a flush empties the FIFO.
  logic [CONTEXTS-1:0]      unserved;
  logic [CONTEXTS-1:0][3:0] wait_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      unserved[c] = accept[c] && (level_i[c] != '0) && !flush[c] && !pop_c[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        wait_q[c] <= unserved[c] ? wait_q[c] + 4'd1 : 4'd0;
      end
    end
  end

  // PROPERTIES
  logic [GROUP_W-1:0] cur_group;
  assign cur_group = slot[GROUP_W-1:0];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // One issue at most, from a held group of the issued context
      issue_one: assert (issue.valid == pop && (!pop || issue.ctx == pop_ctx));
      issue_held: assert (!pop || (group_held[cur_group] && (group_owner[cur_group] == 4'(pop_ctx)) &&
                                   !draining[pop_ctx] && (level_i[pop_ctx] != '0)));
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic commit_applied;
    logic drain_released;
    logic same_share;

    assign commit_applied = commit_pending_q[c] && !commit_reject[c];
    assign drain_released = draining_q[c] && !draining[c];
    assign same_share     = (slot == '0) && commit_pending_q[c] && (want_q[c] == share_q[c]);

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        // Served within eight cycles
        service: assert (!unserved[c] || (wait_q[c] < 4'(GROUPS - 1)));

        // A share is that many groups, and a draining context keeps its own
        share_count: assert (draining[c] ? ((own[c] != '0) && (active_cfg[c].groups == '0))
                                         : (own_count[c] == active_cfg[c].groups));
      end
      if (rst_ni && !init_q) begin
        // Groups change at a round start, by the context's own commit or drain
        groups_own_commit: assert ((own[c] == own_q[c]) ||
                                   ((slot == '0) && (commit_applied || drain_released)));
        // Growing keeps every group and shrinking keeps a subset. A drain that
        // ends at the round start of a new commit frees the old groups first.
        groups_kept: assert (drain_released || ((own[c] & own_q[c]) == own[c]) ||
                             ((own[c] & own_q[c]) == own_q[c]));
        // A commit of the share in force keeps the groups, restarting or not,
        // unless the context's drain ends at the same round start
        share_kept: assert (!same_share || drain_released || (own[c] == own_q[c]));

        // A restarting commit of a held share while another context's groups move
        cover_same_share: cover (same_share && !commit_reject[c] && (gen[c] != gen_q[c]) &&
                                 (own[c] != '0) && (own != own_q));
      end
    end

    for (genvar d = c + 1; d < CONTEXTS; d++) begin : g_pair
      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          groups_disjoint: assert ((own[c] & own[d]) == '0);
        end
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_issue_each: cover (pop_c_q[0] && pop_c[CONTEXTS-1]);
      cover_grow: cover ((slot == '0) && (own[0] != '0) && (own_q[0] != '0) && (own[0] != own_q[0]));
      cover_drain_end: cover (draining_q[0] && !draining[0]);
      cover_served_late: cover (wait_q[0] == 4'(GROUPS - 2) && pop_c[0]);
    end
  end

  logic unused;
  assign unused = ^{reset_ack, owner_valid, owner_ctx, epoch, reset_pending, round, underrun,
                    issue.seq, issue.epoch, issue.gen, issue.restart, issue.cfg};

endmodule
