// Accumulates the gradient of every filter tap per context across an update period.

`include "pf_assert.svh"

module pf_adapt_bank
  import pf_pkg::*;
#(
    // Derived; do not override.
    parameter int unsigned CONTRIB_W = CMA_ERR_W + SAMPLE_W + $clog2(2 * ADAPT_SYMS)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // block whose contribution arrives
    input  logic                                                read_valid_i,
    input  logic [CTX_W-1:0]                                    read_ctx_i,
    input  logic                                                read_restart_i,
    input  logic [ POLS-1:0][POLS-1:0][TAPS-1:0][CONTRIB_W-1:0] contrib_re_i,
    input  logic [ POLS-1:0][POLS-1:0][TAPS-1:0][CONTRIB_W-1:0] contrib_im_i,
    // block one cycle ahead, being added
    input  logic                                                add_valid_i,
    input  logic [CTX_W-1:0]                                    add_ctx_i,
    input  logic                                                add_end_i,       // ends a period
    // gradient including the block, two cycles after its contribution
    output logic [ POLS-1:0][POLS-1:0][TAPS-1:0][   GRAD_W-1:0] sum_re_o,
    output logic [ POLS-1:0][POLS-1:0][TAPS-1:0][   GRAD_W-1:0] sum_im_o
);

  localparam int unsigned TOTAL_W = GRAD_W + 1;

  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef grad_t [POLS-1:0][POLS-1:0][TAPS-1:0] grad_part_t;  // [output][input][tap]
  typedef contrib_t [POLS-1:0][POLS-1:0][TAPS-1:0] contrib_part_t;

  // BLOCK CONTRIBUTION
  contrib_part_t contrib_re_q;
  contrib_part_t contrib_im_q;

  always_ff @(posedge clk_i) begin
    contrib_re_q <= contrib_re_i;
    contrib_im_q <= contrib_im_i;
  end

  // ACCUMULATE
  // The bank is flops, written in the cycle of the contribution and read one
  // cycle ahead of it. The block one cycle ahead is still being added when the
  // read happens, so its sum is forwarded when it belongs to the same context
  // and did not end a period. That sum closes the loop in one stage. Zero
  // replaces the read for the restart block and after a period end. The bank
  // needs no reset since the restart block of every context substitutes zero.
  grad_part_t [CONTEXTS-1:0] acc_re_q;
  grad_part_t [CONTEXTS-1:0] acc_im_q;
  grad_part_t base_re_q;
  grad_part_t base_im_q;
  logic ahead_same;
  logic [POLS-1:0][POLS-1:0] forward_q;  // one copy per filter, for the fanout
  logic [CONTEXTS-1:0] acc_write_q;
  total_t [POLS-1:0][POLS-1:0][TAPS-1:0] total_re;
  total_t [POLS-1:0][POLS-1:0][TAPS-1:0] total_im;
  logic acc_overflow;
  grad_part_t sum_re_q;
  grad_part_t sum_im_q;

  assign ahead_same = add_valid_i && (add_ctx_i == read_ctx_i);

  always_ff @(posedge clk_i) begin
    base_re_q <= acc_re_q[read_ctx_i];
    base_im_q <= acc_im_q[read_ctx_i];
    if (read_restart_i || (ahead_same && add_end_i)) begin
      base_re_q <= '0;
      base_im_q <= '0;
    end
    forward_q <= {(POLS * POLS) {ahead_same && !add_end_i && !read_restart_i}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_write_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        acc_write_q[c] <= read_valid_i && (read_ctx_i == CTX_W'(c));
      end
    end
  end

  always_comb begin
    acc_overflow = 1'b0;
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          total_t base_re;
          total_t base_im;
          base_re = TOTAL_W'(forward_q[o][i] ? sum_re_q[o][i][t] : base_re_q[o][i][t]);
          base_im = TOTAL_W'(forward_q[o][i] ? sum_im_q[o][i][t] : base_im_q[o][i][t]);
          total_re[o][i][t] = base_re + TOTAL_W'(contrib_re_q[o][i][t]);
          total_im[o][i][t] = base_im + TOTAL_W'(contrib_im_q[o][i][t]);
          acc_overflow |= total_re[o][i][t][TOTAL_W-1] != total_re[o][i][t][GRAD_W-1];
          acc_overflow |= total_im[o][i][t][TOTAL_W-1] != total_im[o][i][t][GRAD_W-1];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (acc_write_q[c]) begin
        for (int o = 0; o < POLS; o++) begin
          for (int i = 0; i < POLS; i++) begin
            for (int t = 0; t < TAPS; t++) begin
              acc_re_q[c][o][i][t] <= add_end_i ? '0 : GRAD_W'(total_re[o][i][t]);
              acc_im_q[c][o][i][t] <= add_end_i ? '0 : GRAD_W'(total_im[o][i][t]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          sum_re_q[o][i][t] <= GRAD_W'(total_re[o][i][t]);
          sum_im_q[o][i][t] <= GRAD_W'(total_im[o][i][t]);
        end
      end
    end
  end

  assign sum_re_o = sum_re_q;
  assign sum_im_o = sum_im_q;

  // CHECKS
  `PF_STATIC_ASSERT(ContribFits, CONTRIB_W < TOTAL_W, "contribution wider than the gradient")
  `PF_STATIC_ASSERT(PeriodFits, GRAD_W >= CONTRIB_W + UPD_LOG2_MAX,
                    "the longest period can overflow the gradient")

  `PF_ASSERT(OneBankWrite, $onehot0(acc_write_q))
  `PF_ASSERT(ForwardCopies, forward_q == '0 || forward_q == '1)
  `PF_ASSERT_NEVER(AccumulatorOverflow, add_valid_i && acc_overflow)

endmodule
