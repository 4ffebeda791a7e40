// Per-context taps, pending records and FFE tails ahead of the FFE.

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
  localparam int unsigned Spacing = GROUPS * UPDATE_PERIODS;  // block n to n + D
  localparam int unsigned BodyW = $bits(pf_desc_t) - 1;
  localparam logic signed [TAP_STORE_W-1:0] TapOne = TAP_STORE_W'(1) << (TAP_ONE_SHIFT + TAP_GUARD);
  localparam logic signed [TAP_STORE_W-1:0] TapMax = {1'b0, {(TAP_STORE_W - 1) {1'b1}}};
  localparam logic signed [TAP_STORE_W-1:0] TapMin = {1'b1, {(TAP_STORE_W - 1) {1'b0}}};

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [BodyW-1:0] body_t;  // descriptor without its valid bit
  typedef logic [PERIOD_W-1:0] position_t;

  typedef struct packed {
    phase_t     freq;
    tap_store_t delta;
  } entry_t;  // pending RAM word

  `PF_STATIC_ASSERT(g_pending_pow2, (1 << PtrW) == PENDING, "PENDING must be a power of two")
  `PF_STATIC_ASSERT(g_pend_aw, PendAw == CTX_W + PtrW, "pending address is {ctx, slot}")
  `PF_STATIC_ASSERT(g_tail_fits, TAIL <= SAMPLES, "tail longer than a block")
  `PF_STATIC_ASSERT(g_latency, LAT_STORE == 4 && LAT_INGRESS == 2, "stage plan assumes 4 and 2")
  `PF_STATIC_ASSERT(g_position_step, P < PERIOD_MIN, "frame position wraps once per block")
  `PF_STATIC_ASSERT(g_update_margin, UPDATE_DEADLINE <= Spacing,
                    "record written after its target's issue cycle")
  `PF_STATIC_ASSERT(g_spacing, ROUND_SLOTS % GROUPS == 0,
                    "a group's slots repeat every GROUPS cycles")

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

  // UPDATE REGISTER
  // Records are registered before the push to keep the adaptation unit's
  // output off the pending-tag decode. A record may arrive in the cycle its
  // target is issued, so its push lands in the cycle the target copies the
  // tags and is forwarded into that copy.
  logic       upd_valid_q;
  pf_update_t upd_body_q;
  pf_update_t upd;
  logic       upd_issue_same_q;  // registered record has the context of the block in the tag stage
  logic       update_take;
  ptr_t       update_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q      <= 1'b0;
      upd_issue_same_q <= 1'b0;
    end else begin
      upd_valid_q      <= update_i.valid;
      upd_issue_same_q <= update_i.valid && issue_i.valid && (update_i.ctx == issue_i.ctx);
    end
  end

  always_ff @(posedge clk_i) begin
    upd_body_q <= update_i;
  end

  always_comb begin
    upd       = upd_body_q;
    upd.valid = upd_valid_q;
  end

  // TAG STAGE (t0 + 1)
  // The pending tags of the block's context are copied out here. The pop is
  // decided one stage later, from this copy and the record pushed in this
  // cycle for the same context.
  logic tag_valid_q;
  body_t tag_body_q;
  logic [CONTEXTS-1:0] tag_sel_q;  // context, one-hot
  pf_desc_t tag;

  logic [CONTEXTS-1:0][PENDING-1:0] pend_valid_q;
  logic [CONTEXTS-1:0][PENDING-1:0] pend_valid_d;
  logic [CONTEXTS-1:0][PENDING-1:0][SEQ_W-1:0] pend_target_q;
  logic [CONTEXTS-1:0][PENDING-1:0][GEN_W-1:0] pend_gen_q;
  pf_frame_t [CONTEXTS-1:0][PENDING-1:0] pend_frame_q;
  ptr_t [CONTEXTS-1:0] rd_ptr_q;
  ptr_t [CONTEXTS-1:0] rd_ptr_d;
  ptr_t [CONTEXTS-1:0] wr_ptr_q;
  ptr_t [CONTEXTS-1:0] wr_ptr_d;
  logic [CONTEXTS-1:0][GEN_W-1:0] ctx_gen_q;  // generation last seen at the check stage
  logic [CONTEXTS-1:0][GEN_W-1:0] ctx_gen_d;

  logic [PENDING-1:0] snap_valid;
  logic [PENDING-1:0][SEQ_W-1:0] snap_target;
  logic [PENDING-1:0][GEN_W-1:0] snap_gen;
  pf_frame_t [PENDING-1:0] snap_frame;
  ptr_t snap_rd_ptr;
  logic tag_push;  // record pushed now for the block's context
  logic [PENDING-1:0] snap_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= 1'b0;
    end else begin
      tag_valid_q <= issue_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    tag_body_q <= body_t'(issue_i);
    for (int c = 0; c < CONTEXTS; c++) begin
      tag_sel_q[c] <= issue_i.ctx == CTX_W'(c);
    end
  end

  assign tag = pf_desc_t'({tag_valid_q, tag_body_q});

  logic unused_tag;
  assign unused_tag = ^{tag.epoch, tag.restart, tag.gen, tag.frame, tag.frame_pos, tag.freq, tag.cfg};

  always_comb begin
    snap_valid  = '0;
    snap_target = '0;
    snap_gen    = '0;
    snap_frame  = '0;
    snap_rd_ptr = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (tag_sel_q[c]) begin
        snap_valid |= pend_valid_q[c];
        snap_target |= pend_target_q[c];
        snap_gen |= pend_gen_q[c];
        snap_frame |= pend_frame_q[c];
        snap_rd_ptr |= rd_ptr_q[c];
      end
    end

    // Forwarded push
    snap_push = '0;
    if (tag_push) begin
      snap_push[update_slot]   = 1'b1;
      snap_target[update_slot] = upd.target;
      snap_gen[update_slot]    = upd.gen;
      snap_frame[update_slot]  = upd.frame;
    end
  end

  // CHECK STAGE (t0 + 2)
  // The head entry is checked against the block and popped here. The copy
  // was taken a cycle ago, so the pop or flush of the block just ahead of
  // this one, if it has the same context, is forwarded into it. The push
  // forwarded at the copy is kept apart, because it may reuse a slot that
  // the block ahead popped. Pushes since the copy target later blocks and
  // cannot match.
  logic                                check_valid_q;
  body_t                               check_body_q;
  logic      [CONTEXTS-1:0]            check_sel_q;
  pf_desc_t                            check;
  logic      [ PENDING-1:0]            snap_valid_q;
  logic      [ PENDING-1:0]            snap_push_q;
  logic      [ PENDING-1:0][SEQ_W-1:0] snap_target_q;
  logic      [ PENDING-1:0][GEN_W-1:0] snap_gen_q;
  pf_frame_t [ PENDING-1:0]            snap_frame_q;
  ptr_t                                snap_rd_ptr_q;

  logic                                ahead_same_q;  // block one cycle ahead has this context
  logic                                upd_same_q;  // registered update has this context
  ptr_t                                last_rd_ptr_q;  // read pointer after the block ahead
  logic      [ PENDING-1:0]            last_clear_q;  // entries it popped or flushed

  ptr_t                                head;
  logic      [ PENDING-1:0]            head_valid_vec;
  logic                                head_valid;
  logic      [   SEQ_W-1:0]            head_target;
  logic      [   GEN_W-1:0]            head_gen;
  pf_frame_t                           head_frame;
  ptr_t                                check_wr_ptr;
  ptr_t                                check_rd_ptr_next;
  logic      [ PENDING-1:0]            check_clear;
  logic                                check_apply;
  logic                                check_same_upd;
  logic      [   GEN_W-1:0]            update_gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= tag_valid_q;
    end
  end

  // The same-context flags are formed a cycle early from the one-hot
  // selects, so the forwarding multiplexers are driven from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_same_q <= 1'b0;
      upd_same_q   <= 1'b0;
    end else begin
      ahead_same_q <= tag_valid_q && check_valid_q && |(tag_sel_q & check_sel_q);
      upd_same_q   <= tag_valid_q && tag_sel_q[update_i.ctx];
    end
  end

  always_ff @(posedge clk_i) begin
    check_body_q  <= tag_body_q;
    check_sel_q   <= tag_sel_q;
    snap_valid_q  <= snap_valid;
    snap_push_q   <= snap_push;
    snap_target_q <= snap_target;
    snap_gen_q    <= snap_gen;
    snap_frame_q  <= snap_frame;
    snap_rd_ptr_q <= snap_rd_ptr;
  end

  assign check = pf_desc_t'({check_valid_q, check_body_q});

  logic unused_check;
  assign unused_check = ^{check.epoch, check.frame, check.frame_pos, check.freq};

  // Forwarding from the block one cycle ahead
  assign head = ahead_same_q ? last_rd_ptr_q : snap_rd_ptr_q;
  assign head_valid_vec = (ahead_same_q ? (snap_valid_q & ~last_clear_q) : snap_valid_q) |
      snap_push_q;
  assign head_valid = head_valid_vec[head];
  assign head_target = snap_target_q[head];
  assign head_gen = snap_gen_q[head];
  assign head_frame = snap_frame_q[head];
  assign check_apply    = check.valid && !check.restart && head_valid &&
      (head_target == check.seq) && (head_gen == check.gen);

  always_comb begin
    check_wr_ptr = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      check_wr_ptr |= check_sel_q[c] ? wr_ptr_q[c] : '0;
    end
  end

  always_comb begin
    check_clear       = '0;
    check_rd_ptr_next = head;
    if (check.restart) begin
      check_clear       = '1;
      check_rd_ptr_next = check_wr_ptr;
    end else if (check_apply) begin
      check_clear[head] = 1'b1;
      check_rd_ptr_next = head + ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rd_ptr_q <= '0;
      last_clear_q  <= '0;
    end else begin
      last_rd_ptr_q <= check_rd_ptr_next;
      last_clear_q  <= check_clear;
    end
  end

  // Updates of a generation other than the context's current one are dropped
  // on arrival, and a restart block flushes what is left, so the queue only
  // ever holds entries of the current generation.
  assign check_same_upd = upd_same_q;
  assign update_gen     = check_same_upd ? check.gen : ctx_gen_q[upd.ctx];
  assign update_take    = upd.valid && (upd.gen == update_gen);
  assign update_slot    = wr_ptr_q[upd.ctx];
  assign tag_push       = update_take && upd_issue_same_q;

  always_comb begin
    pend_valid_d = pend_valid_q;
    rd_ptr_d     = rd_ptr_q;
    wr_ptr_d     = wr_ptr_q;
    ctx_gen_d    = ctx_gen_q;

    // Pop or flush
    for (int c = 0; c < CONTEXTS; c++) begin
      if (check.valid && check_sel_q[c]) begin
        ctx_gen_d[c]    = check.gen;
        pend_valid_d[c] = pend_valid_q[c] & ~check_clear;
        rd_ptr_d[c]     = check_rd_ptr_next;
      end
    end

    // Push
    if (update_take) begin
      pend_valid_d[upd.ctx][update_slot] = 1'b1;
      wr_ptr_d[upd.ctx]                  = update_slot + ptr_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q  <= '0;
      pend_target_q <= '0;
      pend_gen_q    <= '0;
      pend_frame_q  <= '0;
      rd_ptr_q      <= '0;
      wr_ptr_q      <= '0;
      ctx_gen_q     <= '0;
    end else begin
      pend_valid_q <= pend_valid_d;
      rd_ptr_q     <= rd_ptr_d;
      wr_ptr_q     <= wr_ptr_d;
      ctx_gen_q    <= ctx_gen_d;
      if (update_take) begin
        pend_target_q[upd.ctx][update_slot] <= upd.target;
        pend_gen_q[upd.ctx][update_slot]    <= upd.gen;
        pend_frame_q[upd.ctx][update_slot]  <= upd.frame;
      end
    end
  end

  // PENDING DELTAS AND FREQUENCIES
  // The frequency rides in the RAM word beside the delta. Only the merge
  // stage needs it, so flops and a snapshot mux for it would buy nothing.
  // A read that meets a write to its own address returns the old word, which
  // is the entry being popped, the only way the two can meet.
  entry_t pend_wdata;
  entry_t pend_rdata;

  assign pend_wdata = '{freq: upd.freq, delta: upd.delta};

  pf_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(PendDepth)
  ) u_pending (
      .clk_i  (clk_i),
      .we_i   (update_take),
      .waddr_i({upd.ctx, update_slot}),
      .wdata_i(pend_wdata),
      .re_i   (check_apply),
      .raddr_i({check.ctx, head}),
      .rdata_o(pend_rdata)
  );

  // TAP, TAIL, FRAME AND FREQUENCY READ
  // Per-context state is read here and written back at the merge stage, so
  // the merge result of a block of the same context one cycle ahead is
  // forwarded.
  logic                      merge_valid_q;
  body_t                     merge_body_q;
  logic       [CONTEXTS-1:0] merge_sel_q;
  logic                      merge_apply_q;
  pf_desc_t                  merge;
  tap_store_t                taps_base_q;
  tail_t                     tail_base_q;
  pf_frame_t                 frame_base_q;
  phase_t                    freq_base_q;
  position_t                 position_base_q;
  pf_frame_t                 frame_apply_q;  // state carried by the applied update
  in_block_t                 block_q;

  tap_store_t [CONTEXTS-1:0] taps_q;
  tail_t      [CONTEXTS-1:0] tail_q;
  tap_store_t                taps_read;
  tail_t                     tail_read;
  tap_store_t                taps_base;
  tail_t                     tail_base;
  tap_store_t                taps_next;
  tail_t                     tail_next;

  pf_frame_t  [CONTEXTS-1:0] frame_q;  // state of the last applied update
  position_t  [CONTEXTS-1:0] position_q;  // frame position of the next block
  pf_frame_t                 frame_read;
  position_t                 position_read;
  pf_frame_t                 frame_base;
  position_t                 position_base;
  pf_frame_t                 frame_next;
  position_t                 position_next;

  phase_t     [CONTEXTS-1:0] freq_q;  // applied frequency
  phase_t                    freq_read;
  phase_t                    freq_base;
  phase_t                    freq_next;

  always_comb begin
    taps_read     = '0;
    tail_read     = '0;
    frame_read    = '0;
    position_read = '0;
    freq_read     = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (check_sel_q[c]) begin
        taps_read |= taps_q[c];
        tail_read |= tail_q[c];
        frame_read |= frame_q[c];
        position_read |= position_q[c];
        freq_read |= freq_q[c];
      end
    end
  end

  // Initial taps, zero tail, zero frequency and no frame lock for the restart block
  always_comb begin
    if (check.restart) begin
      taps_base = '0;
      for (int o = 0; o < POLS; o++) begin
        taps_base[o][o][CENTER_TAP].re = TapOne;
      end
      tail_base     = '0;
      frame_base    = '0;
      position_base = '0;
      freq_base     = '0;
    end else if (ahead_same_q) begin
      taps_base     = taps_next;
      tail_base     = tail_next;
      frame_base    = frame_next;
      position_base = position_next;
      freq_base     = freq_next;
    end else begin
      taps_base     = taps_read;
      tail_base     = tail_read;
      frame_base    = frame_read;
      position_base = position_read;
      freq_base     = freq_read;
    end
  end

  // MERGE STAGE (t0 + 3)
  tap_store_t delta;
  ext_block_t ext_next;
  taps_t      taps_mult;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= check_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    merge_body_q    <= check_body_q;
    merge_sel_q     <= check_sel_q;
    merge_apply_q   <= check_apply;
    taps_base_q     <= taps_base;
    tail_base_q     <= tail_base;
    frame_base_q    <= frame_base;
    freq_base_q     <= freq_base;
    position_base_q <= position_base;
    frame_apply_q   <= head_frame;
    block_q         <= block_i;
  end

  assign merge = pf_desc_t'({merge_valid_q, merge_body_q});

  // Fields that only pass through
  logic unused_merge;
  assign unused_merge = ^{merge.ctx, merge.seq, merge.epoch, merge.gen, merge.restart, merge.cfg,
                          merge.frame, merge.frame_pos, merge.freq};

  assign delta = merge_apply_q ? pend_rdata.delta : '0;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          taps_next[o][i][t]    = sat_add(taps_base_q[o][i][t], delta[o][i][t]);
          taps_mult[o][i][t].re = taps_next[o][i][t].re[TAP_STORE_W-1:TAP_GUARD];
          taps_mult[o][i][t].im = taps_next[o][i][t].im[TAP_STORE_W-1:TAP_GUARD];
        end
      end
    end
  end

  // Frame state, frequency and position
  // The block that applies a record takes the state and frequency it
  // carries. The position steps by P with one subtract, because P is below
  // every legal pilot period.
  logic [PERIOD_W:0] position_sum;

  always_comb begin
    frame_next   = merge_apply_q ? frame_apply_q : frame_base_q;
    freq_next    = merge_apply_q ? pend_rdata.freq : freq_base_q;
    position_sum = {1'b0, position_base_q} + (PERIOD_W + 1)'(P);
    if (merge.cfg.pilot_period == '0) begin
      position_next = '0;
    end else if (position_sum >= {1'b0, merge.cfg.pilot_period}) begin
      position_next = PERIOD_W'(position_sum - {1'b0, merge.cfg.pilot_period});
    end else begin
      position_next = PERIOD_W'(position_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q    <= '0;
      position_q <= '0;
      freq_q     <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (merge.valid && merge_sel_q[c]) begin
          frame_q[c]    <= frame_next;
          position_q[c] <= position_next;
          freq_q[c]     <= freq_next;
        end
      end
    end
  end

  // Tail, oldest sample at index 0
  always_comb begin
    for (int p = 0; p < POLS; p++) begin
      ext_next[p]  = {block_q[p], tail_base_q[p]};
      tail_next[p] = block_q[p][SAMPLES-1-:TAIL];
    end
  end

  // Every block writes its context back, unchanged taps included
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (merge.valid && merge_sel_q[c]) begin
        taps_q[c] <= taps_next;
        tail_q[c] <= tail_next;
      end
    end
  end

  // OUTPUT (t0 + 4)
  pf_desc_t   merge_out;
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

  always_comb begin
    merge_out           = merge;
    merge_out.frame     = frame_next;
    merge_out.freq      = freq_next;
    merge_out.frame_pos = position_base_q;
  end

  // The valid bit has a register of its own
  logic unused_out;
  assign unused_out = merge_out.valid;

  always_ff @(posedge clk_i) begin
    out_body_q <= body_t'(merge_out);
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
  `PF_ASSERT_KNOWN_IF(update_frame_known_a, {update_i.frame, update_i.freq}, update_i.valid)
  `PF_ASSERT(issue_ctx_range_a, issue_i.valid |-> 32'(issue_i.ctx) < CONTEXTS)
  `PF_ASSERT(update_ctx_range_a, update_i.valid |-> 32'(update_i.ctx) < CONTEXTS)
  `PF_ASSERT_KNOWN_IF(block_known_a, block_i, check_valid_q)
  `PF_ASSERT_KNOWN(desc_valid_known_a, desc_o.valid)

  // A slot is freed in the cycle it is rewritten only by a pop of the same slot
  `PF_ASSERT_NEVER(
      pend_overflow_a,
      update_take && pend_valid_q[upd.ctx][update_slot] && !(check_same_upd && check_clear[update_slot]))
  `PF_ASSERT_NEVER(pend_stale_gen_a,
                   check.valid && !check.restart && head_valid && head_gen != check.gen)
  // The entry read is already in the RAM, so a write to its slot in the same
  // cycle can only be the push that refills it after this pop
  `PF_ASSERT(pend_read_written_a, check_apply |-> pend_valid_q[check.ctx][head])

`ifndef PF_ASSERT_OFF
  // A forwarded frame state or position is the one the block ahead wrote back
  logic chk_forwarded_q;
  logic chk_position_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_forwarded_q <= 1'b0;
    end else begin
      chk_forwarded_q <= check.valid && !check.restart && ahead_same_q;
    end
  end

  assign chk_position_ok = (merge.cfg.pilot_period == '0) ? (position_base_q == '0) :
      (position_base_q < merge.cfg.pilot_period);

  `PF_ASSERT(frame_forward_a, chk_forwarded_q |-> (frame_base_q == frame_q[merge.ctx]))
  `PF_ASSERT(position_forward_a, chk_forwarded_q |-> (position_base_q == position_q[merge.ctx]))
  `PF_ASSERT(position_range_a, merge.valid |-> chk_position_ok)
  `PF_ASSERT(frame_restart_a, (merge.valid && merge.restart) |-> (frame_next == '0))
  `PF_ASSERT(freq_restart_a, (merge.valid && merge.restart) |-> (freq_next == '0))
  `PF_ASSERT(freq_forward_a, chk_forwarded_q |-> (freq_base_q == freq_q[merge.ctx]))

  // Sequence bookkeeping for the checks only
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_seq0_q;  // restart block of the generation
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_seen_q;  // last block that copied its tags
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_applied_q;
  logic [CONTEXTS-1:0]            chk_applied_any_q;
  logic [CONTEXTS-1:0][SEQ_W-1:0] chk_written_q;
  logic [CONTEXTS-1:0]            chk_written_any_q;

  logic [   SEQ_W-1:0]            chk_seq0;
  logic [   SEQ_W-1:0]            chk_index;
  logic [   SEQ_W-1:0]            chk_delay;
  logic [   SEQ_W-1:0]            chk_period_mask;
  logic                           chk_due;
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
    chk_seq0 = check.restart ? check.seq : chk_seq0_q[check.ctx];
    chk_index = check.seq - chk_seq0;
    chk_delay = SEQ_W'(check.cfg.delay);
    chk_period_mask = SEQ_W'((32'd1 << check.cfg.upd_log2) - 32'd1);
    // Every period end forms a record, adapt_en or not
    chk_due = check.valid && (chk_index >= chk_delay) &&
        (((chk_index - chk_delay + SEQ_W'(1)) & chk_period_mask) == '0);

    // The block now in the tag stage takes a push by forwarding, so only
    // blocks already past it are too late
    chk_late = update_take && !seq_after(upd.target, chk_seen_q[upd.ctx]);

    chk_write_order = update_take && chk_written_any_q[upd.ctx] &&
        !(check_same_upd && check.restart) &&
        !seq_after(upd.target, chk_written_q[upd.ctx]);
    chk_apply_order = check_apply && chk_applied_any_q[check.ctx] &&
        !seq_after(check.seq, chk_applied_q[check.ctx]);
    chk_head_passed = check.valid && !check.restart && head_valid && (head_gen == check.gen) &&
        seq_after(check.seq, head_target);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_seq0_q        <= '0;
      chk_seen_q        <= '0;
      chk_applied_q     <= '0;
      chk_applied_any_q <= '0;
      chk_written_q     <= '0;
      chk_written_any_q <= '0;
    end else begin
      if (check.valid) begin
        chk_seq0_q[check.ctx] <= chk_seq0;
        if (check.restart) begin
          chk_applied_any_q[check.ctx] <= 1'b0;
          chk_written_any_q[check.ctx] <= 1'b0;
        end
        if (check_apply) begin
          chk_applied_q[check.ctx]     <= check.seq;
          chk_applied_any_q[check.ctx] <= 1'b1;
        end
      end
      if (tag.valid) begin
        chk_seen_q[tag.ctx] <= tag.seq;
      end
      if (update_take) begin
        chk_written_q[upd.ctx]     <= upd.target;
        chk_written_any_q[upd.ctx] <= 1'b1;
      end
    end
  end

  `PF_ASSERT_NEVER(update_late_a, chk_late)
  `PF_ASSERT_NEVER(update_write_order_a, chk_write_order)
  `PF_ASSERT_NEVER(update_apply_order_a, chk_apply_order)
  `PF_ASSERT_NEVER(update_passed_a, chk_head_passed)
  `PF_ASSERT(update_missing_a, chk_due |-> check_apply)
`endif

endmodule
