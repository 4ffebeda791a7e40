// Per-context taps, pending tap updates and FFE tails ahead of the FFE.

`include "pf_assert.svh"

module pf_ctx_store
  import pf_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  pf_desc_t   issue_i,   // t0
    input  in_block_t  block_i,   // t0 + LAT_INGRESS
    input  pf_update_t update_i,
    output pf_desc_t   desc_o,    // t0 + AT_FFE
    output ext_block_t ext_o,
    output taps_t      taps_o
);

  localparam int unsigned PtrW = $clog2(PENDING);
  localparam int unsigned PendDepth = CONTEXTS * PENDING;
  localparam int unsigned PendAw = $clog2(PendDepth);
  localparam int unsigned DeltaW = $bits(tap_store_t);
  localparam int unsigned BodyW = $bits(pf_desc_t) - 1;
  localparam logic signed [TAP_STORE_W-1:0] TapOne = TAP_STORE_W'(1) << (TAP_ONE_SHIFT + TAP_GUARD);
  localparam logic signed [TAP_STORE_W-1:0] TapMax = {1'b0, {(TAP_STORE_W - 1) {1'b1}}};
  localparam logic signed [TAP_STORE_W-1:0] TapMin = {1'b1, {(TAP_STORE_W - 1) {1'b0}}};

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [BodyW-1:0] body_t;  // descriptor without its valid bit

  `PF_STATIC_ASSERT(g_pending_pow2, (1 << PtrW) == PENDING, "PENDING must be a power of two")
  `PF_STATIC_ASSERT(g_pend_aw, PendAw == CTX_W + PtrW, "pending address is {ctx, slot}")
  `PF_STATIC_ASSERT(g_tail_fits, TAIL <= SAMPLES, "tail longer than a block")
  `PF_STATIC_ASSERT(g_latency, LAT_STORE == 4 && LAT_INGRESS == 2, "stage plan assumes 4 and 2")

  function automatic ctap_t sat_add(input ctap_t base, input ctap_t delta);
    logic signed [TAP_STORE_W:0] sum_re;
    logic signed [TAP_STORE_W:0] sum_im;
    ctap_t result;
    sum_re = (TAP_STORE_W + 1)'(base.re) + (TAP_STORE_W + 1)'(delta.re);
    sum_im = (TAP_STORE_W + 1)'(base.im) + (TAP_STORE_W + 1)'(delta.im);
    if (sum_re[TAP_STORE_W] != sum_re[TAP_STORE_W-1]) begin
      result.re = sum_re[TAP_STORE_W] ? TapMin : TapMax;
    end else begin
      result.re = sum_re[TAP_STORE_W-1:0];
    end
    if (sum_im[TAP_STORE_W] != sum_im[TAP_STORE_W-1]) begin
      result.im = sum_im[TAP_STORE_W] ? TapMin : TapMax;
    end else begin
      result.im = sum_im[TAP_STORE_W-1:0];
    end
    return result;
  endfunction

  // TAG STAGE (t0 + 1)
  // The pending tags live in flops, so the oldest entry of the block's context
  // is checked and popped here and the next block of that context sees the pop.
  logic                                            tag_valid_q;
  body_t                                           tag_body_q;
  pf_desc_t                                        tag;

  logic     [CONTEXTS-1:0][PENDING-1:0]            pend_valid_q;
  logic     [CONTEXTS-1:0][PENDING-1:0]            pend_valid_d;
  logic     [CONTEXTS-1:0][PENDING-1:0][SEQ_W-1:0] pend_target_q;
  logic     [CONTEXTS-1:0][PENDING-1:0][GEN_W-1:0] pend_gen_q;
  ptr_t     [CONTEXTS-1:0]                         rd_ptr_q;
  ptr_t     [CONTEXTS-1:0]                         rd_ptr_d;
  ptr_t     [CONTEXTS-1:0]                         wr_ptr_q;
  ptr_t     [CONTEXTS-1:0]                         wr_ptr_d;
  logic     [CONTEXTS-1:0][  GEN_W-1:0]            ctx_gen_q;  // generation last seen at this stage
  logic     [CONTEXTS-1:0][  GEN_W-1:0]            ctx_gen_d;

  ptr_t                                            head;
  logic                                            head_valid;
  logic     [   SEQ_W-1:0]                         head_target;
  logic     [   GEN_W-1:0]                         head_gen;
  logic                                            tag_apply;
  logic                                            tag_same_ctx;
  logic     [   GEN_W-1:0]                         update_gen;
  logic                                            update_take;
  ptr_t                                            update_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= issue_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_body_q <= body_t'(issue_i);
  end

  assign tag = pf_desc_t'({tag_valid_q, tag_body_q});

  logic unused_tag;
  assign unused_tag = ^{tag.epoch, tag.cfg};

  assign head = rd_ptr_q[tag.ctx];
  assign head_valid = pend_valid_q[tag.ctx][head];
  assign head_target = pend_target_q[tag.ctx][head];
  assign head_gen = pend_gen_q[tag.ctx][head];
  assign tag_apply   = tag.valid && !tag.restart && head_valid &&
      (head_target == tag.seq) && (head_gen == tag.gen);

  // Updates of a generation other than the context's current one are dropped
  // on arrival, and a restart block flushes what is left, so the queue only
  // ever holds entries of the current generation.
  assign tag_same_ctx = tag.valid && (tag.ctx == update_i.ctx);
  assign update_gen = tag_same_ctx ? tag.gen : ctx_gen_q[update_i.ctx];
  assign update_take = update_i.valid && (update_i.gen == update_gen);
  assign update_slot = wr_ptr_q[update_i.ctx];

  always_comb begin
    pend_valid_d = pend_valid_q;
    rd_ptr_d     = rd_ptr_q;
    wr_ptr_d     = wr_ptr_q;
    ctx_gen_d    = ctx_gen_q;

    // Pop or flush
    if (tag.valid) begin
      ctx_gen_d[tag.ctx] = tag.gen;
      if (tag.restart) begin
        pend_valid_d[tag.ctx] = '0;
        rd_ptr_d[tag.ctx]     = wr_ptr_q[tag.ctx];
      end else if (tag_apply) begin
        pend_valid_d[tag.ctx][head] = 1'b0;
        rd_ptr_d[tag.ctx]           = head + ptr_t'(1);
      end
    end

    // Push
    if (update_take) begin
      pend_valid_d[update_i.ctx][update_slot] = 1'b1;
      wr_ptr_d[update_i.ctx]                  = update_slot + ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_target_q <= '0;
      pend_gen_q    <= '0;
      rd_ptr_q      <= '0;
      wr_ptr_q      <= '0;
      ctx_gen_q     <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      rd_ptr_q     <= rd_ptr_d;
      wr_ptr_q     <= wr_ptr_d;
      ctx_gen_q    <= ctx_gen_d;
      if (update_take) begin
        pend_target_q[update_i.ctx][update_slot] <= update_i.target;
        pend_gen_q[update_i.ctx][update_slot]    <= update_i.gen;
      end
    end
  end

  // PENDING DELTAS
  tap_store_t pend_rdata;

  pf_ram_1r1w #(
      .WIDTH(DeltaW),
      .DEPTH(PendDepth)
  ) u_pending (
      .clk_i  (clk_i),
      .we_i   (update_take),
      .waddr_i({update_i.ctx, update_slot}),
      .wdata_i(update_i.delta),
      .re_i   (tag_apply),
      .raddr_i({tag.ctx, head}),
      .rdata_o(pend_rdata)
  );

  // FETCH STAGE (t0 + 2)
  logic  fetch_valid_q;
  body_t fetch_body_q;
  logic  fetch_apply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= tag_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fetch_body_q  <= tag_body_q;
    fetch_apply_q <= tag_apply;
  end

  // MERGE STAGE (t0 + 3)
  // Taps and tail of the block's context are read and written back in this
  // one cycle, so back-to-back blocks of a context need no forwarding.
  logic                      merge_valid_q;
  body_t                     merge_body_q;
  logic                      merge_apply_q;
  tap_store_t                delta_q;
  in_block_t                 block_q;
  pf_desc_t                  merge;

  tap_store_t [CONTEXTS-1:0] taps_q;
  tail_t      [CONTEXTS-1:0] tail_q;
  tap_store_t                taps_base;
  tap_store_t                taps_next;
  tail_t                     tail_base;
  tail_t                     tail_next;
  ext_block_t                ext_next;
  taps_t                     taps_mult;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    merge_body_q  <= fetch_body_q;
    merge_apply_q <= fetch_apply_q;
    delta_q       <= fetch_apply_q ? pend_rdata : '0;
    block_q       <= block_i;
  end

  assign merge = pf_desc_t'({merge_valid_q, merge_body_q});

  // Fields that only pass through
  logic unused_merge;
  assign unused_merge = ^{merge.seq, merge.epoch, merge.gen, merge.cfg};

  // Initial taps for the restart block
  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          if (merge.restart) begin
            taps_base[o][i][t] = '0;
            if (o == i && t == CENTER_TAP) begin
              taps_base[o][i][t].re = TapOne;
            end
          end else begin
            taps_base[o][i][t] = taps_q[merge.ctx][o][i][t];
          end
          taps_next[o][i][t]    = sat_add(taps_base[o][i][t], delta_q[o][i][t]);
          taps_mult[o][i][t].re = taps_next[o][i][t].re[TAP_STORE_W-1:TAP_GUARD];
          taps_mult[o][i][t].im = taps_next[o][i][t].im[TAP_STORE_W-1:TAP_GUARD];
        end
      end
    end
  end

  // Tail, oldest sample at index 0
  always_comb begin
    tail_base = merge.restart ? '0 : tail_q[merge.ctx];
    for (int p = 0; p < POLS; p++) begin
      ext_next[p]  = {block_q[p], tail_base[p]};
      tail_next[p] = block_q[p][SAMPLES-1-:TAIL];
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge.valid && (merge.restart || merge_apply_q)) begin
      taps_q[merge.ctx] <= taps_next;
    end
    if (merge.valid) begin
      tail_q[merge.ctx] <= tail_next;
    end
  end

  // OUTPUT (t0 + 4)
  logic       out_valid_q;
  body_t      out_body_q;
  ext_block_t ext_q;
  taps_t      taps_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= merge_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_body_q <= merge_body_q;
    ext_q      <= ext_next;
    taps_out_q <= taps_mult;
  end

  assign desc_o = pf_desc_t'({out_valid_q, out_body_q});
  assign ext_o  = ext_q;
  assign taps_o = taps_out_q;

  // CHECKS
  `PF_ASSERT_KNOWN(issue_valid_known_a, issue_i.valid)
  `PF_ASSERT_KNOWN(update_valid_known_a, update_i.valid)
  `PF_ASSERT_KNOWN_IF(issue_known_a, {issue_i.ctx, issue_i.seq, issue_i.gen, issue_i.restart},
                      issue_i.valid)
  `PF_ASSERT_KNOWN_IF(update_known_a, {update_i.ctx, update_i.gen, update_i.target}, update_i.valid)
  `PF_ASSERT(issue_ctx_range_a, issue_i.valid |-> 32'(issue_i.ctx) < CONTEXTS)
  `PF_ASSERT(update_ctx_range_a, update_i.valid |-> 32'(update_i.ctx) < CONTEXTS)
  `PF_ASSERT_KNOWN_IF(block_known_a, block_i, fetch_valid_q)
  `PF_ASSERT_KNOWN(desc_valid_known_a, desc_o.valid)

  // A slot is freed in the cycle it is rewritten only by a pop of the same slot
  `PF_ASSERT_NEVER(
      pend_overflow_a,
      update_take && pend_valid_q[update_i.ctx][update_slot] && !(tag_same_ctx && (tag.restart || (tag_apply && head == update_slot))))
  `PF_ASSERT_NEVER(pend_stale_gen_a, tag.valid && !tag.restart && head_valid && head_gen != tag.gen)

`ifndef PF_ASSERT_OFF
  // Sequence bookkeeping for the checks only
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_seq0_q;  // restart block of the generation
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_seen_q;  // last block past the tag stage
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_applied_q;
  logic [CONTEXTS-1:0]            chk_applied_any_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_written_q;
  logic [CONTEXTS-1:0]            chk_written_any_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_adapt_from_q;  // first block of the adapting run
  logic [CONTEXTS-1:0]            chk_adapt_on_q;

  logic [   SEQ_W-1:0]            chk_seq0;
  logic [   SEQ_W-1:0]            chk_index;
  logic [   SEQ_W-1:0]            chk_delay;
  logic [   SEQ_W-1:0]            chk_period_mask;
  logic [   SEQ_W-1:0]            chk_adapt_from;
  logic                           chk_adapt_on;  // block m - D onwards adapted
  logic                           chk_due;
  logic [   SEQ_W-1:0]            chk_seen;
  logic                           chk_late;
  logic                           chk_write_order;
  logic                           chk_apply_order;
  logic                           chk_head_passed;

  // Sequence numbers wrap, so a is later than b when a - b is positive on SEQ_W bits
  function automatic logic seq_after(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1] && (diff != '0);
  endfunction

  always_comb begin
    chk_seq0 = tag.restart ? tag.seq : chk_seq0_q[tag.ctx];
    chk_index = tag.seq - chk_seq0;
    chk_delay = SEQ_W'(tag.cfg.delay);
    chk_period_mask = SEQ_W'((32'd1 << tag.cfg.upd_log2) - 32'd1);
    // adapt_en can change without a restart, so an update is only owed when
    // block m - D already adapted
    chk_adapt_on = !tag.restart && chk_adapt_on_q[tag.ctx] && tag.cfg.adapt_en;
    chk_adapt_from = chk_adapt_on ? chk_adapt_from_q[tag.ctx] : tag.seq;
    chk_due = tag.valid && tag.cfg.adapt_en && (chk_index >= chk_delay) &&
        (SEQ_W'(tag.seq - chk_adapt_from) >= chk_delay) &&
        (((chk_index - chk_delay + SEQ_W'(1)) & chk_period_mask) == '0);

    // The block now in the tag stage read the tags before this write
    chk_seen = tag_same_ctx ? tag.seq : chk_seen_q[update_i.ctx];
    chk_late = update_take && !seq_after(update_i.target, chk_seen);

    chk_write_order = update_take && chk_written_any_q[update_i.ctx] &&
        !(tag_same_ctx && tag.restart) &&
        !seq_after(update_i.target, chk_written_q[update_i.ctx]);
    chk_apply_order = tag_apply && chk_applied_any_q[tag.ctx] &&
        !seq_after(tag.seq, chk_applied_q[tag.ctx]);
    chk_head_passed = tag.valid && !tag.restart && head_valid && (head_gen == tag.gen) &&
        seq_after(tag.seq, head_target);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_seq0_q        <= '0;
      chk_seen_q        <= '0;
      chk_applied_q     <= '0;
      chk_applied_any_q <= '0;
      chk_written_q     <= '0;
      chk_written_any_q <= '0;
      chk_adapt_from_q  <= '0;
      chk_adapt_on_q    <= '0;
    end else begin
      if (tag.valid) begin
        chk_seq0_q[tag.ctx]       <= chk_seq0;
        chk_adapt_from_q[tag.ctx] <= chk_adapt_from;
        chk_adapt_on_q[tag.ctx]   <= tag.cfg.adapt_en;
        chk_seen_q[tag.ctx]       <= tag.seq;
        if (tag.restart) begin
          chk_applied_any_q[tag.ctx] <= 1'b0;
          chk_written_any_q[tag.ctx] <= 1'b0;
        end
        if (tag_apply) begin
          chk_applied_q[tag.ctx]     <= tag.seq;
          chk_applied_any_q[tag.ctx] <= 1'b1;
        end
      end
      if (update_take) begin
        chk_written_q[update_i.ctx]     <= update_i.target;
        chk_written_any_q[update_i.ctx] <= 1'b1;
      end
    end
  end

  `PF_ASSERT_NEVER(update_late_a, chk_late)
  `PF_ASSERT_NEVER(update_write_order_a, chk_write_order)
  `PF_ASSERT_NEVER(update_apply_order_a, chk_apply_order)
  `PF_ASSERT_NEVER(update_passed_a, chk_head_passed)
  `PF_ASSERT(update_missing_a, chk_due |-> tag_apply)
`endif

endmodule
