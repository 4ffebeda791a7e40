// Per-context egress queues and the owned AXI4-Stream master.

`include "pf_assert.svh"

module pf_egress
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Finished blocks
    input pf_desc_t                   desc_i,
    input logic     [ OUT_DATA_W-1:0] llr_i,
    input logic     [LLR_COUNT_W-1:0] count_i,
    input logic                       lock_i,

    // Ownership and generations
    input logic                           owner_valid_i,
    input logic [   CTX_W-1:0]            owner_ctx_i,
    input logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen_i,
    input logic [CONTEXTS-1:0]            soft_reset_i,

    // AXI4-Stream master
    output logic                  m_axis_tvalid_o,
    input  logic [  CONTEXTS-1:0] m_axis_tready_i,
    output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
    output logic [     CTX_W-1:0] m_axis_tdest_o,
    output logic [   TUSER_W-1:0] m_axis_tuser_o,

    // Events
    output logic [CONTEXTS-1:0]      queue_empty_o,
    output logic [CONTEXTS-1:0]      overflow_o,
    output logic [CONTEXTS-1:0][1:0] reset_drop_o,
    output logic [CONTEXTS-1:0]      transfer_o
);

  localparam int unsigned ENTRY_W = $clog2(EGRESS_DEPTH);
  localparam int unsigned OCC_W = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned RAM_DEPTH = CONTEXTS * EGRESS_DEPTH;
  localparam int unsigned RAM_AW = CTX_W + ENTRY_W;
  localparam logic [OCC_W-1:0] FULL = OCC_W'(EGRESS_DEPTH);

  // OWNERSHIP DELAY
  logic [EGRESS_OWN_DELAY-1:0]            own_valid_q;
  logic [EGRESS_OWN_DELAY-1:0][CTX_W-1:0] own_ctx_q;
  logic                                   own_valid;
  logic [        CONTEXTS-1:0]            own_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= '0;
      own_ctx_q   <= '0;
    end else begin
      own_valid_q <= {own_valid_q[EGRESS_OWN_DELAY-2:0], owner_valid_i};
      own_ctx_q   <= {own_ctx_q[EGRESS_OWN_DELAY-2:0], owner_ctx_i};
    end
  end

  assign own_valid = own_valid_q[EGRESS_OWN_DELAY-1];

  always_comb begin
    own_onehot = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      own_onehot[c] = own_valid && (own_ctx_q[EGRESS_OWN_DELAY-1] == CTX_W'(c));
    end
  end

  // QUEUE STATE
  // The LLRs of every queued block sit in the RAM. The LLRs of the oldest
  // block not flushed by a soft reset are also held in a register per
  // context, or come straight from the RAM output in the cycle after a refill
  // read, so that every context can present its head in any cycle.
  logic [  CONTEXTS-1:0][     ENTRY_W-1:0]              rd_ptr_q;
  logic [  CONTEXTS-1:0][     ENTRY_W-1:0]              wr_ptr_q;
  logic [  CONTEXTS-1:0][       OCC_W-1:0]              occ_q;
  logic [  CONTEXTS-1:0][EGRESS_DEPTH-1:0][TUSER_W-1:0] tuser_q;
  logic [  CONTEXTS-1:0][EGRESS_DEPTH-1:0][  GEN_W-1:0] gen_q;
  logic [  CONTEXTS-1:0][EGRESS_DEPTH-1:0]              flushed_q;  // queued before a soft reset
  logic [  CONTEXTS-1:0]                                head_valid_q;
  logic                                                 fill_valid_q;
  logic [     CTX_W-1:0]                                fill_ctx_q;
  logic [OUT_DATA_W-1:0]                                ram_rdata;

  logic [  CONTEXTS-1:0][     TUSER_W-1:0]              head_tuser;
  logic [  CONTEXTS-1:0][       GEN_W-1:0]              head_gen;
  logic [  CONTEXTS-1:0][  OUT_DATA_W-1:0]              head_data;
  logic [  CONTEXTS-1:0]                                from_ram;
  logic [  CONTEXTS-1:0]                                stale;
  logic [  CONTEXTS-1:0]                                has_block;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_head
    assign head_tuser[c] = tuser_q[c][rd_ptr_q[c]];
    assign head_gen[c]   = gen_q[c][rd_ptr_q[c]];
    assign from_ram[c]   = fill_valid_q && (fill_ctx_q == CTX_W'(c));
    assign stale[c]      = (occ_q[c] != '0) && flushed_q[c][rd_ptr_q[c]];
    assign has_block[c]  = (occ_q[c] != '0) && !stale[c] && (head_valid_q[c] || from_ram[c]);
  end

  // SELECTION
  // The beat is chosen from the ready bits of the cycle before and the queue
  // state, so no input reaches the stream outputs in the same cycle. The live
  // ready bit of the chosen context only decides whether the beat transfers.
  logic [CONTEXTS-1:0] ready_q;
  logic [CONTEXTS-1:0] eligible;
  logic [CONTEXTS-1:0] rr_mask;
  logic [CONTEXTS-1:0] rr_masked;
  logic [CONTEXTS-1:0] rr_pool;
  logic [CONTEXTS-1:0] rr_grant;
  logic [CONTEXTS-1:0] grant;
  logic [   CTX_W-1:0] rr_ctx;
  logic [   CTX_W-1:0] rr_last_q;
  logic                owner_ready;
  logic                rr_found;
  logic [CONTEXTS-1:0] sent;
  logic                transfer;
  logic [   CTX_W-1:0] sel_ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= m_axis_tready_i;
    end
  end

  assign eligible    = has_block & ready_q;
  assign owner_ready = |(own_onehot & eligible);

  // Round-robin pool, the contexts after the last rule-2 grant first
  always_comb begin
    rr_mask = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      rr_mask[c] = CTX_W'(c) > rr_last_q;
    end
  end

  assign rr_masked = eligible & rr_mask;
  assign rr_pool   = (rr_masked != '0) ? rr_masked : eligible;
  assign rr_grant  = rr_pool & (~rr_pool + CONTEXTS'(1));
  assign rr_found  = eligible != '0;

  always_comb begin
    rr_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      rr_ctx |= rr_grant[c] ? CTX_W'(c) : '0;
    end
  end

  // Owner first, then round-robin, then the owner without a ready bit
  logic [CONTEXTS-1:0][CONTEXTS-1:0] ahead;  // contexts served before c

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int k = 0; k < CONTEXTS; k++) begin
        if (own_onehot[c] || (k == c)) begin
          ahead[c][k] = 1'b0;
        end else if (own_onehot[k]) begin
          ahead[c][k] = 1'b1;
        end else if (k < c) begin
          ahead[c][k] = rr_mask[k] || !rr_mask[c];
        end else begin
          ahead[c][k] = rr_mask[k] && !rr_mask[c];
        end
      end
      grant[c] = (eligible[c] && !(|(eligible & ahead[c]))) ||
          (own_onehot[c] && has_block[c] && !rr_found);
    end
  end

  assign sent     = grant & m_axis_tready_i;
  assign transfer = sent != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_last_q <= CTX_W'(CONTEXTS - 1);
    end else if (!owner_ready && rr_found) begin
      rr_last_q <= rr_ctx;
    end
  end

  // OUTPUT MUX
  always_comb begin
    m_axis_tdata_o = '0;
    m_axis_tuser_o = '0;
    sel_ctx        = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      m_axis_tdata_o |= grant[c] ? head_data[c] : '0;
      m_axis_tuser_o |= grant[c] ? head_tuser[c] : '0;
      sel_ctx |= grant[c] ? CTX_W'(c) : '0;
    end
  end

  assign m_axis_tvalid_o = grant != '0;
  assign m_axis_tdest_o  = sel_ctx;

  // ARRIVALS
  // A block in flight is at most three generations old and keep_gen_i trails
  // the generation by less than half the range, so a window of half the range
  // tells older from newer.
  function automatic logic older(input logic [GEN_W-1:0] gen, input logic [GEN_W-1:0] keep);
    logic [GEN_W-1:0] distance;
    distance = keep - gen;
    return (distance != '0) && !distance[GEN_W-1];
  endfunction

  logic [CONTEXTS-1:0]      arrive;
  logic [CONTEXTS-1:0]      arrive_stale;
  logic [CONTEXTS-1:0]      push;
  logic [CONTEXTS-1:0]      room;  // arrival with a free entry, of any generation
  logic [CONTEXTS-1:0]      leave;
  logic [CONTEXTS-1:0]      full_drop;
  logic [CONTEXTS-1:0][1:0] stale_drop;
  logic [ TUSER_W-1:0]      tuser_in;

  assign tuser_in = {desc_i.restart, lock_i, desc_i.epoch, desc_i.seq, count_i};

  logic unused_cfg;
  assign unused_cfg = ^{desc_i.frame, desc_i.frame_pos, desc_i.freq, desc_i.cfg};

  // Entries and the RAM are written on every arrival with room, stale or not,
  // to keep the generation compare off the write enables. A stale arrival
  // writes a free entry only, which stays free.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_arrive
    assign arrive[c]        = desc_i.valid && (desc_i.ctx == CTX_W'(c));
    assign arrive_stale[c]  = arrive[c] && older(desc_i.gen, keep_gen_i[c]);
    assign room[c]          = arrive[c] && (occ_q[c] != FULL);
    assign push[c]          = room[c] && !arrive_stale[c];
    assign full_drop[c]     = arrive[c] && !arrive_stale[c] && (occ_q[c] == FULL);
    assign leave[c]         = sent[c] || stale[c];
    assign stale_drop[c]    = 2'(arrive_stale[c]) + 2'(stale[c]);
    assign queue_empty_o[c] = occ_q[c] == '0;
  end

  // EVENTS
  // Registered, so that no input of the unit reaches an output in the same
  // cycle. The counters take them one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_o   <= '0;
      overflow_o   <= '0;
      reset_drop_o <= '0;
    end else begin
      transfer_o   <= sent;
      overflow_o   <= full_drop;
      reset_drop_o <= stale_drop;
    end
  end

  // REFILL READS
  // The context that transfers reads its next block at once, which is the
  // only read the queues need. The first block queued after a soft reset is
  // loaded into the head register on arrival, so it needs no read once the
  // flushed blocks ahead of it are dropped. A transfer in the cycle of a soft
  // reset reads nothing, because its next block is flushed.
  logic                xfer_refill;
  logic                ram_re;
  logic [  RAM_AW-1:0] ram_raddr;
  logic [   CTX_W-1:0] fill_ctx;
  logic [ ENTRY_W-1:0] fill_slot;

  // Per-context refill terms are early, so only the grant is late
  logic [CONTEXTS-1:0] refill_more;  // a live block behind the head

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_more
    assign refill_more[c] = (occ_q[c] > OCC_W'(1)) && !soft_reset_i[c];
  end

  assign xfer_refill = |(sent & refill_more);
  assign ram_re      = xfer_refill;
  assign fill_ctx    = sel_ctx;
  assign fill_slot   = rd_ptr_q[sel_ctx] + ENTRY_W'(1);

  assign ram_raddr   = {fill_ctx, fill_slot};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
      fill_ctx_q   <= '0;
    end else begin
      fill_valid_q <= ram_re;
      fill_ctx_q   <= fill_ctx;
    end
  end

  // LLR RAM
  // The RAM reads in every cycle, because its read enable would carry the
  // late ready inputs to every macro. Only reads marked in fill_valid_q are
  // used.
  pf_ram_1r1w #(
      .WIDTH(OUT_DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_llr_ram (
      .clk_i  (clk_i),
      .we_i   (desc_i.valid && (room != '0)),
      .waddr_i({desc_i.ctx, wr_ptr_q[desc_i.ctx]}),
      .wdata_i(llr_i),
      .re_i   (1'b1),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // QUEUE UPDATE
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_queue
    logic                  tail_flushed;
    logic                  bypass;
    logic                  head_load;
    logic                  head_valid_d;
    logic [OUT_DATA_W-1:0] head_q;

    // An arrival goes to the head register when no live block is queued ahead
    // of it after this cycle, even behind flushed blocks still to be dropped.
    // A flushed head leaves without clearing the register.
    assign tail_flushed = (occ_q[c] != '0) && flushed_q[c][wr_ptr_q[c]-ENTRY_W'(1)];
    assign bypass = push[c] && ((occ_q[c] == '0) || soft_reset_i[c] || tail_flushed ||
                                (leave[c] && (occ_q[c] == OCC_W'(1))));

    always_comb begin
      head_load    = 1'b0;
      head_valid_d = head_valid_q[c];
      if (bypass) begin
        head_load    = 1'b1;
        head_valid_d = 1'b1;
      end else if (sent[c] || soft_reset_i[c]) begin
        head_valid_d = 1'b0;
      end else if (from_ram[c]) begin
        head_load    = 1'b1;
        head_valid_d = 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_load) begin
        head_q <= bypass ? llr_i : ram_rdata;
      end
    end

    assign head_data[c] = from_ram[c] ? ram_rdata : head_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_ptr_q[c]     <= '0;
        wr_ptr_q[c]     <= '0;
        occ_q[c]        <= '0;
        head_valid_q[c] <= 1'b0;
      end else begin
        rd_ptr_q[c]     <= rd_ptr_q[c] + ENTRY_W'(leave[c]);
        wr_ptr_q[c]     <= wr_ptr_q[c] + ENTRY_W'(push[c]);
        occ_q[c]        <= occ_q[c] + OCC_W'(push[c]) - OCC_W'(leave[c]);
        head_valid_q[c] <= head_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (room[c]) begin
        tuser_q[c][wr_ptr_q[c]] <= tuser_in;
        gen_q[c][wr_ptr_q[c]]   <= desc_i.gen;
      end
    end

    // A soft reset marks every block queued before it
    logic [EGRESS_DEPTH-1:0] flushed_d;

    always_comb begin
      flushed_d = flushed_q[c] | {EGRESS_DEPTH{soft_reset_i[c]}};
      if (room[c]) begin
        flushed_d[wr_ptr_q[c]] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flushed_q[c] <= '0;
      end else begin
        flushed_q[c] <= flushed_d;
      end
    end

    // CHECKS
    // The held beat is registered explicitly, so that the check does not
    // depend on how a simulator samples the ready inputs at the clock edge.
    logic [SEQ_W-1:0] head_seq;
    logic             held;
    logic             held_q;
    logic [SEQ_W-1:0] held_seq_q;
    logic [GEN_W-1:0] held_gen_q;

    assign head_seq = head_tuser[c][LLR_COUNT_W+:SEQ_W];
    assign held = m_axis_tvalid_o && (m_axis_tdest_o == CTX_W'(c)) && !m_axis_tready_i[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q     <= 1'b0;
        held_seq_q <= '0;
        held_gen_q <= '0;
      end else begin
        held_q     <= held;
        held_seq_q <= head_seq;
        held_gen_q <= head_gen[c];
      end
    end

    `PF_ASSERT(occupancy_a, occ_q[c] <= FULL)
    `PF_ASSERT_NEVER(head_twice_a, head_valid_q[c] && from_ram[c])
    `PF_ASSERT_NEVER(head_lost_a, head_valid_q[c] && (occ_q[c] == '0))
    `PF_ASSERT(head_held_a, ((occ_q[c] != '0) && !stale[c]) |-> (head_valid_q[c] || from_ram[c]))
    `PF_ASSERT(pointers_a, occ_q[c][ENTRY_W-1:0] == (wr_ptr_q[c] - rd_ptr_q[c]))
    `PF_ASSERT(
        beat_held_a,
        held_q |-> ((occ_q[c] != '0) && (head_seq == held_seq_q) && (head_gen[c] == held_gen_q)))
    `PF_ASSERT_KNOWN_IF(head_known_a, head_data[c], has_block[c])
  end

  // Beats of one context leave in sequence order. A dropped block marks the
  // block queued after it, or the next head, as allowed to skip numbers.
`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_order
    logic                    seen_q;
    logic                    drop_pending_q;
    logic                    head_gap_q;
    logic [EGRESS_DEPTH-1:0] entry_gap_q;
    logic [       SEQ_W-1:0] seq_q;
    logic [       GEN_W-1:0] gen_last_q;
    logic [       SEQ_W-1:0] seq_out;
    logic                    arrival_drop;
    logic                    skip;

    assign seq_out = m_axis_tuser_o[LLR_COUNT_W+:SEQ_W];
    assign arrival_drop = full_drop[c] || arrive_stale[c];
    assign skip = !seen_q || head_gap_q || entry_gap_q[rd_ptr_q[c]] || (head_gen[c] != gen_last_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seen_q         <= 1'b0;
        drop_pending_q <= 1'b0;
        head_gap_q     <= 1'b0;
        entry_gap_q    <= '0;
        seq_q          <= '0;
        gen_last_q     <= '0;
      end else begin
        if (push[c]) begin
          entry_gap_q[wr_ptr_q[c]] <= drop_pending_q;
          drop_pending_q           <= 1'b0;
        end else if (arrival_drop) begin
          drop_pending_q <= 1'b1;
        end
        if (sent[c]) begin
          seen_q     <= 1'b1;
          head_gap_q <= 1'b0;
          seq_q      <= seq_out;
          gen_last_q <= head_gen[c];
        end else if (stale[c]) begin
          head_gap_q <= 1'b1;
        end
      end
    end

    `PF_ASSERT(sequence_order_a, (sent[c] && !skip) |-> (seq_out == seq_q + SEQ_W'(1)))
  end
`endif

  // CHECKS
  `PF_STATIC_ASSERT(g_depth_pow2, EGRESS_DEPTH == (1 << ENTRY_W), "queue pointers wrap")

  `PF_ASSERT_NEVER(transfer_without_valid_a, transfer && !m_axis_tvalid_o)
  `PF_ASSERT(transfer_onehot_a, $onehot0(sent))
  `PF_ASSERT(transfer_ready_a, transfer == (m_axis_tvalid_o && m_axis_tready_i[m_axis_tdest_o]))
  `PF_ASSERT(owner_first_a, (owner_ready) |-> (grant == own_onehot))
  `PF_ASSERT(
      owner_unready_a,
      (m_axis_tvalid_o && !ready_q[m_axis_tdest_o]) |-> (own_onehot[m_axis_tdest_o] && (eligible == '0)))
  `PF_ASSERT_KNOWN(tvalid_known_a, m_axis_tvalid_o)
  `PF_ASSERT_KNOWN_IF(tdest_known_a, {m_axis_tdest_o, m_axis_tuser_o}, m_axis_tvalid_o)
  `PF_ASSERT_KNOWN_IF(desc_known_a, {desc_i.ctx, desc_i.gen}, desc_i.valid)
  `PF_ASSERT_KNOWN(soft_reset_known_a, soft_reset_i)
  `PF_ASSERT(desc_ctx_range_a, desc_i.valid |-> (32'(desc_i.ctx) < CONTEXTS))
  `PF_ASSERT(owner_ctx_range_a, owner_valid_i |-> (32'(owner_ctx_i) < CONTEXTS))
  `PF_ASSERT(refill_has_block_a, ram_re |-> (occ_q[fill_ctx] != '0))

endmodule
