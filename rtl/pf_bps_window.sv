// Window sums and pair flags of two sub-blocks, with the last sub-block kept per context.
module pf_bps_window
  import pf_pkg::*;
#(
    parameter int unsigned SUM_W = 14
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [CTX_W-1:0] ctx_i,
    input logic restart_i,
    input logic [POLS-1:0][SUBS-1:0][PHASES-1:0][SUM_W-1:0] sums_i,
    input bps_pairs_t [POLS-1:0][SUBS-1:0][PHASES-1:0] pairs_i,
    input logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_INNER_W-1:0] inner_i,
    output logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_SUM_W-1:0] window_o,
    output bps_pairs_t [POLS-1:0][SUBS-1:0][PHASES-1:0] window_pairs_o
);

  `include "pf_assert.svh"

  localparam int unsigned ERR_MAX = BPS_DIST_CAP * BPS_DIST_CAP;
  // A tail count above BPS_TWIN_INNER clears the next window's flags whatever that window's own
  // count, so the tail keeps its count saturated there, in fewer bits.
  localparam int unsigned TAIL_INNER_W = $clog2(BPS_TWIN_INNER + 2);

  `PF_STATIC_ASSERT(WindowWidth, 2 ** BPS_SUM_W > 2 * SUB_LEN * 2 * ERR_MAX, "window overflows")

  typedef logic [SUM_W-1:0] sub_sum_t;

  sub_sum_t [POLS-1:0][SUBS-1:0][PHASES-1:0] sums;

  assign sums = sums_i;

  // TAILS
  // The last sub-block sums, pair flags and inner counts of each block are kept for the first
  // window of the next.
  sub_sum_t [CONTEXTS-1:0][POLS-1:0][PHASES-1:0] tail_q;
  sub_sum_t [POLS-1:0][PHASES-1:0] tail;
  bps_pairs_t [CONTEXTS-1:0][POLS-1:0][PHASES-1:0] tail_pairs_q;
  bps_pairs_t [POLS-1:0][PHASES-1:0] tail_pairs;
  logic [CONTEXTS-1:0][POLS-1:0][PHASES-1:0][TAIL_INNER_W-1:0] tail_inner_q;
  logic [POLS-1:0][PHASES-1:0][TAIL_INNER_W-1:0] tail_inner;
  logic [CTX_W-1:0] window_ctx;
  logic window_valid;

  assign window_valid = valid_i;
  assign window_ctx = ctx_i;
  assign tail = restart_i ? '0 : tail_q[window_ctx];
  assign tail_pairs = restart_i ? '0 : tail_pairs_q[window_ctx];
  assign tail_inner = restart_i ? '0 : tail_inner_q[window_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        tail_q[c] <= '0;
        tail_pairs_q[c] <= '0;
        tail_inner_q[c] <= '0;
      end
    end else if (window_valid) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        tail_q[window_ctx][p] <= sums[p][SUBS-1];
        tail_pairs_q[window_ctx][p] <= pairs_i[p][SUBS-1];
        for (int unsigned b = 0; b < PHASES; b++) begin
          tail_inner_q[window_ctx][p][b] <= pf_saturate(inner_i[p][SUBS-1][b]);
        end
      end
    end
  end

  // WINDOWS
  logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_SUM_W-1:0] window_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        window_q[p][0][b] <= BPS_SUM_W'(tail[p][b]) + BPS_SUM_W'(sums[p][0][b]);
        for (int unsigned j = 1; j < SUBS; j++) begin
          window_q[p][j][b] <= BPS_SUM_W'(sums[p][j-1][b]) + BPS_SUM_W'(sums[p][j][b]);
        end
      end
    end
  end

  assign window_o = window_q;

  // WINDOW PAIRS
  // A window with more than BPS_TWIN_INNER inner decisions at a test phase gets no pair flags
  // there, so the twin rule leaves it alone.
  bps_pairs_t [POLS-1:0][SUBS-1:0][PHASES-1:0] window_pairs_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        window_pairs_q[p][0][b] <= pf_window_pairs(
            tail_pairs[p][b], pairs_i[p][0][b], BPS_INNER_W'(tail_inner[p][b]), inner_i[p][0][b]
        );
        for (int unsigned j = 1; j < SUBS; j++) begin
          window_pairs_q[p][j][b] <= pf_window_pairs(pairs_i[p][j-1][b], pairs_i[p][j][b],
                                                     inner_i[p][j-1][b], inner_i[p][j][b]);
        end
      end
    end
  end

  function automatic logic [TAIL_INNER_W-1:0] pf_saturate(input logic [BPS_INNER_W-1:0] inner);
    return (inner > BPS_INNER_W'(BPS_TWIN_INNER)) ? TAIL_INNER_W'(BPS_TWIN_INNER + 1)
                                                  : TAIL_INNER_W'(inner);
  endfunction

  function automatic bps_pairs_t pf_window_pairs(input bps_pairs_t earlier, input bps_pairs_t later,
                                                 input logic [BPS_INNER_W-1:0] earlier_inner,
                                                 input logic [BPS_INNER_W-1:0] later_inner);
    logic [BPS_INNER_W:0] inner;
    inner = (BPS_INNER_W + 1)'(earlier_inner) + (BPS_INNER_W + 1)'(later_inner);
    return (inner > (BPS_INNER_W + 1)'(BPS_TWIN_INNER)) ? '0 : (earlier | later);
  endfunction

  assign window_pairs_o = window_pairs_q;

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_i)
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

endmodule
