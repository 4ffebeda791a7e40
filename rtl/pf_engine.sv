// Shared equalizer and carrier-recovery engine, top level.
module pf_engine
  import pf_pkg::*;
#(
    parameter int unsigned P = pf_pkg::P,
    parameter int unsigned CONTEXTS = pf_pkg::CONTEXTS,
    parameter int unsigned TAPS = pf_pkg::TAPS,
    parameter int unsigned PHASES = pf_pkg::PHASES
) (
    input logic clk_i,
    input logic rst_ni,

    // INGRESS
    input  logic                 s_axis_tvalid_i,
    output logic                 s_axis_tready_o,
    input  logic [IN_DATA_W-1:0] s_axis_tdata_i,
    input  logic [    CTX_W-1:0] s_axis_tdest_i,

    // EGRESS
    output logic                  m_axis_tvalid_o,
    input  logic [  CONTEXTS-1:0] m_axis_tready_i,
    output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
    output logic [     CTX_W-1:0] m_axis_tdest_o,
    output logic [   TUSER_W-1:0] m_axis_tuser_o,

    // APB
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  `include "pf_assert.svh"

  `PF_STATIC_ASSERT(SymbolsMatch, P == pf_pkg::P, "P differs from the package build")
  `PF_STATIC_ASSERT(ContextsMatch, CONTEXTS == pf_pkg::CONTEXTS,
                    "CONTEXTS differs from the package build")
  `PF_STATIC_ASSERT(TapsMatch, TAPS == pf_pkg::TAPS, "TAPS differs from the package build")
  `PF_STATIC_ASSERT(PhasesMatch, PHASES == pf_pkg::PHASES, "PHASES differs from the package build")

  logic rst_n;

  pf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // CONFIGURATION AND STATUS
  pf_ctx_req_t [CONTEXTS-1:0] req;
  logic [CONTEXTS-1:0] commit_ack;
  logic [CONTEXTS-1:0] reset_ack;
  pf_cfg_t [CONTEXTS-1:0] active_cfg;
  pf_ctx_live_t [CONTEXTS-1:0] live;
  pf_ctx_event_t [CONTEXTS-1:0] events;
  logic [CONTEXTS-1:0][EPOCH_W-1:0] epoch;
  logic [CONTEXTS-1:0][GEN_W-1:0] gen;
  logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen;
  logic [CONTEXTS-1:0] soft_reset;
  logic [CONTEXTS-1:0] commit_pending;
  logic [CONTEXTS-1:0] reset_pending;
  logic [CONTEXTS-1:0] draining;
  logic [CONTEXTS-1:0] locked;
  logic [CONTEXTS-1:0] swapped;
  logic [CONTEXTS-1:0] dd_mode;
  logic [SLOT_W-1:0] slot;
  logic [23:0] round;
  logic [GROUPS-1:0][3:0] group_owner;
  logic [GROUPS-1:0] group_held;
  logic [GROUPS-1:0] group_draining;
  logic bad_tdest;

  // EVENT SOURCES
  logic [CONTEXTS-1:0][2:0] ingress_drop_count;
  logic [CONTEXTS-1:0] underrun;
  logic [CONTEXTS-1:0] commit_reject;
  logic [CONTEXTS-1:0] egress_overflow;
  logic [CONTEXTS-1:0][1:0] reset_drop;
  logic [CONTEXTS-1:0] transfer;
  logic [CONTEXTS-1:0] lock_acquired;
  logic [CONTEXTS-1:0] lock_lost;
  logic [CONTEXTS-1:0] slip;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      events[ctx].ingress_drop = ingress_drop_count[ctx];
      events[ctx].underrun = underrun[ctx];
      events[ctx].egress_overflow = egress_overflow[ctx];
      events[ctx].commit_reject = commit_reject[ctx];
      events[ctx].lock_acquired = lock_acquired[ctx];
      events[ctx].lock_lost = lock_lost[ctx];
      events[ctx].slip = slip[ctx];
      events[ctx].reset_drop = reset_drop[ctx];
      events[ctx].transfer = transfer[ctx];

      live[ctx].commit_pending = commit_pending[ctx];
      live[ctx].reset_pending = reset_pending[ctx];
      live[ctx].draining = draining[ctx];
      live[ctx].locked = locked[ctx];
      live[ctx].swapped = swapped[ctx];
      live[ctx].dd_mode = dd_mode[ctx];
      live[ctx].epoch = epoch[ctx];
      live[ctx].gen = gen[ctx];
    end
  end

  pf_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .req_o           (req),
      .commit_ack_i    (commit_ack),
      .reset_ack_i     (reset_ack),
      .active_cfg_i    (active_cfg),
      .live_i          (live),
      .event_i         (events),
      .bad_tdest_i     (bad_tdest),
      .slot_i          (slot),
      .round_i         (round),
      .group_owner_i   (group_owner),
      .group_held_i    (group_held),
      .group_draining_i(group_draining)
  );

  // INGRESS AND ISSUE
  logic [CONTEXTS-1:0] accept;
  logic [CONTEXTS-1:0] flush;
  logic [CONTEXTS-1:0][2:0] level;
  logic [CONTEXTS-1:0][SEQ_W-1:0] head_seq;
  logic pop;
  logic [CTX_W-1:0] pop_ctx;
  in_block_t pop_data;
  pf_desc_t issue;
  logic owner_valid;
  logic [CTX_W-1:0] owner_ctx;
  logic [CONTEXTS-1:0] queue_empty;

  pf_ingress u_ingress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .accept_i       (accept),
      .flush_i        (flush),
      .level_o        (level),
      .head_seq_o     (head_seq),
      .pop_i          (pop),
      .pop_ctx_i      (pop_ctx),
      .pop_data_o     (pop_data),
      .drop_count_o   (ingress_drop_count),
      .bad_tdest_o    (bad_tdest)
  );

  pf_sched u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .req_i           (req),
      .commit_ack_o    (commit_ack),
      .reset_ack_o     (reset_ack),
      .level_i         (level),
      .head_seq_i      (head_seq),
      .accept_o        (accept),
      .flush_o         (flush),
      .pop_o           (pop),
      .pop_ctx_o       (pop_ctx),
      .issue_o         (issue),
      .owner_valid_o   (owner_valid),
      .owner_ctx_o     (owner_ctx),
      .queue_empty_i   (queue_empty),
      .active_cfg_o    (active_cfg),
      .epoch_o         (epoch),
      .gen_o           (gen),
      .keep_gen_o      (keep_gen),
      .soft_reset_o    (soft_reset),
      .commit_pending_o(commit_pending),
      .reset_pending_o (reset_pending),
      .draining_o      (draining),
      .slot_o          (slot),
      .round_o         (round),
      .group_owner_o   (group_owner),
      .group_held_o    (group_held),
      .group_draining_o(group_draining),
      .underrun_o      (underrun),
      .commit_reject_o (commit_reject)
  );

  // EQUALIZER
  pf_update_t update;
  pf_desc_t ffe_desc;
  ext_block_t ffe_ext;
  taps_t ffe_taps;
  pf_desc_t foe_desc;
  sym_block_t ffe_out;

  pf_ctx_store u_ctx_store (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .issue_i (issue),
      .block_i (pop_data),
      .update_i(update),
      .desc_o  (ffe_desc),
      .ext_o   (ffe_ext),
      .taps_o  (ffe_taps)
  );

  pf_ffe u_ffe (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .desc_i(ffe_desc),
      .ext_i (ffe_ext),
      .taps_i(ffe_taps),
      .desc_o(foe_desc),
      .y_o   (ffe_out)
  );

  // CARRIER RECOVERY
  pf_desc_t bps_desc;
  sym_block_t foe_out;
  logic estimate_valid;
  logic [CTX_W-1:0] estimate_ctx;
  phase_t estimate;
  lane_phase_t foe_phase;
  pf_desc_t pilot_desc;
  sym_block_t bps_out;
  pf_dd_feed_t feed;
  logic frame_valid;
  logic [CTX_W-1:0] frame_ctx;
  pf_frame_t frame;

  pf_foe u_foe (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .desc_i(foe_desc),
      .y_i   (ffe_out),
      .desc_o(bps_desc),
      .z_o   (foe_out),
      .phi_o (foe_phase)
  );

  pf_foe_est u_foe_est (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .desc_i (foe_desc),
      .y_i    (ffe_out),
      .valid_o(estimate_valid),
      .ctx_o  (estimate_ctx),
      .freq_o (estimate)
  );

  pf_bps u_bps (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .desc_i(bps_desc),
      .z_i   (foe_out),
      .phi_i (foe_phase),
      .desc_o(pilot_desc),
      .s_o   (bps_out),
      .feed_o(feed)
  );

  pf_adapt u_adapt (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .ffe_desc_i (ffe_desc),
      .ffe_ext_i  (ffe_ext),
      .y_desc_i   (foe_desc),
      .y_i        (ffe_out),
      .feed_desc_i(pilot_desc),
      .feed_i     (feed),
      .frame_i    (frame),
      .freq_i     (estimate),
      .update_o   (update),
      .dd_mode_o  (dd_mode)
  );

  // PILOTS AND DEMAPPING
  pf_desc_t demap_desc;
  sym_block_t streams;
  logic [P-1:0] pilot_mask;
  logic pilot_lock;
  pf_desc_t egress_desc;
  logic [OUT_DATA_W-1:0] llr;
  logic [LLR_COUNT_W-1:0] llr_count;
  logic egress_lock;

  pf_pilot u_pilot (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .desc_i         (pilot_desc),
      .s_i            (bps_out),
      .desc_o         (demap_desc),
      .w_o            (streams),
      .pilot_mask_o   (pilot_mask),
      .lock_o         (pilot_lock),
      .frame_valid_o  (frame_valid),
      .frame_ctx_o    (frame_ctx),
      .frame_o        (frame),
      .locked_o       (locked),
      .swapped_o      (swapped),
      .lock_acquired_o(lock_acquired),
      .lock_lost_o    (lock_lost),
      .slip_o         (slip)
  );

  pf_demap u_demap (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .desc_i      (demap_desc),
      .w_i         (streams),
      .pilot_mask_i(pilot_mask),
      .lock_i      (pilot_lock),
      .desc_o      (egress_desc),
      .llr_o       (llr),
      .count_o     (llr_count),
      .lock_o      (egress_lock)
  );

  pf_egress u_egress (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .desc_i         (egress_desc),
      .llr_i          (llr),
      .count_i        (llr_count),
      .lock_i         (egress_lock),
      .owner_valid_i  (owner_valid),
      .owner_ctx_i    (owner_ctx),
      .keep_gen_i     (keep_gen),
      .soft_reset_i   (soft_reset),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tdest_o (m_axis_tdest_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .queue_empty_o  (queue_empty),
      .overflow_o     (egress_overflow),
      .reset_drop_o   (reset_drop),
      .transfer_o     (transfer)
  );

  // ASSERTIONS
  // The pilot unit's state after each block reaches the adaptation at a fixed cycle. The valid
  // bits travel in a line of their own that the engine's reset clears, because a reset shorter
  // than the pilot unit's latency would leave $past with blocks from before it.
  logic [LAT_PILOT-1:0] pilot_valid_line_q;  // checks only

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pilot_valid_line_q <= '0;
    end else begin
      pilot_valid_line_q <= {pilot_valid_line_q[LAT_PILOT-2:0], pilot_desc.valid};
    end
  end

  `PF_ASSERT_AT(
      FrameAligned,
      frame_valid == pilot_valid_line_q[LAT_PILOT-1] && (!frame_valid || frame_ctx == $past
      (pilot_desc.ctx, LAT_PILOT)), clk_i, !rst_n)
  `PF_ASSERT_AT(EstimateAligned,
                estimate_valid == frame_valid && (!frame_valid || estimate_ctx == frame_ctx),
                clk_i, !rst_n)
  `PF_ASSERT_KNOWN(EgressValidKnown, m_axis_tvalid_o)
  `PF_ASSERT_KNOWN(IrqKnown, irq_o)

endmodule
