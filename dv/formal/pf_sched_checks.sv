// Scheduler properties for simulation, bound into pf_sched.

`include "pf_assert.svh"

module pf_sched_checks
  import pf_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input pf_ctx_req_t [CONTEXTS-1:0]      req_i,
    input logic        [CONTEXTS-1:0]      commit_ack_o,
    input logic        [CONTEXTS-1:0][2:0] level_i,
    input logic        [CONTEXTS-1:0]      accept_o,
    input logic        [CONTEXTS-1:0]      flush_o,
    input logic                            pop_o,
    input logic        [   CTX_W-1:0]      pop_ctx_o,
    input pf_desc_t                        issue_o,
    input pf_cfg_t     [CONTEXTS-1:0]      active_cfg_o,
    input logic        [CONTEXTS-1:0]      commit_pending_o,
    input logic        [CONTEXTS-1:0]      draining_o,
    input logic        [  SLOT_W-1:0]      slot_o,
    input logic        [  GROUPS-1:0][3:0] group_owner_o,
    input logic        [  GROUPS-1:0]      group_held_o,
    input logic        [  GROUPS-1:0]      group_draining_o,
    input logic        [CONTEXTS-1:0]      commit_reject_o
);

  // GROUPS PER CONTEXT
  logic [CONTEXTS-1:0][ GROUPS-1:0] own;
  logic [CONTEXTS-1:0][SHARE_W-1:0] own_count;
  logic [ GROUP_W-1:0]              cur_group;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      own_count[c] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        own[c][g] = (group_held_o[g] || group_draining_o[g]) && (group_owner_o[g] == 4'(c));
        own_count[c] = own_count[c] + SHARE_W'(own[c][g]);
      end
    end
  end

  assign cur_group = slot_o[GROUP_W-1:0];

  // SHARE OF THE SAMPLED COMMIT
  logic [CONTEXTS-1:0][SHARE_W-1:0] want_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (commit_ack_o[c]) begin
        want_q[c] <= req_i[c].shadow.groups;
      end
    end
  end

  logic unused;
  assign unused = ^{issue_o.seq, issue_o.epoch, issue_o.gen, issue_o.restart, issue_o.frame,
                    issue_o.freq, issue_o.frame_pos, issue_o.cfg, req_i};

  // ISSUE
  `PF_ASSERT(sched_issue_one_a, (issue_o.valid == pop_o) && (!pop_o || (issue_o.ctx == pop_ctx_o)))
  `PF_ASSERT(sched_issue_held_a,
             pop_o |-> (group_held_o[cur_group] && (group_owner_o[cur_group] == 4'(pop_ctx_o)) &&
                        !draining_o[pop_ctx_o] && (level_i[pop_ctx_o] != '0)))

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic served;
    assign served = pop_o && (pop_ctx_o == CTX_W'(c));

    // Served within a calendar turn of eight slots
    `PF_ASSERT(sched_service_a,
               (accept_o[c] && (level_i[c] != '0) && !flush_o[c] && !served) |->
               ##[1:GROUPS-1] (served || !accept_o[c] || flush_o[c]))

    // Shares
    `PF_ASSERT(sched_share_a, draining_o[c] ? ((own[c] != '0) && (active_cfg_o[c].groups == '0))
                                            : (own_count[c] == active_cfg_o[c].groups))

    // Groups move only at a round start, by the context's own commit or drain
    `PF_ASSERT(sched_own_commit_a,
               (own[c] != $past(own[c])) |->
               ((slot_o == '0) && (($past(commit_pending_o[c]) && !commit_reject_o[c]) ||
                                   ($past(draining_o[c]) && !draining_o[c]))))
    `PF_ASSERT(sched_groups_kept_a,
               ((own[c] != $past(own[c])) && !($past(draining_o[c]) && !draining_o[c])) |->
               (((own[c] & $past(own[c])) == own[c]) || ((own[c] & $past(own[c])) == $past(own[c]))))

    // A commit of the share in force keeps the groups, unless a drain ends with it
    `PF_ASSERT(sched_share_kept_a,
               ((slot_o == '0) && $past(commit_pending_o[c]) &&
                (want_q[c] == $past(active_cfg_o[c].groups)) &&
                !($past(draining_o[c]) && !draining_o[c])) |-> (own[c] == $past(own[c])))

    for (genvar d = c + 1; d < CONTEXTS; d++) begin : g_pair
      `PF_ASSERT(sched_disjoint_a, (own[c] & own[d]) == '0)
    end
  end

endmodule
