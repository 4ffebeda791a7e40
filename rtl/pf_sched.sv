// Calendar scheduler with round-boundary commits, block issue and drain.

`include "pf_assert.svh"

module pf_sched
  import pf_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // register bank
    input  pf_ctx_req_t [CONTEXTS-1:0]              req_i,
    output logic        [CONTEXTS-1:0]              commit_ack_o,
    output logic        [CONTEXTS-1:0]              reset_ack_o,
    // ingress
    input  logic        [CONTEXTS-1:0][        2:0] level_i,
    input  logic        [CONTEXTS-1:0][  SEQ_W-1:0] head_seq_i,
    output logic        [CONTEXTS-1:0]              accept_o,
    output logic        [CONTEXTS-1:0]              flush_o,
    output logic                                    pop_o,
    output logic        [   CTX_W-1:0]              pop_ctx_o,
    // issue and egress ownership
    output pf_desc_t                                issue_o,
    output logic                                    owner_valid_o,
    output logic        [   CTX_W-1:0]              owner_ctx_o,
    input  logic        [CONTEXTS-1:0]              queue_empty_i,
    // context state
    output pf_cfg_t     [CONTEXTS-1:0]              active_cfg_o,
    output logic        [CONTEXTS-1:0][EPOCH_W-1:0] epoch_o,
    output logic        [CONTEXTS-1:0][  GEN_W-1:0] gen_o,
    output logic        [CONTEXTS-1:0][  GEN_W-1:0] keep_gen_o,
    output logic        [CONTEXTS-1:0]              soft_reset_o,
    output logic        [CONTEXTS-1:0]              commit_pending_o,
    output logic        [CONTEXTS-1:0]              reset_pending_o,
    output logic        [CONTEXTS-1:0]              draining_o,
    // calendar state
    output logic        [  SLOT_W-1:0]              slot_o,
    output logic        [        23:0]              round_o,
    output logic        [  GROUPS-1:0][        3:0] group_owner_o,
    output logic        [  GROUPS-1:0]              group_held_o,
    output logic        [  GROUPS-1:0]              group_draining_o,
    // events
    output logic        [CONTEXTS-1:0]              underrun_o,
    output logic        [CONTEXTS-1:0]              commit_reject_o
);

  localparam int unsigned ROUND_W = 24;
  localparam int unsigned SAMPLE_SLOT = COMMIT_SAMPLE_SLOT - 1;  // requests sampled at its end
  localparam int unsigned LAST_SLOT = ROUND_SLOTS - 1;
  localparam int unsigned STEPS = ROUND_SLOTS - COMMIT_SAMPLE_SLOT;
  localparam int unsigned STEP_CTX = (CONTEXTS + STEPS - 1) / STEPS;  // commits checked per cycle
  localparam int unsigned IDLE_MAX = EGRESS_OWN_DELAY + 1;
  localparam int unsigned IDLE_W = $clog2(IDLE_MAX + 1);
  localparam int unsigned KEEP_SPAN = 1 << (GEN_W - 1);  // gen_q - keep_gen_q stays below it

  `PF_STATIC_ASSERT(g_groups_fit, GROUPS == (1 << GROUP_W),
                    "groups are indexed by the low slot bits")
  `PF_STATIC_ASSERT(g_slots_fit, ROUND_SLOTS == (1 << SLOT_W), "slot counter wraps at a round")
  `PF_STATIC_ASSERT(g_steps_fit, STEP_CTX * STEPS >= CONTEXTS, "commit steps cover every context")
  `PF_STATIC_ASSERT(g_window_fit, COMMIT_SAMPLE_SLOT == ROUND_SLOTS - GROUPS,
                    "commit steps use the slot index low bits")
  `PF_STATIC_ASSERT(g_owner_fits, CTX_W <= 4, "group owner ports are 4 bits")
  `PF_STATIC_ASSERT(g_delay_fits, update_delay(SHARE_W'(GROUPS)) < (1 << DELAY_W),
                    "update delay of a full share fits its field")
  `PF_STATIC_ASSERT(g_keep_span, AT_EGRESS < (KEEP_SPAN - 1) * ROUND_SLOTS,
                    "a block in flight spans fewer generations than keep_gen trails")
  `PF_STATIC_ASSERT(g_delay_legal, (PENDING << UPD_LOG2_MAX) >= update_delay(SHARE_W'(GROUPS)),
                    "a full share has a legal update period")

  // CALENDAR
  logic [SLOT_W-1:0] slot_q;
  logic [ROUND_W-1:0] round_q;
  logic sample_slot;
  logic step_slot;
  logic last_slot;
  logic [GROUP_W-1:0] step;

  // GROUPS IN FORCE
  logic [GROUPS-1:0] group_valid_q;
  logic [GROUPS-1:0] group_valid_d;
  logic [GROUPS-1:0][CTX_W-1:0] group_owner_q;
  logic [GROUPS-1:0][CTX_W-1:0] group_owner_d;

  // GROUPS BEING COMMITTED
  logic [GROUPS-1:0] work_valid_q;
  logic [GROUPS-1:0] work_valid_d;
  logic [GROUPS-1:0][CTX_W-1:0] work_owner_q;
  logic [GROUPS-1:0][CTX_W-1:0] work_owner_d;
  logic [SHARE_W-1:0] work_free_q;  // free groups in the working copy
  logic [SHARE_W-1:0] work_free_d;

  // CONTEXT STATE
  pf_cfg_t [CONTEXTS-1:0] cfg_q;
  pf_cfg_t [CONTEXTS-1:0] cfg_d;
  logic [CONTEXTS-1:0][EPOCH_W-1:0] epoch_q;
  logic [CONTEXTS-1:0][EPOCH_W-1:0] epoch_d;
  logic [CONTEXTS-1:0][GEN_W-1:0] gen_q;
  logic [CONTEXTS-1:0][GEN_W-1:0] gen_d;
  logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen_q;  // oldest generation egress keeps
  logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen_d;
  logic [CONTEXTS-1:0] keep_far;  // keep_gen_q trails gen_q by KEEP_SPAN - 1
  logic [CONTEXTS-1:0] soft_reset_q;
  logic [CONTEXTS-1:0] soft_reset_d;
  logic [CONTEXTS-1:0] restart_q;  // next block issued starts a generation
  logic [CONTEXTS-1:0] restart_d;
  logic [CONTEXTS-1:0] draining_q;
  logic [CONTEXTS-1:0] draining_d;
  logic [CONTEXTS-1:0][IDLE_W-1:0] idle_q;  // cycles since the last issue, saturating
  logic [CONTEXTS-1:0][IDLE_W-1:0] idle_d;
  logic [CONTEXTS-1:0] flush_q;
  logic [CONTEXTS-1:0] flush_d;
  logic [CONTEXTS-1:0] reject_q;
  logic [CONTEXTS-1:0] reject_d;

  // SAMPLED REQUESTS
  logic [CONTEXTS-1:0] commit_pending_q;
  logic [CONTEXTS-1:0] commit_pending_d;
  logic [CONTEXTS-1:0] reset_pending_q;
  logic [CONTEXTS-1:0] reset_pending_d;
  logic [CONTEXTS-1:0] drain_done_q;
  logic [CONTEXTS-1:0] drain_done_d;
  pf_cfg_t [CONTEXTS-1:0] shadow_q;
  logic [CONTEXTS-1:0][GROUPS-1:0] own_mask_q;  // groups before the commit
  logic [CONTEXTS-1:0][SHARE_W-1:0] own_count_q;

  // COMMIT RESULTS
  logic [CONTEXTS-1:0] commit_ok_q;
  logic [CONTEXTS-1:0] commit_ok_d;
  logic [CONTEXTS-1:0] commit_refused_q;
  logic [CONTEXTS-1:0] commit_refused_d;
  logic [CONTEXTS-1:0] drain_start_q;
  logic [CONTEXTS-1:0] drain_start_d;
  logic [STEP_CTX-1:0] lane_steal;  // a step took a group of another context
  logic [STEP_CTX-1:0] lane_valid;
  logic [STEP_CTX-1:0][CTX_W-1:0] lane_ctx;
  logic [STEP_CTX-1:0] lane_ok;
  logic [STEP_CTX-1:0] lane_drain;
  logic [GROUPS-1:0] step_valid;  // groups after the last commit of the cycle
  logic [GROUPS-1:0][CTX_W-1:0] step_owner;
  logic [SHARE_W-1:0] step_free;

  // ROUND START
  logic [CONTEXTS-1:0] restart_change;

  // ISSUE
  logic cur_valid;
  logic [CTX_W-1:0] cur_owner;
  logic cur_valid_q;
  logic [CTX_W-1:0] cur_owner_q;
  logic [GROUP_W-1:0] next_group;
  logic cur_held;
  logic cur_ready;
  logic issue;

  logic [CONTEXTS-1:0][GROUPS-1:0] held_groups;
  logic [CONTEXTS-1:0][GROUPS-1:0] own_groups;
  logic [CONTEXTS-1:0] drain_now;

  function automatic logic [SHARE_W-1:0] count_groups(input logic [GROUPS-1:0] mask);
    logic [SHARE_W-1:0] count;
    count = '0;
    for (int g = 0; g < GROUPS; g++) begin
      count = count + SHARE_W'(mask[g]);
    end
    return count;
  endfunction

  // Lowest-numbered groups of a mask, at most count of them. Each group is
  // ranked by its own prefix count, so no carry ripples across the groups.
  function automatic logic [GROUPS-1:0] lowest_groups(input logic [GROUPS-1:0] mask,
                                                      input logic [SHARE_W-1:0] count);
    logic [GROUPS-1:0] pick;
    for (int g = 0; g < GROUPS; g++) begin
      pick[g] = mask[g] && (count_groups(mask & GROUPS'((1 << g) - 1)) < count);
    end
    return pick;
  endfunction

  function automatic logic cfg_legal(input pf_format_e format, input logic [SHARE_W-1:0] groups,
                                     input logic [PERIOD_W-1:0] period,
                                     input logic [UPD_LOG2_W-1:0] upd_log2);
    logic format_ok;
    logic groups_ok;
    logic period_ok;
    logic upd_ok;
    logic delay_ok;
    format_ok = FORMATS_BUILT[format];
    groups_ok = 32'(groups) <= GROUPS;
    period_ok = (period == '0) || ((32'(period) >= PERIOD_MIN) && (32'(period) <= PERIOD_MAX));
    upd_ok = 32'(upd_log2) <= UPD_LOG2_MAX;
    delay_ok = (PENDING << upd_log2) >= update_delay(groups);
    return format_ok && groups_ok && period_ok && upd_ok && delay_ok;
  endfunction

  // SLOT AND ROUND
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      round_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (slot_q == SLOT_W'(LAST_SLOT)) begin
        round_q <= round_q + 1'b1;
      end
    end
  end

  assign sample_slot = slot_q == SLOT_W'(SAMPLE_SLOT);
  assign step_slot   = slot_q >= SLOT_W'(COMMIT_SAMPLE_SLOT);
  assign last_slot   = slot_q == SLOT_W'(LAST_SLOT);
  assign step        = slot_q[GROUP_W-1:0];

  // GROUP MASKS
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int g = 0; g < GROUPS; g++) begin
        own_groups[c][g] = group_valid_q[g] && (group_owner_q[g] == CTX_W'(c));
      end
      held_groups[c] = draining_q[c] ? '0 : own_groups[c];
      accept_o[c]    = |held_groups[c];
    end
  end

  // SAMPLE POINT
  // Requests are acknowledged in the last cycle of the sample slot and their
  // levels and shadow registers are captured at its end. A drained context is
  // released from the working copy here, so every commit of the round sees
  // its groups as free.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      drain_now[c]    = draining_q[c] && (idle_q[c] == IDLE_W'(IDLE_MAX)) && queue_empty_i[c];
      commit_ack_o[c] = sample_slot && req_i[c].commit;
      reset_ack_o[c]  = sample_slot && req_i[c].soft_reset;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (sample_slot && req_i[c].commit) begin
        shadow_q[c] <= req_i[c].shadow;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_mask_q  <= '0;
      own_count_q <= '0;
    end else if (sample_slot) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        own_mask_q[c]  <= drain_now[c] ? '0 : own_groups[c];
        own_count_q[c] <= drain_now[c] ? '0 : count_groups(own_groups[c]);
      end
    end
  end

  // COMMIT STEPS
  // Slots 24 to 31 check the sampled commits in context order, STEP_CTX per
  // cycle, against a working copy of the groups. The copy goes into force at
  // the end of slot 31.
  // A context's own groups change only in its own step, so the masks and
  // counts captured at the sample point stay valid, and only the free groups
  // ripple from one commit to the next.
  for (genvar j = 0; j < STEP_CTX; j++) begin : g_lane
    int unsigned index;
    logic [CTX_W-1:0] next_ctx;
    logic [CTX_W-1:0] ctx;
    logic in_range;
    logic go;  // commit pending
    pf_format_e format;
    logic [PERIOD_W-1:0] period;
    logic [UPD_LOG2_W-1:0] upd_log2;
    logic legal;
    logic [GROUPS-1:0] shrink;
    logic [GROUPS-1:0] own;
    logic [SHARE_W-1:0] own_count;
    logic [SHARE_W-1:0] want;
    logic [SHARE_W-1:0] kept;
    logic [GROUPS-1:0] keep;
    logic [GROUPS-1:0] valid_in;
    logic [GROUPS-1:0][CTX_W-1:0] owner_in;
    logic [SHARE_W-1:0] free_in;
    logic [GROUPS-1:0] valid_out;
    logic [GROUPS-1:0][CTX_W-1:0] owner_out;
    logic [SHARE_W-1:0] free_out;
    logic fits;

    // Lane operands are registered a cycle ahead, so the slot decode and the
    // context multiplexers stay off the commit ripple. The legality check runs
    // in the step from the lane's copy of the shadow, because at the sample
    // point the shadow can carry the APB write of the same cycle.
    assign index    = sample_slot ? 32'(j) : (32'(step) + 1) * STEP_CTX + 32'(j);
    assign next_ctx = (index < CONTEXTS) ? CTX_W'(index) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx       <= '0;
        in_range  <= 1'b0;
        go        <= 1'b0;
        format    <= FMT_BPSK;
        period    <= '0;
        upd_log2  <= '0;
        own       <= '0;
        own_count <= '0;
        want      <= '0;
        shrink    <= '0;
      end else if (sample_slot) begin
        ctx <= next_ctx;
        in_range <= index < CONTEXTS;
        go <= req_i[next_ctx].commit;
        format <= req_i[next_ctx].shadow.format;
        period <= req_i[next_ctx].shadow.pilot_period;
        upd_log2 <= req_i[next_ctx].shadow.upd_log2;
        own <= drain_now[next_ctx] ? '0 : own_groups[next_ctx];
        own_count <= drain_now[next_ctx] ? '0 : count_groups(own_groups[next_ctx]);
        want <= req_i[next_ctx].shadow.groups;
        shrink <= lowest_groups(own_groups[next_ctx], req_i[next_ctx].shadow.groups);
      end else if (step_slot) begin
        ctx       <= next_ctx;
        in_range  <= index < CONTEXTS;
        go        <= commit_pending_q[next_ctx];
        format    <= shadow_q[next_ctx].format;
        period    <= shadow_q[next_ctx].pilot_period;
        upd_log2  <= shadow_q[next_ctx].upd_log2;
        own       <= own_mask_q[next_ctx];
        own_count <= own_count_q[next_ctx];
        want      <= shadow_q[next_ctx].groups;
        shrink    <= lowest_groups(own_mask_q[next_ctx], shadow_q[next_ctx].groups);
      end
    end

    assign lane_valid[j] = step_slot && in_range;
    assign lane_ctx[j]   = ctx;

    if (j == 0) begin : g_first
      assign valid_in = work_valid_q;
      assign owner_in = work_owner_q;
      assign free_in  = work_free_q;
    end else begin : g_next
      assign valid_in = g_lane[j-1].valid_out;
      assign owner_in = g_lane[j-1].owner_out;
      assign free_in  = g_lane[j-1].free_out;
    end

    assign kept          = (want == '0) ? own_count : want;
    assign fits          = 32'(want) <= 32'(own_count) + 32'(free_in);
    assign legal         = cfg_legal(format, want, period, upd_log2);
    assign lane_ok[j]    = lane_valid[j] && go && legal && fits;
    assign lane_drain[j] = lane_ok[j] && (want == '0) && (own != '0);

    // Growing keeps every group and takes the lowest free ones, and shrinking
    // keeps the lowest. Zero keeps the groups reserved.
    always_comb begin
      if (want == '0) begin
        keep = own;
      end else if (want >= own_count) begin
        keep = own | lowest_groups(~valid_in, want - own_count);
      end else begin
        keep = shrink;
      end
    end

    assign lane_steal[j] = lane_ok[j] && |(keep & valid_in & ~own);

    always_comb begin
      valid_out = valid_in;
      owner_out = owner_in;
      free_out  = free_in;
      if (lane_ok[j]) begin
        free_out = free_in + own_count - kept;
        for (int g = 0; g < GROUPS; g++) begin
          if (keep[g]) begin
            valid_out[g] = 1'b1;
            owner_out[g] = ctx;
          end else if (own[g]) begin
            valid_out[g] = 1'b0;
            owner_out[g] = '0;
          end
        end
      end
    end
  end

  assign step_valid = g_lane[STEP_CTX-1].valid_out;
  assign step_owner = g_lane[STEP_CTX-1].owner_out;
  assign step_free  = g_lane[STEP_CTX-1].free_out;

  always_comb begin
    work_valid_d     = work_valid_q;
    work_owner_d     = work_owner_q;
    work_free_d      = work_free_q;
    commit_pending_d = commit_pending_q;
    reset_pending_d  = reset_pending_q;
    drain_done_d     = drain_done_q;
    commit_ok_d      = commit_ok_q;
    commit_refused_d = commit_refused_q;
    drain_start_d    = drain_start_q;

    if (sample_slot) begin
      for (int g = 0; g < GROUPS; g++) begin
        work_valid_d[g] = group_valid_q[g] && !drain_now[group_owner_q[g]];
        work_owner_d[g] = work_valid_d[g] ? group_owner_q[g] : '0;
      end
      work_free_d = count_groups(~work_valid_d);
      for (int c = 0; c < CONTEXTS; c++) begin
        commit_pending_d[c] = req_i[c].commit;
        reset_pending_d[c] = req_i[c].soft_reset;
        drain_done_d[c] = drain_now[c];
      end
      commit_ok_d = '0;
      commit_refused_d = '0;
      drain_start_d = '0;
    end else if (step_slot) begin
      work_valid_d = step_valid;
      work_owner_d = step_owner;
      work_free_d  = step_free;
      for (int j = 0; j < STEP_CTX; j++) begin
        if (lane_valid[j]) begin
          commit_ok_d[lane_ctx[j]] = lane_ok[j];
          commit_refused_d[lane_ctx[j]] = commit_pending_q[lane_ctx[j]] && !lane_ok[j];
          drain_start_d[lane_ctx[j]] = lane_drain[j];
        end
      end
    end

    if (last_slot) begin
      commit_pending_d = '0;
      reset_pending_d  = '0;
    end
  end

  // ROUND START
  // Everything decided in the steps takes effect at the end of slot 31, so
  // slot 0 already issues with the new calendar and configuration.
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      restart_change[c] = (shadow_q[c].format != cfg_q[c].format) ||
          (shadow_q[c].groups != cfg_q[c].groups) ||
          (shadow_q[c].pilot_period != cfg_q[c].pilot_period) ||
          (shadow_q[c].upd_log2 != cfg_q[c].upd_log2) ||
          (shadow_q[c].foe_alpha != cfg_q[c].foe_alpha) ||
          (shadow_q[c].sym_level != cfg_q[c].sym_level);
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      keep_far[c] = (gen_q[c] - keep_gen_q[c]) == GEN_W'(KEEP_SPAN - 1);
    end
  end

  always_comb begin
    group_valid_d = group_valid_q;
    group_owner_d = group_owner_q;
    cfg_d         = cfg_q;
    epoch_d       = epoch_q;
    gen_d         = gen_q;
    keep_gen_d    = keep_gen_q;
    restart_d     = restart_q;
    draining_d    = draining_q;
    soft_reset_d  = '0;
    flush_d       = '0;
    reject_d      = '0;

    for (int c = 0; c < CONTEXTS; c++) begin
      if (issue && (cur_owner == CTX_W'(c))) begin
        restart_d[c] = 1'b0;
      end
    end

    if (last_slot) begin
      group_valid_d = work_valid_d;
      group_owner_d = work_owner_d;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (commit_ok_d[c]) begin
          cfg_d[c]       = shadow_q[c];
          cfg_d[c].delay = DELAY_W'(update_delay(shadow_q[c].groups));
          draining_d[c]  = drain_start_d[c];
        end else if (drain_done_q[c]) begin
          draining_d[c] = 1'b0;
        end

        if (commit_ok_d[c] || reset_pending_q[c]) begin
          epoch_d[c] = epoch_q[c] + 1'b1;
        end

        if ((commit_ok_d[c] && restart_change[c]) || reset_pending_q[c]) begin
          gen_d[c]     = gen_q[c] + 1'b1;
          restart_d[c] = 1'b1;
        end

        // Restarting commits drag keep_gen_q along once it trails by
        // KEEP_SPAN - 1, so the egress window never wraps. A block reaches
        // egress at most KEEP_SPAN - 1 round starts after its issue (two with
        // this pipeline), so it is never older than the moved value.
        if (reset_pending_q[c]) begin
          keep_gen_d[c]   = gen_q[c] + 1'b1;
          soft_reset_d[c] = 1'b1;
        end else if (commit_ok_d[c] && restart_change[c] && keep_far[c]) begin
          keep_gen_d[c] = keep_gen_q[c] + 1'b1;
        end

        flush_d[c]  = reset_pending_q[c] || (commit_ok_d[c] && (shadow_q[c].groups == '0));
        reject_d[c] = commit_refused_d[c];
      end
    end
  end

  // IDLE COUNT
  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (issue && (cur_owner == CTX_W'(c))) begin
        idle_d[c] = IDLE_W'(1);
      end else if (idle_q[c] != IDLE_W'(IDLE_MAX)) begin
        idle_d[c] = idle_q[c] + 1'b1;
      end else begin
        idle_d[c] = idle_q[c];
      end
    end
  end

  // STATE REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q    <= '0;
      group_owner_q    <= '0;
      work_valid_q     <= '0;
      work_owner_q     <= '0;
      work_free_q      <= SHARE_W'(GROUPS);
      cfg_q            <= {CONTEXTS{CFG_RESET}};
      epoch_q          <= '0;
      gen_q            <= '0;
      keep_gen_q       <= '0;
      soft_reset_q     <= '0;
      restart_q        <= '1;
      draining_q       <= '0;
      idle_q           <= {CONTEXTS{IDLE_W'(IDLE_MAX)}};
      flush_q          <= '0;
      reject_q         <= '0;
      commit_pending_q <= '0;
      reset_pending_q  <= '0;
      drain_done_q     <= '0;
      commit_ok_q      <= '0;
      commit_refused_q <= '0;
      drain_start_q    <= '0;
    end else begin
      group_valid_q    <= group_valid_d;
      group_owner_q    <= group_owner_d;
      work_valid_q     <= work_valid_d;
      work_owner_q     <= work_owner_d;
      work_free_q      <= work_free_d;
      cfg_q            <= cfg_d;
      epoch_q          <= epoch_d;
      gen_q            <= gen_d;
      keep_gen_q       <= keep_gen_d;
      soft_reset_q     <= soft_reset_d;
      restart_q        <= restart_d;
      draining_q       <= draining_d;
      idle_q           <= idle_d;
      flush_q          <= flush_d;
      reject_q         <= reject_d;
      commit_pending_q <= commit_pending_d;
      reset_pending_q  <= reset_pending_d;
      drain_done_q     <= drain_done_d;
      commit_ok_q      <= commit_ok_d;
      commit_refused_q <= commit_refused_d;
      drain_start_q    <= drain_start_d;
    end
  end

  // ISSUE
  // The descriptor is combinational from state registers and the ingress
  // level, in the cycle of the pop. A FIFO being flushed in slot 0 counts as
  // empty, because its blocks belong to the old generation.
  // The current group's owner and valid bit are registered from the next
  // slot's entry of the next table, so the slot counter, which decodes into
  // many selects, does not lead the pop into the ingress carry chains.
  assign next_group = slot_q[GROUP_W-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_owner_q <= '0;
    end else begin
      cur_valid_q <= group_valid_d[next_group];
      cur_owner_q <= group_owner_d[next_group];
    end
  end

  assign cur_valid = cur_valid_q;
  assign cur_owner = cur_owner_q;

  assign cur_held  = cur_valid && !draining_q[cur_owner];
  assign cur_ready = (level_i[cur_owner] != '0) && !flush_q[cur_owner];
  assign issue     = cur_held && cur_ready;

  // Only valid waits for the ingress level. The other fields are the owner's
  // whatever the level, to keep the level off the wide descriptor fan-out.
  always_comb begin
    issue_o.valid     = issue;
    issue_o.ctx       = cur_owner;
    issue_o.seq       = head_seq_i[cur_owner];
    issue_o.epoch     = epoch_q[cur_owner];
    issue_o.gen       = gen_q[cur_owner];
    issue_o.restart   = restart_q[cur_owner];
    issue_o.frame     = '0;  // filled in by the context store
    issue_o.freq      = '0;
    issue_o.frame_pos = '0;
    issue_o.cfg       = cfg_q[cur_owner];
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      underrun_o[c] = cur_held && !cur_ready && (cur_owner == CTX_W'(c));
    end
  end

  assign pop_o            = issue;
  assign pop_ctx_o        = cur_owner;
  assign owner_valid_o    = cur_valid;
  assign owner_ctx_o      = cur_owner;

  // STATUS OUTPUTS
  assign flush_o          = flush_q;
  assign commit_reject_o  = reject_q;
  assign active_cfg_o     = cfg_q;
  assign epoch_o          = epoch_q;
  assign gen_o            = gen_q;
  assign keep_gen_o       = keep_gen_q;
  assign soft_reset_o     = soft_reset_q;
  assign commit_pending_o = commit_pending_q;
  assign reset_pending_o  = reset_pending_q;
  assign draining_o       = draining_q;
  assign slot_o           = slot_q;
  assign round_o          = round_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_owner_o[g]    = 4'(group_owner_q[g]);
      group_held_o[g]     = group_valid_q[g] && !draining_q[group_owner_q[g]];
      group_draining_o[g] = group_valid_q[g] && draining_q[group_owner_q[g]];
    end
  end

  // CHECKS
  `PF_ASSERT(issue_valid_a, issue_o.valid == pop_o)
  `PF_ASSERT(cur_valid_a, cur_valid_q == group_valid_q[slot_q[GROUP_W-1:0]])
  `PF_ASSERT(cur_owner_a, cur_owner_q == group_owner_q[slot_q[GROUP_W-1:0]])
  `PF_ASSERT_NEVER(issue_unheld_a, pop_o && !(cur_valid && !draining_q[pop_ctx_o]))
  `PF_ASSERT_NEVER(issue_empty_a, pop_o && (level_i[pop_ctx_o] == '0))
  `PF_ASSERT_NEVER(issue_flush_a, pop_o && flush_o[pop_ctx_o])
  `PF_ASSERT_NEVER(group_steal_a, |lane_steal)
  `PF_ASSERT(free_count_a, work_free_q == count_groups(~work_valid_q))
  `PF_ASSERT(ack_at_sample_a, (|commit_ack_o || |reset_ack_o) |-> sample_slot)
  `PF_ASSERT(reject_at_start_a, |commit_reject_o |-> (slot_q == '0))
  `PF_ASSERT_KNOWN(level_known_a, level_i)
  `PF_ASSERT_KNOWN(queue_empty_known_a, queue_empty_i)
  `PF_ASSERT_KNOWN_IF(issue_known_a, issue_o, pop_o)

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_checks
    `PF_ASSERT(free_owner_a, group_valid_q[g] || (group_owner_q[g] == '0))
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_checks
    // Egress window
    `PF_ASSERT(keep_trail_a, 32'(GEN_W'(gen_q[c] - keep_gen_q[c])) < KEEP_SPAN)
    `PF_ASSERT(keep_reset_a, soft_reset_q[c] |-> (keep_gen_q[c] == gen_q[c]))

    // Share in force matches the groups owned
    `PF_ASSERT(share_held_a, !draining_q[c] |-> (count_groups(own_groups[c]) == cfg_q[c].groups))
    `PF_ASSERT(share_drain_a, draining_q[c] |-> ((own_groups[c] != '0) && (cfg_q[c].groups == '0)))
    `PF_ASSERT_NEVER(accept_drain_a, accept_o[c] && draining_q[c])

    // Service bound: a held group comes round within eight cycles
    `PF_ASSERT(service_a,
               (accept_o[c] && (level_i[c] != '0) && !flush_o[c]) |->
               ##[0:GROUPS-1] ((pop_o && (pop_ctx_o == CTX_W'(c))) || !accept_o[c] || flush_o[c]))
  end

endmodule
