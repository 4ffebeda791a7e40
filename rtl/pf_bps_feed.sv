// Output registers of the derotated symbols and of the adaptation feed with its decisions.
module pf_bps_feed
  import pf_pkg::*;
(
    input logic clk_i,
    input sym_block_t s_i,
    input pf_format_e format_i,
    input logic [LEVEL_W-1:0] level_i,
    input phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_i,
    output sym_block_t s_o,
    output pf_dd_feed_t feed_o
);

  `include "pf_assert.svh"

  `PF_STATIC_ASSERT(Stride, ADAPT_STRIDE * ADAPT_SYMS == P, "adapted symbols must tile the block")

  // DECISIONS
  pf_dd_feed_t feed_q;

  for (genvar p = 0; p < POLS; p++) begin : g_feed_pol
    for (genvar a = 0; a < ADAPT_SYMS; a++) begin : g_feed_lane
      cdec_t decision;

      pf_bps_decide u_decide (
          .value_i   (s_i[p][a*ADAPT_STRIDE]),
          .format_i  (format_i),
          .level_i   (level_i),
          .decision_o(decision)
      );

      always_ff @(posedge clk_i) begin
        feed_q.sym[p][a]   <= s_i[p][a*ADAPT_STRIDE];
        feed_q.dec[p][a]   <= decision;
        feed_q.theta[p][a] <= theta_i[p][a];
      end
    end
  end

  assign feed_o = feed_q;

  // SYMBOLS
  sym_block_t s_q;

  always_ff @(posedge clk_i) begin
    s_q <= s_i;
  end

  assign s_o = s_q;

endmodule
