// Egress properties for simulation, bound into pf_egress.

`include "pf_assert.svh"

module pf_egress_checks
  import pf_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input pf_desc_t                                 desc_i,
    input logic     [ OUT_DATA_W-1:0]               llr_i,
    input logic     [LLR_COUNT_W-1:0]               count_i,
    input logic                                     lock_i,
    input logic                                     owner_valid_i,
    input logic     [      CTX_W-1:0]               owner_ctx_i,
    input logic     [   CONTEXTS-1:0][   GEN_W-1:0] keep_gen_i,
    input logic                                     m_axis_tvalid_o,
    input logic     [   CONTEXTS-1:0]               m_axis_tready_i,
    input logic     [ OUT_DATA_W-1:0]               m_axis_tdata_o,
    input logic     [      CTX_W-1:0]               m_axis_tdest_o,
    input logic     [    TUSER_W-1:0]               m_axis_tuser_o,
    input logic     [   CONTEXTS-1:0]               queue_empty_o,
    input logic     [   CONTEXTS-1:0]               overflow_o,
    input logic     [   CONTEXTS-1:0][         1:0] reset_drop_o,
    input logic     [   CONTEXTS-1:0]               transfer_o
);

  localparam int unsigned ENTRY_W = $clog2(EGRESS_DEPTH);
  localparam int unsigned OCC_W = $clog2(EGRESS_DEPTH + 1);

  function automatic logic older(input logic [GEN_W-1:0] gen, input logic [GEN_W-1:0] keep);
    logic [GEN_W-1:0] distance;
    distance = keep - gen;
    return (distance != '0) && !distance[GEN_W-1];
  endfunction

  // REFERENCE QUEUES
  // One queue per context with the TUSER and LLRs of every block kept. A
  // change of the kept generation marks every block held at that moment,
  // and an arrival of an older generation or at a full queue is dropped.
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0][   TUSER_W-1:0] ref_tuser_q;
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0][OUT_DATA_W-1:0] ref_data_q;
  logic [CONTEXTS-1:0][EGRESS_DEPTH-1:0]                 ref_flushed_q;
  logic [CONTEXTS-1:0][     ENTRY_W-1:0]                 ref_head_q;
  logic [CONTEXTS-1:0][       OCC_W-1:0]                 ref_count_q;
  logic [CONTEXTS-1:0][       GEN_W-1:0]                 keep_q;

  logic [CONTEXTS-1:0]                                   arrive;
  logic [CONTEXTS-1:0]                                   arrive_stale;
  logic [CONTEXTS-1:0]                                   expect_overflow;
  logic [CONTEXTS-1:0]                                   head_drop;
  logic [CONTEXTS-1:0]                                   head_flushed;
  logic [CONTEXTS-1:0]                                   head_match;
  logic [   TUSER_W-1:0]                                 tuser_in;

  assign tuser_in = {desc_i.restart, lock_i, desc_i.epoch, desc_i.seq, count_i};

  logic unused;
  assign unused = ^desc_i.cfg;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      arrive[c]          = desc_i.valid && (desc_i.ctx == CTX_W'(c));
      arrive_stale[c]    = arrive[c] && older(desc_i.gen, keep_gen_i[c]);
      expect_overflow[c] = arrive[c] && !arrive_stale[c] && (32'(ref_count_q[c]) == EGRESS_DEPTH);
      head_drop[c]       = (reset_drop_o[c] - 2'(arrive_stale[c])) == 2'd1;
      head_flushed[c]    = (ref_count_q[c] != '0) && ref_flushed_q[c][ref_head_q[c]];
      head_match[c]      = (ref_count_q[c] != '0) && (m_axis_tuser_o == ref_tuser_q[c][ref_head_q[c]]) &&
          (m_axis_tdata_o == ref_data_q[c][ref_head_q[c]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_flushed_q <= '0;
      ref_head_q    <= '0;
      ref_count_q   <= '0;
      keep_q        <= '0;
    end else begin
      keep_q <= keep_gen_i;
      for (int c = 0; c < CONTEXTS; c++) begin
        logic [ENTRY_W-1:0] head;
        logic [  OCC_W-1:0] count;
        logic               leave;

        head  = ref_head_q[c];
        count = ref_count_q[c];
        leave = (transfer_o[c] || head_drop[c]) && (count != '0);
        if (leave) begin
          head  = head + 1'b1;
          count = count - 1'b1;
        end
        if (keep_gen_i[c] != keep_q[c]) begin
          ref_flushed_q[c] <= '1;
        end
        if (arrive[c] && !arrive_stale[c] && !expect_overflow[c]) begin
          ref_tuser_q[c][head + ENTRY_W'(count)]   <= tuser_in;
          ref_data_q[c][head + ENTRY_W'(count)]    <= llr_i;
          ref_flushed_q[c][head + ENTRY_W'(count)] <= 1'b0;
          count = count + 1'b1;
        end
        ref_head_q[c]  <= head;
        ref_count_q[c] <= count;
      end
    end
  end

  // OWNED CYCLES
  // A context stays well behaved while its ready bit is high in every cycle
  // it owns and each of its blocks arrives in the cycle before one it owns.
  logic [EGRESS_OWN_DELAY-1:0]             own_valid_q;
  logic [EGRESS_OWN_DELAY-1:0][ CTX_W-1:0] own_ctx_q;
  logic [        CONTEXTS-1:0]             owns_now;
  logic [        CONTEXTS-1:0]             owns_next;
  logic [        CONTEXTS-1:0]             behaved_q;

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
      owns_now[c]  = own_valid_q[EGRESS_OWN_DELAY-1] && (own_ctx_q[EGRESS_OWN_DELAY-1] == CTX_W'(c));
      owns_next[c] = own_valid_q[EGRESS_OWN_DELAY-2] && (own_ctx_q[EGRESS_OWN_DELAY-2] == CTX_W'(c));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behaved_q <= '1;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if ((owns_now[c] && !m_axis_tready_i[c]) || (arrive[c] && !owns_next[c])) begin
          behaved_q[c] <= 1'b0;
        end
      end
    end
  end

  // An owner with a live block at the start of its cycle, and its ready bit
  // high in that cycle and the one before, transfers in it
  logic [CONTEXTS-1:0] ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= m_axis_tready_i;
    end
  end

  // PROPERTIES
  `PF_ASSERT(egress_transfer_a,
             $onehot0(transfer_o) && ((transfer_o == '0) ||
                                      (m_axis_tvalid_o && transfer_o[m_axis_tdest_o] &&
                                       m_axis_tready_i[m_axis_tdest_o])))

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    // Order and count: each beat is the oldest block held, once
    `PF_ASSERT(egress_order_a, transfer_o[c] |-> (head_match[c] && !head_flushed[c]))
    `PF_ASSERT(egress_drop_a, head_drop[c] |-> head_flushed[c])
    `PF_ASSERT(egress_stale_count_a, (reset_drop_o[c] - 2'(arrive_stale[c])) <= 2'd1)
    `PF_ASSERT(egress_overflow_a, overflow_o[c] == expect_overflow[c])
    `PF_ASSERT(egress_empty_a, queue_empty_o[c] == (ref_count_q[c] == '0))
    `PF_ASSERT(egress_owned_transfer_a,
               (owns_now[c] && m_axis_tready_i[c] && ready_q[c] && (ref_count_q[c] != '0) &&
                !head_flushed[c] && (keep_gen_i[c] == keep_q[c])) |-> transfer_o[c])

    // No blocking by other contexts
    `PF_ASSERT(egress_no_block_a, (behaved_q[c] && !(owns_now[c] && !m_axis_tready_i[c]) &&
                                   !(arrive[c] && !owns_next[c])) |-> !overflow_o[c])
  end

endmodule
