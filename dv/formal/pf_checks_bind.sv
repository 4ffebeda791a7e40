// Binds the unit properties into the scheduler, the context store and the egress.

bind pf_sched pf_sched_checks u_sched_checks (.*);
bind pf_ctx_store pf_ctx_store_checks u_store_checks (.*);

// The egress properties follow each block from its issue, so they sit in the
// engine and see the scheduler's issue and soft reset acknowledgments.
bind pf_engine pf_egress_checks u_egress_checks (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .issue_i        (issue),
    .reset_ack_i    (reset_ack),
    .slot_i         (slot),
    .desc_i         (u_egress.desc_i),
    .llr_i          (u_egress.llr_i),
    .count_i        (u_egress.count_i),
    .lock_i         (u_egress.lock_i),
    .owner_valid_i  (u_egress.owner_valid_i),
    .owner_ctx_i    (u_egress.owner_ctx_i),
    .m_axis_tvalid_o(u_egress.m_axis_tvalid_o),
    .m_axis_tready_i(u_egress.m_axis_tready_i),
    .m_axis_tdata_o (u_egress.m_axis_tdata_o),
    .m_axis_tdest_o (u_egress.m_axis_tdest_o),
    .m_axis_tuser_o (u_egress.m_axis_tuser_o),
    .queue_empty_o  (u_egress.queue_empty_o),
    .overflow_o     (u_egress.overflow_o),
    .reset_drop_o   (u_egress.reset_drop_o),
    .transfer_o     (u_egress.transfer_o),
    .full_drop      (u_egress.full_drop),
    .stale_drop     (u_egress.stale_drop),
    .sent           (u_egress.sent),
    .rd_ptr_q       (u_egress.rd_ptr_q),
    .wr_ptr_q       (u_egress.wr_ptr_q),
    .occ_q          (u_egress.occ_q),
    .tuser_q        (u_egress.tuser_q),
    .flushed_q      (u_egress.flushed_q),
    .head_valid_q   (u_egress.head_valid_q),
    .from_ram       (u_egress.from_ram),
    .ready_q        (u_egress.ready_q)
);
