// Window sums of two sub-blocks, with the last sub-block of each block kept per context.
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
    output logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_SUM_W-1:0] window_o
);

  `include "pf_assert.svh"

  localparam int unsigned ERR_MAX = BPS_DIST_CAP * BPS_DIST_CAP;

  `PF_STATIC_ASSERT(WindowWidth, 2 ** BPS_SUM_W > 2 * SUB_LEN * 2 * ERR_MAX, "window overflows")

  typedef logic [SUM_W-1:0] sub_sum_t;

  sub_sum_t [POLS-1:0][SUBS-1:0][PHASES-1:0] sums;

  assign sums = sums_i;

  // TAILS
  // The last sub-block sums of each block are kept for the first window of the next.
  sub_sum_t [CONTEXTS-1:0][POLS-1:0][PHASES-1:0] tail_q;
  sub_sum_t [POLS-1:0][PHASES-1:0] tail;
  logic [CTX_W-1:0] window_ctx;
  logic window_valid;

  assign window_valid = valid_i;
  assign window_ctx = ctx_i;
  assign tail = restart_i ? '0 : tail_q[window_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        tail_q[c] <= '0;
      end
    end else if (window_valid) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        tail_q[window_ctx][p] <= sums[p][SUBS-1];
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

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_i)
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

endmodule
