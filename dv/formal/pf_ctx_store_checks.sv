// Context store properties for simulation, bound into pf_ctx_store.

`include "pf_assert.svh"

module pf_ctx_store_checks
  import pf_pkg::*;
(
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input pf_desc_t                                                  issue_i,
    input pf_update_t                                                update_i,
    input pf_desc_t                                                  desc_o,
    input taps_t                                                     taps_o,
    // pending tags of the store
    input pf_desc_t                                                  check,
    input pf_update_t                                                upd,
    input logic                                                      update_take,
    input logic       [CONTEXTS-1:0][        PENDING-1:0]            pend_valid_q,
    input logic       [CONTEXTS-1:0][        PENDING-1:0][SEQ_W-1:0] pend_target_q,
    input logic       [CONTEXTS-1:0][        PENDING-1:0][GEN_W-1:0] pend_gen_q,
    input logic       [CONTEXTS-1:0][$clog2(PENDING)-1:0]            rd_ptr_q,
    input logic       [CONTEXTS-1:0][$clog2(PENDING)-1:0]            wr_ptr_q,
    input logic       [CONTEXTS-1:0][          GEN_W-1:0]            ctx_gen_q
);

  localparam int unsigned PtrW = $clog2(PENDING);

  typedef logic [PtrW-1:0] ptr_t;

  localparam logic signed [TAP_STORE_W-1:0] TapOne = TAP_STORE_W'(1) << (TAP_ONE_SHIFT + TAP_GUARD);
  localparam logic signed [TAP_STORE_W-1:0] TapMax = {1'b0, {(TAP_STORE_W - 1) {1'b1}}};
  localparam logic signed [TAP_STORE_W-1:0] TapMin = {1'b1, {(TAP_STORE_W - 1) {1'b0}}};

  function automatic logic signed [TAP_STORE_W-1:0] sat_sum(input logic signed [TAP_STORE_W-1:0] a,
                                                            input logic signed [TAP_STORE_W-1:0] b);
    logic signed [TAP_STORE_W:0] sum;
    sum = (TAP_STORE_W + 1)'(a) + (TAP_STORE_W + 1)'(b);
    if (sum > (TAP_STORE_W + 1)'(TapMax)) return TapMax;
    if (sum < (TAP_STORE_W + 1)'(TapMin)) return TapMin;
    return sum[TAP_STORE_W-1:0];
  endfunction

  function automatic logic seq_after(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return !diff[SEQ_W-1] && (diff != '0);
  endfunction

  // REFERENCE TAPS
  // Records wait in a list per context until a block of their generation
  // with their target number is issued, which takes every matching one.
  // A restart block starts from the initial taps and drops the list, and a
  // record whose target has passed is dropped without being applied. A
  // record reaches a block issued in its own cycle. A block takes the frame
  // state and frequency of the last record applied at or before it, and its
  // frame position is worked out from its block count.
  tap_store_t [ CONTEXTS-1:0]                          model_q;
  logic       [ CONTEXTS-1:0][ PENDING-1:0]            wait_valid_q;
  logic       [ CONTEXTS-1:0][ PENDING-1:0][GEN_W-1:0] wait_gen_q;
  logic       [ CONTEXTS-1:0][ PENDING-1:0][SEQ_W-1:0] wait_target_q;
  tap_store_t [ CONTEXTS-1:0][ PENDING-1:0]            wait_delta_q;
  pf_frame_t  [ CONTEXTS-1:0][ PENDING-1:0]            wait_frame_q;
  phase_t     [ CONTEXTS-1:0][ PENDING-1:0]            wait_freq_q;
  pf_frame_t  [ CONTEXTS-1:0]                          model_frame_q;
  phase_t     [ CONTEXTS-1:0]                          model_freq_q;
  logic       [ CONTEXTS-1:0][        31:0]            model_blocks_q;  // since the restart block
  logic       [ CONTEXTS-1:0]                          seen_q;
  logic       [ CONTEXTS-1:0][   SEQ_W-1:0]            last_seq_q;
  logic       [ CONTEXTS-1:0][   GEN_W-1:0]            last_gen_q;
  logic       [LAT_STORE-1:0]                          expect_valid_q;
  tap_store_t [LAT_STORE-1:0]                          expect_q;
  pf_frame_t  [LAT_STORE-1:0]                          expect_frame_q;
  phase_t     [LAT_STORE-1:0]                          expect_freq_q;
  logic       [LAT_STORE-1:0][PERIOD_W-1:0]            expect_position_q;
  logic                                                list_full;
  logic                                                update_late;
  logic                                                update_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q   <= '0;
      seen_q         <= '0;
      last_seq_q     <= '0;
      last_gen_q     <= '0;
      expect_valid_q <= '0;
    end else begin
      tap_store_t taps;
      pf_frame_t frame;
      phase_t freq;
      logic [31:0] blocks;
      logic [PERIOD_W-1:0] position;
      logic [CONTEXTS-1:0][PENDING-1:0] valid;
      logic [CONTEXTS-1:0][PENDING-1:0][GEN_W-1:0] gen;
      logic [CONTEXTS-1:0][PENDING-1:0][SEQ_W-1:0] target;
      tap_store_t [CONTEXTS-1:0][PENDING-1:0] delta;
      pf_frame_t [CONTEXTS-1:0][PENDING-1:0] carried_frame;
      phase_t [CONTEXTS-1:0][PENDING-1:0] carried_freq;
      int slot;

      valid         = wait_valid_q;
      gen           = wait_gen_q;
      target        = wait_target_q;
      delta         = wait_delta_q;
      carried_frame = wait_frame_q;
      carried_freq  = wait_freq_q;
      slot          = 0;
      frame         = '0;
      freq          = '0;
      blocks        = '0;
      position      = '0;

      // A record joins the list before the block issued in its cycle looks
      if (update_i.valid) begin
        for (int k = PENDING - 1; k >= 0; k--) begin
          if (!wait_valid_q[update_i.ctx][k]) slot = k;
        end
        if (!list_full) begin
          valid[update_i.ctx][slot]         = 1'b1;
          gen[update_i.ctx][slot]           = update_i.gen;
          target[update_i.ctx][slot]        = update_i.target;
          delta[update_i.ctx][slot]         = update_i.delta;
          carried_frame[update_i.ctx][slot] = update_i.frame;
          carried_freq[update_i.ctx][slot]  = update_i.freq;
        end
      end

      taps = '0;
      if (issue_i.valid) begin
        if (issue_i.restart) begin
          for (int o = 0; o < POLS; o++) begin
            taps[o][o][CENTER_TAP].re = TapOne;
          end
          valid[issue_i.ctx] = '0;
        end else begin
          taps   = model_q[issue_i.ctx];
          frame  = model_frame_q[issue_i.ctx];
          freq   = model_freq_q[issue_i.ctx];
          blocks = model_blocks_q[issue_i.ctx] + 32'd1;
          for (int k = 0; k < PENDING; k++) begin
            if (valid[issue_i.ctx][k] && (gen[issue_i.ctx][k] == issue_i.gen) &&
                (target[issue_i.ctx][k] == issue_i.seq)) begin
              for (int o = 0; o < POLS; o++) begin
                for (int i = 0; i < POLS; i++) begin
                  for (int t = 0; t < TAPS; t++) begin
                    taps[o][i][t].re = sat_sum(taps[o][i][t].re, delta[issue_i.ctx][k][o][i][t].re);
                    taps[o][i][t].im = sat_sum(taps[o][i][t].im, delta[issue_i.ctx][k][o][i][t].im);
                  end
                end
              end
              frame = carried_frame[issue_i.ctx][k];
              freq = carried_freq[issue_i.ctx][k];
              valid[issue_i.ctx][k] = 1'b0;
            end else if (valid[issue_i.ctx][k] &&
                         ((gen[issue_i.ctx][k] != issue_i.gen) ||
                          seq_after(
                    issue_i.seq, target[issue_i.ctx][k]
                ))) begin
              valid[issue_i.ctx][k] = 1'b0;
            end
          end
        end
        if (issue_i.cfg.pilot_period != '0) begin
          position = PERIOD_W'((64'(blocks) * 64'(P)) % 64'(issue_i.cfg.pilot_period));
        end
        model_q[issue_i.ctx]        <= taps;
        model_frame_q[issue_i.ctx]  <= frame;
        model_freq_q[issue_i.ctx]   <= freq;
        model_blocks_q[issue_i.ctx] <= blocks;
        seen_q[issue_i.ctx]         <= 1'b1;
        last_seq_q[issue_i.ctx]     <= issue_i.seq;
        last_gen_q[issue_i.ctx]     <= issue_i.gen;
      end

      wait_gen_q        <= gen;
      wait_target_q     <= target;
      wait_delta_q      <= delta;
      wait_frame_q      <= carried_frame;
      wait_freq_q       <= carried_freq;
      wait_valid_q      <= valid;
      expect_valid_q    <= {expect_valid_q[LAT_STORE-2:0], issue_i.valid};
      expect_q          <= {expect_q[LAT_STORE-2:0], taps};
      expect_frame_q    <= {expect_frame_q[LAT_STORE-2:0], frame};
      expect_freq_q     <= {expect_freq_q[LAT_STORE-2:0], freq};
      expect_position_q <= {expect_position_q[LAT_STORE-2:0], position};
    end
  end

  // The list of a context never holds more than PENDING updates
  assign list_full = update_i.valid && (&wait_valid_q[update_i.ctx]);

  // A record of the generation in issue targets a block not yet issued, or
  // issued in the same cycle
  assign update_late = update_i.valid && seen_q[update_i.ctx] &&
      (update_i.gen == last_gen_q[update_i.ctx]) &&
      !seq_after(
      update_i.target, last_seq_q[update_i.ctx]
  );

  // Updates of one generation come in target order
  always_comb begin
    update_order = 1'b0;
    for (int k = 0; k < PENDING; k++) begin
      update_order |= update_i.valid && wait_valid_q[update_i.ctx][k] &&
          (wait_gen_q[update_i.ctx][k] == update_i.gen) &&
          !seq_after(update_i.target, wait_target_q[update_i.ctx][k]);
    end
  end

  // UPDATE TARGETS
  // An update of the generation in issue targets n + D, where block n was
  // already issued and ends an update period counted from the restart block.
  // D and the period are those the restart block carried.
  logic [CONTEXTS-1:0][     SEQ_W-1:0] restart_seq_q;
  logic [CONTEXTS-1:0][   DELAY_W-1:0] delay_q;
  logic [CONTEXTS-1:0][UPD_LOG2_W-1:0] upd_log2_q;
  logic                                update_current;
  logic                                update_target_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_seq_q <= '0;
      delay_q       <= '0;
      upd_log2_q    <= '0;
    end else if (issue_i.valid && issue_i.restart) begin
      restart_seq_q[issue_i.ctx] <= issue_i.seq;
      delay_q[issue_i.ctx]       <= issue_i.cfg.delay;
      upd_log2_q[issue_i.ctx]    <= issue_i.cfg.upd_log2;
    end
  end

  always_comb begin
    logic [SEQ_W-1:0] source;
    logic [SEQ_W-1:0] index;
    logic [SEQ_W-1:0] period_mask;
    source = update_i.target - SEQ_W'(delay_q[update_i.ctx]);
    index = source - restart_seq_q[update_i.ctx];
    period_mask = (SEQ_W'(1) << upd_log2_q[update_i.ctx]) - SEQ_W'(1);
    update_current   = update_i.valid && seen_q[update_i.ctx] &&
        (update_i.gen == last_gen_q[update_i.ctx]);
    update_target_ok = (((index + SEQ_W'(1)) & period_mask) == '0) &&
        !seq_after(source, last_seq_q[update_i.ctx]) && (index[SEQ_W-1] == 1'b0);
  end

  // MULTIPLIER TAPS
  taps_t expect_taps;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          expect_taps[o][i][t].re = expect_q[LAT_STORE-1][o][i][t].re[TAP_STORE_W-1:TAP_GUARD];
          expect_taps[o][i][t].im = expect_q[LAT_STORE-1][o][i][t].im[TAP_STORE_W-1:TAP_GUARD];
        end
      end
    end
  end

  // DESCRIPTOR
  // The store fills in the frame state, frequency and position and passes
  // every other field through.
  pf_desc_t desc_body;
  pf_desc_t issue_body;

  always_comb begin
    desc_body            = desc_o;
    desc_body.frame      = '0;
    desc_body.freq       = '0;
    desc_body.frame_pos  = '0;
    issue_body           = issue_i;
    issue_body.frame     = '0;
    issue_body.freq      = '0;
    issue_body.frame_pos = '0;
  end

  // PENDING RING
  // Each context's entries are one run of the ring from the read pointer to
  // the write pointer, all of the generation last checked, with targets
  // rising in ring order. A push lands no later than the cycle in which the
  // block it targets copies the tags, so it never targets a block in the
  // check stage.
  logic [CONTEXTS-1:0] ring_ok;
  logic [CONTEXTS-1:0] gen_ok;
  logic [CONTEXTS-1:0] order_ok;
  logic                margin_ok;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      logic [PtrW-1:0] count;
      logic            full;
      count       = wr_ptr_q[c] - rd_ptr_q[c];
      full        = &pend_valid_q[c];
      ring_ok[c]  = !full || (count == '0);
      gen_ok[c]   = 1'b1;
      order_ok[c] = 1'b1;
      for (int k = 0; k < PENDING; k++) begin
        logic [PtrW-1:0] offset;
        offset = PtrW'(k) - rd_ptr_q[c];
        ring_ok[c] &= full || (pend_valid_q[c][k] == (offset < count));
        if (pend_valid_q[c][k]) begin
          gen_ok[c] &= pend_gen_q[c][k] == ctx_gen_q[c];
          // Cast the next slot to the unsigned type. A size cast keeps the sign
          // of k + 1, so the upper half of the slots would read a negative index.
          if (32'(offset) + 1 < (full ? PENDING : 32'(count))) begin
            order_ok[c] &= seq_after(pend_target_q[c][ptr_t'(k+1)], pend_target_q[c][k]);
          end
        end
      end
    end
    margin_ok = !(update_take && check.valid && (check.ctx == upd.ctx) &&
                  (check.gen == upd.gen) && !seq_after(upd.target, check.seq));
  end

  // PROPERTIES
  `PF_ASSERT(store_ring_a, &ring_ok)
  `PF_ASSERT(store_ring_gen_a, &gen_ok)
  `PF_ASSERT(store_ring_order_a, &order_ok)
  `PF_ASSERT(store_push_margin_a, margin_ok)
  `PF_ASSERT(store_update_room_a, !list_full)
  `PF_ASSERT(store_update_early_a, !update_late)
  `PF_ASSERT(store_update_order_a, !update_order)
  `PF_ASSERT(store_update_target_a, update_current |-> update_target_ok)
  `PF_ASSERT(store_desc_delay_a, desc_o.valid == expect_valid_q[LAT_STORE-1])
  `PF_ASSERT(store_desc_a, desc_o.valid |-> (desc_body == $past(issue_body, LAT_STORE)))
  `PF_ASSERT(store_taps_a, desc_o.valid |-> (taps_o == expect_taps))
  `PF_ASSERT(store_frame_a, desc_o.valid |-> (desc_o.frame == expect_frame_q[LAT_STORE-1]))
  `PF_ASSERT(store_frame_pos_a,
             desc_o.valid |-> (desc_o.frame_pos == expect_position_q[LAT_STORE-1]))
  `PF_ASSERT(store_freq_a, desc_o.valid |-> (desc_o.freq == expect_freq_q[LAT_STORE-1]))

endmodule
