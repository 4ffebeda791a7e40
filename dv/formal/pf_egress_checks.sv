// Egress properties for simulation, bound into pf_engine beside pf_egress.

`include "pf_assert.svh"

module pf_egress_checks
  import pf_pkg::*;
(
    input logic                                                                clk_i,
    input logic                                                                rst_ni,
    // issue and soft reset requests at the scheduler
    input pf_desc_t                                                            issue_i,
    input logic     [   CONTEXTS-1:0]                                          reset_ack_i,
    input logic     [     SLOT_W-1:0]                                          slot_i,
    // egress ports
    input pf_desc_t                                                            desc_i,
    input logic     [ OUT_DATA_W-1:0]                                          llr_i,
    input logic     [LLR_COUNT_W-1:0]                                          count_i,
    input logic                                                                lock_i,
    input logic                                                                owner_valid_i,
    input logic     [      CTX_W-1:0]                                          owner_ctx_i,
    input logic                                                                m_axis_tvalid_o,
    input logic     [   CONTEXTS-1:0]                                          m_axis_tready_i,
    input logic     [ OUT_DATA_W-1:0]                                          m_axis_tdata_o,
    input logic     [      CTX_W-1:0]                                          m_axis_tdest_o,
    input logic     [    TUSER_W-1:0]                                          m_axis_tuser_o,
    input logic     [   CONTEXTS-1:0]                                          queue_empty_o,
    input logic     [   CONTEXTS-1:0]                                          overflow_o,
    input logic     [   CONTEXTS-1:0][                       1:0]              reset_drop_o,
    input logic     [   CONTEXTS-1:0]                                          transfer_o,
    // events of the cycle, ahead of their output register
    input logic     [   CONTEXTS-1:0]                                          full_drop,
    input logic     [   CONTEXTS-1:0][                       1:0]              stale_drop,
    input logic     [   CONTEXTS-1:0]                                          sent,
    // queue state
    input logic     [   CONTEXTS-1:0][  $clog2(EGRESS_DEPTH)-1:0]              rd_ptr_q,
    input logic     [   CONTEXTS-1:0][  $clog2(EGRESS_DEPTH)-1:0]              wr_ptr_q,
    input logic     [   CONTEXTS-1:0][$clog2(EGRESS_DEPTH+1)-1:0]              occ_q,
    input logic     [   CONTEXTS-1:0][          EGRESS_DEPTH-1:0][TUSER_W-1:0] tuser_q,
    input logic     [   CONTEXTS-1:0][          EGRESS_DEPTH-1:0]              flushed_q,
    input logic     [   CONTEXTS-1:0]                                          head_valid_q,
    input logic     [   CONTEXTS-1:0]                                          from_ram,
    input logic     [   CONTEXTS-1:0]                                          ready_q
);

  localparam int unsigned ENTRY_W = $clog2(EGRESS_DEPTH);
  localparam int unsigned OCC_W = $clog2(EGRESS_DEPTH + 1);

  localparam int unsigned RESETS_W = 32;
  localparam int unsigned ISSUED_W = 8;  // sequence bits naming a block in flight

  // SOFT RESETS APPLIED
  // A soft reset acknowledged at the sample point is applied at the next
  // round start. The count is wide enough that a block held in a stalled
  // queue never sees it wrap. Queued blocks see each reset one cycle late,
  // because a beat presented in the cycle the reset reaches the queues may
  // still transfer.
  logic [CONTEXTS-1:0]                                  reset_armed_q;
  logic [CONTEXTS-1:0][     RESETS_W-1:0]               resets_q;
  logic [CONTEXTS-1:0][     RESETS_W-1:0]               resets_seen_q;
  logic [CONTEXTS-1:0][(1<<ISSUED_W)-1:0][RESETS_W-1:0] issued_q;  // resets applied at issue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_armed_q <= '0;
      resets_q      <= '0;
      resets_seen_q <= '0;
    end else begin
      resets_seen_q <= resets_q;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (reset_ack_i[c]) begin
          reset_armed_q[c] <= 1'b1;
        end else if (slot_i == SLOT_W'(ROUND_SLOTS - 1)) begin
          reset_armed_q[c] <= 1'b0;
          resets_q[c]      <= resets_q[c] + RESETS_W'(reset_armed_q[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i.valid) begin
      issued_q[issue_i.ctx][issue_i.seq[ISSUED_W-1:0]] <= resets_q[issue_i.ctx];
    end
  end

  // REFERENCE QUEUES
  // One queue per context with the TUSER and LLRs of every block kept. A
  // block is dropped at egress exactly when it was issued before a soft reset
  // of its context that has since been applied: on arrival, or at the head
  // once queued. An arrival at a full queue is dropped as an overflow.
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0][   TUSER_W-1:0] ref_tuser_q;
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0][OUT_DATA_W-1:0] ref_data_q;
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0][  RESETS_W-1:0] ref_resets_q;
  logic [CONTEXTS-1:0][     ENTRY_W-1:0]                 ref_head_q;
  logic [CONTEXTS-1:0][       OCC_W-1:0]                 ref_count_q;
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0]                 ref_flushed;
  logic [RESETS_W-1:0]                                   arrive_resets;

  logic [CONTEXTS-1:0]                                   arrive;
  logic [CONTEXTS-1:0]                                   arrive_stale;
  logic [CONTEXTS-1:0]                                   expect_overflow;
  logic [CONTEXTS-1:0]                                   head_drop;
  logic [CONTEXTS-1:0]                                   head_flushed;
  logic [CONTEXTS-1:0]                                   head_match;
  logic [ TUSER_W-1:0]                                   tuser_in;

  assign tuser_in      = {desc_i.restart, lock_i, desc_i.epoch, desc_i.seq, count_i};
  assign arrive_resets = issued_q[desc_i.ctx][desc_i.seq[ISSUED_W-1:0]];

  logic unused;
  assign unused = ^desc_i.cfg;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      arrive[c] = desc_i.valid && (desc_i.ctx == CTX_W'(c));
      arrive_stale[c] = arrive[c] && (arrive_resets != resets_q[c]);
      for (int i = 0; i < EGRESS_DEPTH; i++) begin
        ref_flushed[c][i] = ref_resets_q[c][i] != resets_seen_q[c];
      end
      expect_overflow[c] = arrive[c] && !arrive_stale[c] && (32'(ref_count_q[c]) == EGRESS_DEPTH);
      head_drop[c] = (stale_drop[c] - 2'(arrive_stale[c])) == 2'd1;
      head_flushed[c] = (ref_count_q[c] != '0) && ref_flushed[c][ref_head_q[c]];
      head_match[c]      = (ref_count_q[c] != '0) && (m_axis_tuser_o == ref_tuser_q[c][ref_head_q[c]]) &&
          (m_axis_tdata_o == ref_data_q[c][ref_head_q[c]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_head_q  <= '0;
      ref_count_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [ENTRY_W-1:0] head;
        logic [  OCC_W-1:0] count;
        logic               leave;

        head  = ref_head_q[c];
        count = ref_count_q[c];
        leave = (sent[c] || head_drop[c]) && (count != '0);
        if (leave) begin
          head  = head + 1'b1;
          count = count - 1'b1;
        end
        if (arrive[c] && !arrive_stale[c] && !expect_overflow[c]) begin
          ref_tuser_q[c][head+ENTRY_W'(count)]  <= tuser_in;
          ref_data_q[c][head+ENTRY_W'(count)]   <= llr_i;
          ref_resets_q[c][head+ENTRY_W'(count)] <= arrive_resets;
          count = count + 1'b1;
        end
        ref_head_q[c]  <= head;
        ref_count_q[c] <= count;
      end
    end
  end

  // OWNED CYCLES
  // A context stays well behaved while its ready bit is high in every cycle
  // it owns and in the cycle before, and each of its blocks arrives in the
  // cycle before one it owns.
  logic [EGRESS_OWN_DELAY-1:0]            own_valid_q;
  logic [EGRESS_OWN_DELAY-1:0][CTX_W-1:0] own_ctx_q;
  logic [        CONTEXTS-1:0]            owns_now;
  logic [        CONTEXTS-1:0]            owns_next;
  logic [        CONTEXTS-1:0]            behaved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= '0;
      own_ctx_q   <= '0;
    end else begin
      own_valid_q <= {own_valid_q[EGRESS_OWN_DELAY-2:0], owner_valid_i};
      own_ctx_q   <= {own_ctx_q[EGRESS_OWN_DELAY-2:0], owner_ctx_i};
    end
  end

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      owns_now[c] = own_valid_q[EGRESS_OWN_DELAY-1] && (own_ctx_q[EGRESS_OWN_DELAY-1] == CTX_W'(c));
      owns_next[c] = own_valid_q[EGRESS_OWN_DELAY-2] && (own_ctx_q[EGRESS_OWN_DELAY-2] == CTX_W'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behaved_q <= '1;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (((owns_now[c] || owns_next[c]) && !m_axis_tready_i[c]) || (arrive[c] && !owns_next[c])) begin
          behaved_q[c] <= 1'b0;
        end
      end
    end
  end

  // An owner whose reference queue has a block at the head that no soft
  // reset has flushed, with its ready bit high in its cycle and the one
  // before, transfers in that cycle
  logic [CONTEXTS-1:0] ready_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_before_q <= '0;
    end else begin
      ready_before_q <= m_axis_tready_i;
    end
  end

  // PROPERTIES
  `PF_ASSERT(
      egress_transfer_a, $onehot0(sent)
      && ((sent == '0) || (m_axis_tvalid_o && sent[m_axis_tdest_o] && m_axis_tready_i[m_axis_tdest_o])))
  `PF_ASSERT(egress_transfer_live_a,
             (m_axis_tvalid_o && m_axis_tready_i[m_axis_tdest_o]) |-> (sent != '0))
  `PF_ASSERT(egress_events_a, ($past(rst_ni) && $past(rst_ni, 2)) |-> ((transfer_o == $past(sent)
                              ) && (overflow_o == $past(full_drop)) && (reset_drop_o == $past
                              (stale_drop))))

  // A beat is chosen on the ready bits of the cycle before
  `PF_ASSERT(egress_ready_sampled_a, ($past(rst_ni) && $past(rst_ni, 2)
                                     ) |-> (ready_q == ready_before_q))

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    // Order and count: each beat is the oldest block held, once
    `PF_ASSERT(egress_order_a, sent[c] |-> (head_match[c] && !head_flushed[c]))
    `PF_ASSERT(egress_drop_a, head_drop[c] |-> head_flushed[c])
    `PF_ASSERT(egress_reset_drop_a, stale_drop[c] == (2'(arrive_stale[c]) + 2'(head_flushed[c])))
    `PF_ASSERT(egress_stale_count_a, (stale_drop[c] - 2'(arrive_stale[c])) <= 2'd1)
    `PF_ASSERT(egress_overflow_a, full_drop[c] == expect_overflow[c])
    `PF_ASSERT(egress_empty_a, queue_empty_o[c] == (ref_count_q[c] == '0))
    `PF_ASSERT(egress_owned_transfer_a,
               (owns_now[c] && m_axis_tready_i[c] && ready_before_q[c] && (ref_count_q[c] != '0) &&
                !head_flushed[c]) |-> sent[c])

    // No blocking by other contexts
    `PF_ASSERT(egress_no_block_a, (behaved_q[c] && !(arrive[c] && !owns_next[c])) |-> !full_drop[c])

    // Queue invariants: pointers, occupancy, the head register, the flushed
    // marks, and the sequence numbers and generations held
    `PF_ASSERT(egress_occupancy_a,
               (32'(occ_q[c]) <= EGRESS_DEPTH) &&
                                   (ENTRY_W'(occ_q[c]) == ENTRY_W'(wr_ptr_q[c] - rd_ptr_q[c])))
    `PF_ASSERT(egress_ref_a, (occ_q[c] == ref_count_q[c]) && (rd_ptr_q[c] == ref_head_q[c]))
    `PF_ASSERT(egress_head_a,
               (!(head_valid_q[c] || from_ram[c]) || (occ_q[c] != '0)) &&
               !(head_valid_q[c] && from_ram[c]))
    for (genvar i = 0; i < EGRESS_DEPTH; i++) begin : g_entry
      logic [ENTRY_W-1:0] slot;
      logic [ENTRY_W-1:0] next_slot;
      logic               held;
      logic               next_held;
      logic [  SEQ_W-1:0] seq_step;

      assign slot = rd_ptr_q[c] + ENTRY_W'(i);
      assign next_slot = slot + 1'b1;
      assign held = 32'(i) < 32'(occ_q[c]);
      assign next_held = 32'(i) + 1 < 32'(occ_q[c]);
      assign seq_step  = tuser_q[c][next_slot][LLR_COUNT_W+:SEQ_W] -
          tuser_q[c][slot][LLR_COUNT_W+:SEQ_W];

      `PF_ASSERT(egress_entry_a,
                 held |-> ((tuser_q[c][slot] == ref_tuser_q[c][slot]) &&
                                           (flushed_q[c][slot] == ref_flushed[c][slot])))
      `PF_ASSERT(egress_entry_flushed_a,
                 (next_held && !flushed_q[c][slot]) |-> !flushed_q[c][next_slot])
      `PF_ASSERT(egress_entry_seq_a, next_held |-> ((seq_step != '0) && !seq_step[SEQ_W-1]))
    end
  end

endmodule
