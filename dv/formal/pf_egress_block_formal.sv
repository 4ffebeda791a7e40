// Formal harness of the egress queues: a context ready in its own cycles and the cycles before never overflows.

module pf_egress_block_formal
  import pf_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           desc_valid_i,
    input logic [   CTX_W-1:0]            desc_ctx_i,
    input logic [   GEN_W-1:0]            desc_gen_i,
    input logic                           owner_valid_i,
    input logic [   CTX_W-1:0]            owner_ctx_i,
    input logic [CONTEXTS-1:0][GEN_W-1:0] keep_gen_i,
    input logic [CONTEXTS-1:0]            soft_reset_i,
    input logic [CONTEXTS-1:0]            m_axis_tready_i,
    input logic [   CTX_W-1:0]            victim_i
);

  // STIMULUS
  // Only the context and generation of a block matter here, so its data,
  // sequence number and TUSER fields are zero.
  pf_desc_t desc;

  always_comb begin
    desc       = '0;
    desc.valid = desc_valid_i;
    desc.ctx   = desc_ctx_i;
    desc.gen   = desc_gen_i;
    desc.cfg   = CFG_RESET;
  end

  // DUT
  logic                       tvalid;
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
      .llr_i          ('0),
      .count_i        ('0),
      .lock_i         (1'b0),
      .owner_valid_i  (owner_valid_i),
      .owner_ctx_i    (owner_ctx_i),
      .keep_gen_i     (keep_gen_i),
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

  // Events of this cycle, ahead of their output register
  logic [CONTEXTS-1:0] overflow;
  logic [CONTEXTS-1:0] transfer;

  assign overflow = u_dut.full_drop;
  assign transfer = u_dut.sent;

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

  // CONTEXT UNDER TEST
  // A free input held constant picks the context. The owner of each egress cycle is
  // read from the unit's own delay line, which is the owner input delayed by
  // EGRESS_OWN_DELAY, so that the proof needs no copy of it. A block that
  // arrives now was issued in the slot that owns the next egress cycle.
  logic [CTX_W-1:0] victim_q;
  logic             owns_now;
  logic             owns_next;

  always_ff @(posedge clk_i) begin
    victim_q <= victim_i;
  end

  always_comb begin
    if (!init_q) begin
      assume (victim_i == victim_q);
    end
  end

  assign owns_now  = u_dut.own_valid_q[EGRESS_OWN_DELAY-1] &&
      (u_dut.own_ctx_q[EGRESS_OWN_DELAY-1] == victim_q);
  assign owns_next = u_dut.own_valid_q[EGRESS_OWN_DELAY-2] &&
      (u_dut.own_ctx_q[EGRESS_OWN_DELAY-2] == victim_q);

  always_comb begin
    if (!init_q && rst_ni) begin
      // Its ready bit is high in every cycle it owns and in the cycle before
      assume (!(owns_now || owns_next) || m_axis_tready_i[victim_q]);
      // Its blocks follow the calendar, one per owned issue slot at most
      assume (!(desc_valid_i && (desc_ctx_i == victim_q)) || owns_next);
      assume (32'(victim_q) < CONTEXTS);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      no_overflow: assert (!overflow[victim_q]);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk_i) begin
    if (rst_ni && !init_q) begin
      cover_busy: cover (transfer[victim_q] && desc_valid_i && (desc_ctx_i == victim_q) &&
                         (queue_empty != '1) && !m_axis_tready_i[CTX_W'(victim_q + 1'b1)]);
      cover_other_full: cover (overflow[CTX_W'(victim_q+1'b1)] && transfer[victim_q]);
    end
  end

  logic unused;
  assign unused = ^{tvalid, tdata, tdest, tuser, overflow_q, reset_drop_q, transfer_q};

endmodule
