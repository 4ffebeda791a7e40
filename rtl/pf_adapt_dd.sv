// Forms the decision-directed errors of the adapted symbols, rotated back to the FFE output phase.

`include "pf_assert.svh"

module pf_adapt_dd
  import pf_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   valid_i,
    input  pf_dd_feed_t                            feed_i,
    output cplx_t       [POLS-1:0][ADAPT_SYMS-1:0] err_o     // LATENCY cycles after feed_i
);

  localparam int unsigned ROTATED_AT = 1 + ROTATE_LAT;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned EPS_W = DEC_W + 1;

  // ERRORS
  logic signed [POLS-1:0][ADAPT_SYMS-1:0][EPS_W-1:0] eps_re_q;
  logic signed [POLS-1:0][ADAPT_SYMS-1:0][EPS_W-1:0] eps_im_q;
  logic [POLS-1:0][ADAPT_SYMS-1:0][LUT_W-1:0] theta_index_q;
  cplx_t [POLS-1:0][ADAPT_SYMS-1:0] err_rotated;
  cplx_t [LATENCY:ROTATED_AT+1][POLS-1:0][ADAPT_SYMS-1:0] err_dd_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < POLS; p++) begin
      for (int s = 0; s < ADAPT_SYMS; s++) begin
        eps_re_q[p][s] <= EPS_W'(feed_i.dec[p][s].re) - EPS_W'(feed_i.sym[p][s].re);
        eps_im_q[p][s] <= EPS_W'(feed_i.dec[p][s].im) - EPS_W'(feed_i.sym[p][s].im);
        theta_index_q[p][s] <= feed_i.theta[p][s][PHASE_W-1-:LUT_W];
      end
    end
  end

  // ROTATORS
  for (genvar p = 0; p < POLS; p++) begin : g_pol
    for (genvar s = 0; s < ADAPT_SYMS; s++) begin : g_lane
      pf_rotate #(
          .IN_W   (EPS_W),
          .OUT_W  (ERR_W),
          .FORWARD(1'b1)
      ) u_rotate (
          .clk_i  (clk_i),
          .re_i   (eps_re_q[p][s]),
          .im_i   (eps_im_q[p][s]),
          .index_i(theta_index_q[p][s]),
          .re_o   (err_rotated[p][s].re),
          .im_o   (err_rotated[p][s].im)
      );
    end
  end

  always_ff @(posedge clk_i) begin
    err_dd_q[ROTATED_AT+1] <= err_rotated;
    for (int st = ROTATED_AT + 2; st <= LATENCY; st++) begin
      err_dd_q[st] <= err_dd_q[st-1];
    end
  end

  assign err_o = err_dd_q[LATENCY];

  // CHECKS
  `PF_STATIC_ASSERT(RotateAligned, LATENCY > ROTATED_AT, "rotator latency changed")

  `PF_ASSERT_KNOWN_IF(FeedKnown, feed_i, valid_i)

endmodule
