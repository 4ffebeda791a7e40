// Phase of each adapted symbol, the lane phase plus the phase search's estimate.
module pf_bps_theta
  import pf_pkg::*;
#(
    parameter int unsigned PHI_LAG   = 11,  // from phi_i to index_i
    parameter int unsigned THETA_LAG = 3    // from the sum register to theta_o
) (
    input logic clk_i,
    input lane_phase_t phi_i,
    input logic [POLS-1:0][SUBS-1:0][LUT_W-1:0] index_i,
    output phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_o  // PHI_LAG + 1 + THETA_LAG after phi_i
);

  `include "pf_assert.svh"

  localparam int unsigned THETA_SHIFT = PHASE_W - LUT_W;

  `PF_STATIC_ASSERT(PhiLag, PHI_LAG >= 1, "the lane phase line needs a stage")
  `PF_STATIC_ASSERT(ThetaLag, THETA_LAG >= 1, "the phase line needs a stage")

  // LANE PHASE LINE
  phase_t [ADAPT_SYMS-1:0] phi_line_q[PHI_LAG];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < ADAPT_SYMS; s++) begin
      phi_line_q[0][s] <= phi_i[s*ADAPT_STRIDE];
    end
    for (int unsigned t = 1; t < PHI_LAG; t++) begin
      phi_line_q[t] <= phi_line_q[t-1];
    end
  end

  // SUM
  phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned s = 0; s < ADAPT_SYMS; s++) begin
        theta_q[p][s] <= phi_line_q[PHI_LAG-1][s]
            + {index_i[p][s*ADAPT_STRIDE/SUB_LEN], THETA_SHIFT'(0)};
      end
    end
  end

  // PHASE LINE
  phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_line_q[THETA_LAG];

  always_ff @(posedge clk_i) begin
    theta_line_q[0] <= theta_q;
    for (int unsigned t = 1; t < THETA_LAG; t++) begin
      theta_line_q[t] <= theta_line_q[t-1];
    end
  end

  assign theta_o = theta_line_q[THETA_LAG-1];

endmodule
