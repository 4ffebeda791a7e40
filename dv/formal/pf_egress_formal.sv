// Formal harness of the egress queues: per-context order and block count.

module pf_egress_formal
  import pf_pkg::*;
#(
    parameter int unsigned NUM_W = 4,  // free low bits of sequence numbers
    parameter int unsigned FREE_GEN_W = 2  // free low bits of generations
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // finished blocks
    input logic                                  desc_valid_i,
    input logic [     CTX_W-1:0]                 desc_ctx_i,
    input logic [     NUM_W-1:0]                 desc_seq_i,
    input logic [FREE_GEN_W-1:0]                 desc_gen_i,
    input logic                                  desc_restart_i,
    input logic [           3:0]                 llr_i,
    input logic [           1:0]                 count_i,
    input logic                                  lock_i,
    input logic                                  track_i,
    // ownership, generations and sink
    input logic                                  owner_valid_i,
    input logic [     CTX_W-1:0]                 owner_ctx_i,
    input logic [  CONTEXTS-1:0][FREE_GEN_W-1:0] keep_free_i,
    input logic [  CONTEXTS-1:0]                 soft_reset_i,
    input logic [  CONTEXTS-1:0]                 m_axis_tready_i
);

  localparam int unsigned OCC_W = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned ENTRY_W = $clog2(EGRESS_DEPTH);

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
  pf_desc_t                             desc;
  logic     [  CONTEXTS-1:0][GEN_W-1:0] keep_gen;
  logic     [OUT_DATA_W-1:0]            llr;

  always_comb begin
    desc       = '0;
    desc.valid = desc_valid_i;
    desc.ctx   = desc_ctx_i;
    desc.seq   = SEQ_W'(desc_seq_i);
    desc.gen   = GEN_W'(desc_gen_i);
    for (int c = 0; c < CONTEXTS; c++) begin
      keep_gen[c] = GEN_W'(keep_free_i[c]);
    end
    desc.restart = desc_restart_i;
    desc.cfg     = CFG_RESET;
    llr          = OUT_DATA_W'(llr_i);
  end

  // DUT
  logic                       tvalid;  // upper LLR bits stay zero and are not compared
  logic [OUT_DATA_W-1:0]      tdata;
  logic [     CTX_W-1:0]      tdest;
  logic [   TUSER_W-1:0]      tuser;
  logic [  CONTEXTS-1:0]      queue_empty;
  logic [  CONTEXTS-1:0]      overflow_q;
  logic [  CONTEXTS-1:0][1:0] reset_drop_q;
  logic [  CONTEXTS-1:0]      transfer_q;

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
      .soft_reset_i   (soft_reset_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tdest_o (tdest),
      .m_axis_tuser_o (tuser),
      .queue_empty_o  (queue_empty),
      .overflow_o     (overflow_q),
      .reset_drop_o   (reset_drop_q),
      .transfer_o     (transfer_q)
  );

  // The event outputs are registered, so the model follows the unit's events
  // of the same cycle and checks the outputs one cycle later.
  logic [CONTEXTS-1:0]      overflow;
  logic [CONTEXTS-1:0][1:0] reset_drop;
  logic [CONTEXTS-1:0]      transfer;
  logic [CONTEXTS-1:0]      overflow_d;
  logic [CONTEXTS-1:0][1:0] reset_drop_d;
  logic [CONTEXTS-1:0]      transfer_d;

  assign overflow   = u_dut.full_drop;
  assign reset_drop = u_dut.stale_drop;
  assign transfer   = u_dut.sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_d   <= '0;
      reset_drop_d <= '0;
      transfer_d   <= '0;
    end else begin
      overflow_d   <= overflow;
      reset_drop_d <= reset_drop;
      transfer_d   <= transfer;
    end
  end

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
  // An arrival older than the kept generation is dropped, and the soft reset
  // pulse drops every block queued before it. The kept generation moves
  // freely, with or without the pulse. A full queue drops on the occupancy at
  // the start of the cycle.
  logic [CONTEXTS-1:0]            arrive;
  logic [CONTEXTS-1:0]            arrive_stale;
  logic [CONTEXTS-1:0]            head_drop;  // stale head dropped this cycle
  logic [CONTEXTS-1:0][OCC_W-1:0] held_q;
  logic [CONTEXTS-1:0][      3:0] held_next;
  logic [CONTEXTS-1:0]            expect_overflow;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      arrive[c] = desc_valid_i && (desc_ctx_i == CTX_W'(c));
      arrive_stale[c] = arrive[c] && older(desc.gen, keep_gen[c]);
      head_drop[c] = (reset_drop[c] - 2'(arrive_stale[c])) == 2'd1;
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

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      depart[c] = transfer[c] || head_drop[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (soft_reset_i[c]) begin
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
  logic [   SEQ_W-1:0]            out_seq;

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
  logic               take;
  logic               x_taken_q;
  logic               x_queued_q;  // not dropped on arrival
  logic               x_sent_q;
  logic               x_flushed_q;  // a soft reset came after it was queued
  logic [  CTX_W-1:0] x_ctx_q;
  logic [  SEQ_W-1:0] x_seq_q;
  logic [TUSER_W-1:0] x_tuser_q;
  logic [        3:0] x_llr_q;
  logic               x_in_q;  // held in its queue
  logic [ENTRY_W-1:0] x_slot_q;
  logic               x_out;
  logic [TUSER_W-1:0] tuser_in;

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
      x_in_q      <= 1'b0;
      x_slot_q    <= '0;
    end else begin
      if (x_in_q && depart[x_ctx_q] && (u_dut.rd_ptr_q[x_ctx_q] == x_slot_q)) begin
        x_in_q <= 1'b0;
      end
      if (take) begin
        x_in_q     <= !arrive_stale[desc_ctx_i] && !expect_overflow[desc_ctx_i];
        x_slot_q   <= u_dut.wr_ptr_q[desc_ctx_i];
        x_taken_q  <= 1'b1;
        x_queued_q <= !arrive_stale[desc_ctx_i] && !expect_overflow[desc_ctx_i];
        x_ctx_q    <= desc_ctx_i;
        x_seq_q    <= desc.seq;
        x_tuser_q  <= tuser_in;
        x_llr_q    <= llr_i;
      end
      if (x_taken_q && soft_reset_i[x_ctx_q]) begin
        x_flushed_q <= 1'b1;
      end
      if (x_out) begin
        x_sent_q <= 1'b1;
      end
    end
  end

  // INVARIANTS
  // They tie the unit's queue state to the model above, so that the proof
  // closes by induction: pointers and occupancy, the flushed marks as the
  // oldest blocks of a queue, sequence numbers rising from the head and
  // above the last beat sent, and where the tracked block and its LLRs sit.
  logic [CONTEXTS-1:0][ENTRY_W-1:0] rd_ptr;
  logic [CONTEXTS-1:0][ENTRY_W-1:0] wr_ptr;
  logic [CONTEXTS-1:0][  OCC_W-1:0] occ;
  logic [CONTEXTS-1:0][   3:0]      head_llr;
  logic [ENTRY_W-1:0]               x_offset;
  logic [CTX_W+ENTRY_W-1:0]         x_addr;
  logic [OUT_DATA_W-1:0]            x_ram;
  logic [OUT_DATA_W-1:0]            ram_rdata;

  assign rd_ptr    = u_dut.rd_ptr_q;
  assign wr_ptr    = u_dut.wr_ptr_q;
  assign occ       = u_dut.occ_q;
  assign x_offset  = x_slot_q - rd_ptr[x_ctx_q];
  assign x_addr    = {x_ctx_q, x_slot_q};
  assign x_ram     = u_dut.u_llr_ram.g_flops.mem_q[x_addr];
  assign ram_rdata = u_dut.ram_rdata;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_head_llr
    logic [OUT_DATA_W-1:0] head;
    assign head        = u_dut.g_queue[c].head_q;
    assign head_llr[c] = head[3:0];
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_invariant
    always_comb begin
      if (rst_ni && !init_q) begin
        occupancy: assert ((occ[c] == held_q[c]) && (32'(occ[c]) <= EGRESS_DEPTH) &&
                           (ENTRY_W'(occ[c]) == ENTRY_W'(wr_ptr[c] - rd_ptr[c])));
        flushed_held: assert (flushed_q[c] <= held_q[c]);
        head_held: assert (!(u_dut.head_valid_q[c] || u_dut.from_ram[c]) || (occ[c] != '0));
        head_once: assert (!(u_dut.head_valid_q[c] && u_dut.from_ram[c]));
        head_live: assert (!u_dut.head_valid_q[c] || (occ[c] > flushed_q[c]));
        read_live: assert (!u_dut.from_ram[c] || ((flushed_q[c] == '0) && (occ[c] != '0)));
        live_held: assert ((occ[c] <= flushed_q[c]) || u_dut.head_valid_q[c] ||
            ((flushed_q[c] == '0) && u_dut.from_ram[c]));
        tail_seq: assert ((occ[c] == '0) || (arrived_q[c] &&
            (u_dut.tuser_q[c][ENTRY_W'(wr_ptr[c] - 1'b1)][LLR_COUNT_W+:SEQ_W] <= last_seq_q[c])));
        sent_seq: assert (!sent_q[c] || (arrived_q[c] && (sent_seq_q[c] <= last_seq_q[c])));
        head_seq: assert (!sent_q[c] || (occ[c] == '0) ||
            (u_dut.tuser_q[c][rd_ptr[c]][LLR_COUNT_W+:SEQ_W] > sent_seq_q[c]));
      end
    end

    for (genvar i = 0; i < EGRESS_DEPTH; i++) begin : g_entry
      logic [ENTRY_W-1:0] slot;
      logic [ENTRY_W-1:0] next_slot;
      logic               held;
      logic               next_held;
      logic [  SEQ_W-1:0] seq;

      assign slot      = rd_ptr[c] + ENTRY_W'(i);
      assign next_slot = slot + 1'b1;
      assign held      = 32'(i) < 32'(occ[c]);
      assign next_held = 32'(i) + 1 < 32'(occ[c]);
      assign seq       = u_dut.tuser_q[c][slot][LLR_COUNT_W+:SEQ_W];

      always_comb begin
        if (rst_ni && !init_q) begin
          entry_flushed: assert (!held ||
              (u_dut.flushed_q[c][slot] == (32'(i) < 32'(flushed_q[c]))));
          entry_seq: assert (!next_held || (u_dut.tuser_q[c][next_slot][LLR_COUNT_W+:SEQ_W] > seq));
          entry_tracked: assert (!held || !x_taken_q || (x_ctx_q != CTX_W'(c)) || (seq != x_seq_q) ||
              (x_in_q && (x_slot_q == slot)));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      tracked_idle: assert (x_taken_q || !(x_queued_q || x_in_q || x_sent_q || x_flushed_q));
      tracked_taken: assert (!x_taken_q || ((x_tuser_q[LLR_COUNT_W+:SEQ_W] == x_seq_q) &&
          arrived_q[x_ctx_q] && (x_seq_q <= last_seq_q[x_ctx_q])));
      tracked_held: assert (!x_in_q || (x_taken_q && x_queued_q && !x_sent_q &&
          (32'(x_offset) < 32'(occ[x_ctx_q])) &&
          (u_dut.tuser_q[x_ctx_q][x_slot_q] == x_tuser_q) &&
          (u_dut.flushed_q[x_ctx_q][x_slot_q] == x_flushed_q) && (x_ram[3:0] == x_llr_q)));
      tracked_head: assert (!(x_in_q && u_dut.head_valid_q[x_ctx_q] &&
          (x_offset == flushed_q[x_ctx_q])) || (head_llr[x_ctx_q] == x_llr_q));
      tracked_read: assert (!(x_in_q && u_dut.from_ram[x_ctx_q] && (rd_ptr[x_ctx_q] == x_slot_q)) ||
          (ram_rdata[3:0] == x_llr_q));
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      // The events leave one cycle later
      events_out: assert ((overflow_q == overflow_d) && (reset_drop_q == reset_drop_d) &&
                          (transfer_q == transfer_d));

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
      cover_ready_fell: cover (x_in_q && tvalid && (tdest == x_ctx_q) && (tuser == x_tuser_q) &&
                                u_dut.ready_q[x_ctx_q] && !m_axis_tready_i[x_ctx_q]);
      cover_reset_presented: cover (tvalid && soft_reset_i[tdest] && m_axis_tready_i[tdest]);
    end
  end

endmodule
