// Formal harness of the egress queues: per-context order and block count.

module pf_egress_formal
  import pf_pkg::*;
#(
    parameter int unsigned NUM_W = 4,  // free low bits of sequence numbers
    parameter int unsigned FREE_GEN_W = 2  // free low bits of generations
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    // finished blocks
    input logic                               desc_valid_i,
    input logic [     CTX_W-1:0]              desc_ctx_i,
    input logic [     NUM_W-1:0]              desc_seq_i,
    input logic [FREE_GEN_W-1:0]              desc_gen_i,
    input logic                               desc_restart_i,
    input logic [           3:0]              llr_i,
    input logic [           1:0]              count_i,
    input logic                               lock_i,
    input logic                               track_i,
    // ownership, generations and sink
    input logic                               owner_valid_i,
    input logic [     CTX_W-1:0]              owner_ctx_i,
    input logic [  CONTEXTS-1:0][FREE_GEN_W-1:0] keep_free_i,
    input logic [  CONTEXTS-1:0]              m_axis_tready_i
);

  localparam int unsigned OCC_W = $clog2(EGRESS_DEPTH + 1);

  // Generations wrap, so one is older than another within half the range
  function automatic logic older(input logic [GEN_W-1:0] gen, input logic [GEN_W-1:0] keep);
    logic [GEN_W-1:0] distance;
    distance = keep - gen;
    return (distance != '0) && !distance[GEN_W-1];
  endfunction

  // STIMULUS
  // The LLRs and the LLR count are a few free bits and zeros, enough to tell
  // one block from another, and the epoch is zero because it only travels
  // in TUSER. Sequence numbers and generations keep their upper bits at zero.
  pf_desc_t                  desc;
  logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen;
  logic     [OUT_DATA_W-1:0] llr;

  always_comb begin
    desc         = '0;
    desc.valid   = desc_valid_i;
    desc.ctx     = desc_ctx_i;
    desc.seq     = SEQ_W'(desc_seq_i);
    desc.gen     = GEN_W'(desc_gen_i);
    for (int c = 0; c < CONTEXTS; c++) begin
      keep_gen[c] = GEN_W'(keep_free_i[c]);
    end
    desc.restart = desc_restart_i;
    desc.cfg     = CFG_RESET;
    llr          = OUT_DATA_W'(llr_i);
  end

  // DUT
  logic                          tvalid;  // upper LLR bits stay zero and are not compared
  logic [      OUT_DATA_W-1:0]   tdata;
  logic [           CTX_W-1:0]   tdest;
  logic [         TUSER_W-1:0]   tuser;
  logic [        CONTEXTS-1:0]   queue_empty;
  logic [        CONTEXTS-1:0]   overflow;
  logic [        CONTEXTS-1:0][1:0] reset_drop;
  logic [        CONTEXTS-1:0]   transfer;

  pf_egress u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_i         (desc),
      .llr_i          (llr),
      .count_i        (LLR_COUNT_W'(count_i)),
      .lock_i         (lock_i),
      .owner_valid_i  (owner_valid_i),
      .owner_ctx_i    (owner_ctx_i),
      .keep_gen_i     (keep_gen),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tdest_o (tdest),
      .m_axis_tuser_o (tuser),
      .queue_empty_o  (queue_empty),
      .overflow_o     (overflow),
      .reset_drop_o   (reset_drop),
      .transfer_o     (transfer)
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

  // ARRIVAL CONTRACT
  logic [CONTEXTS-1:0]            arrived_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0] last_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q  <= '0;
      last_seq_q <= '0;
    end else if (desc_valid_i) begin
      arrived_q[desc_ctx_i]  <= 1'b1;
      last_seq_q[desc_ctx_i] <= desc.seq;
    end
  end

  // Blocks of a context arrive in rising sequence order. The proof keeps the
  // numbers below the wrap, so that a number names one block.
  always_comb begin
    if (!init_q && rst_ni && desc_valid_i && arrived_q[desc_ctx_i]) begin
      assume (desc.seq > last_seq_q[desc_ctx_i]);
    end
  end

  // QUEUE MODEL
  // Blocks held per context, from the arrivals and every way out of a queue.
  // A soft reset moves the kept generation, which drops every block queued
  // before it and every later arrival of an older generation. A full queue
  // drops on the occupancy at the start of the cycle.
  logic [CONTEXTS-1:0]            arrive;
  logic [CONTEXTS-1:0]            arrive_stale;
  logic [CONTEXTS-1:0]            head_drop;  // stale head dropped this cycle
  logic [CONTEXTS-1:0][OCC_W-1:0] held_q;
  logic [CONTEXTS-1:0][      3:0] held_next;
  logic [CONTEXTS-1:0]            expect_overflow;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      arrive[c]          = desc_valid_i && (desc_ctx_i == CTX_W'(c));
      arrive_stale[c]    = arrive[c] && older(desc.gen, keep_gen[c]);
      head_drop[c]       = (reset_drop[c] - 2'(arrive_stale[c])) == 2'd1;
      expect_overflow[c] = arrive[c] && !arrive_stale[c] && (32'(held_q[c]) == EGRESS_DEPTH);
      held_next[c]       = 4'(held_q[c]) + 4'(arrive[c]) - 4'(transfer[c]) - 4'(overflow[c]) -
          4'(reset_drop[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        held_q[c] <= OCC_W'(held_next[c]);
      end
    end
  end

  // FLUSHED BLOCKS
  // A soft reset marks the blocks held at that moment, which are the oldest
  // of the queue from then on. Each of them must leave as a drop, and only
  // they may.
  logic [CONTEXTS-1:0]            depart;
  logic [CONTEXTS-1:0][OCC_W-1:0] flushed_q;
  logic [CONTEXTS-1:0][GEN_W-1:0] keep_q;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      depart[c] = transfer[c] || head_drop[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
      keep_q    <= '0;
    end else begin
      keep_q <= keep_gen;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (keep_gen[c] != keep_q[c]) begin
          flushed_q[c] <= held_q[c] - OCC_W'(depart[c]);
        end else if (head_drop[c] && (flushed_q[c] != '0)) begin
          flushed_q[c] <= flushed_q[c] - 1'b1;
        end
      end
    end
  end

  // LAST BEAT OUT
  logic [CONTEXTS-1:0]            sent_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0] sent_seq_q;
  logic [SEQ_W-1:0]               out_seq;

  assign out_seq = tuser[LLR_COUNT_W+:SEQ_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q     <= '0;
      sent_seq_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (transfer[c]) begin
          sent_q[c]     <= 1'b1;
          sent_seq_q[c] <= out_seq;
        end
      end
    end
  end

  // TRACKED BLOCK
  // One arrival, chosen freely, must leave with its own TUSER and LLRs, only
  // if it was queued and not flushed, and only once.
  logic                 take;
  logic                 x_taken_q;
  logic                 x_queued_q;  // not dropped on arrival
  logic                 x_sent_q;
  logic                 x_flushed_q;  // a soft reset came after it was queued
  logic [    CTX_W-1:0] x_ctx_q;
  logic [    SEQ_W-1:0] x_seq_q;
  logic [  TUSER_W-1:0] x_tuser_q;
  logic [          3:0] x_llr_q;
  logic                 x_out;
  logic [  TUSER_W-1:0] tuser_in;

  assign tuser_in = {desc_restart_i, lock_i, EPOCH_W'(0), desc.seq, LLR_COUNT_W'(count_i)};
  assign take     = track_i && desc_valid_i && !x_taken_q;
  assign x_out    = x_taken_q && transfer[x_ctx_q] && (out_seq == x_seq_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_taken_q   <= 1'b0;
      x_queued_q  <= 1'b0;
      x_sent_q    <= 1'b0;
      x_flushed_q <= 1'b0;
      x_ctx_q     <= '0;
      x_seq_q     <= '0;
      x_tuser_q   <= '0;
      x_llr_q     <= '0;
    end else begin
      if (take) begin
        x_taken_q  <= 1'b1;
        x_queued_q <= !arrive_stale[desc_ctx_i] && !expect_overflow[desc_ctx_i];
        x_ctx_q    <= desc_ctx_i;
        x_seq_q    <= desc.seq;
        x_tuser_q  <= tuser_in;
        x_llr_q    <= llr_i;
      end
      if (x_taken_q && (keep_gen[x_ctx_q] != keep_q[x_ctx_q])) begin
        x_flushed_q <= 1'b1;
      end
      if (x_out) begin
        x_sent_q <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // At most one departure a cycle, and only with a valid beat
      transfer_valid: assert (((transfer & (transfer - 1'b1)) == '0) && ((transfer == '0) || (tvalid &&
                              transfer[tdest] && m_axis_tready_i[tdest])));

      // The tracked block leaves once, with its own data
      tracked_out: assert (!x_out || (x_queued_q && !x_sent_q && !x_flushed_q &&
                                      (tuser == x_tuser_q) && (tdata[3:0] == x_llr_q)));
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    always_ff @(posedge clk_i) begin
      if (rst_ni && !init_q) begin
        // Every block is held, transferred or counted as dropped
        conserve: assert (32'(held_next[c]) <= EGRESS_DEPTH);
        empty_flag: assert (queue_empty[c] == (held_q[c] == '0));
        overflow_count: assert (overflow[c] == expect_overflow[c]);
        stale_count: assert ((reset_drop[c] - 2'(arrive_stale[c])) <= 2'd1);

        // Beats leave in arrival order, the flushed ones as drops
        in_order: assert (!(transfer[c] && sent_q[c]) || (out_seq > sent_seq_q[c]));
        flushed_first: assert (!(transfer[c] && (flushed_q[c] != '0)));
        drop_flushed: assert (!(head_drop[c] && (flushed_q[c] == '0)));
      end
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover_tracked: cover (x_out && (held_q[x_ctx_q] == OCC_W'(EGRESS_DEPTH)));
      cover_flushed: cover (head_drop[0] && (flushed_q[0] > OCC_W'(1)) && x_flushed_q && x_queued_q);
      cover_overflow: cover (overflow[0] && transfer[CONTEXTS-1]);
    end
  end

endmodule
