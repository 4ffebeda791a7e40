// Steps between best test phases, per-context unwrap and the rotator's phase index.
module pf_bps_unwrap
  import pf_pkg::*;
#(
    // Derived; do not override.
    parameter int unsigned TEST_W = $clog2(PHASES)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [POLS-1:0][SUBS-1:0][TEST_W-1:0] best_i,
    input logic valid_i,  // one cycle after best_i
    input logic [CTX_W-1:0] ctx_i,
    input logic restart_i,
    input pf_format_e format_i,
    output logic [POLS-1:0][SUBS-1:0][LUT_W-1:0] index_o  // two cycles after best_i
);

  `include "pf_assert.svh"

  localparam int unsigned MU_SHIFT = LUT_W - UNWRAP_W;  // 256/PHASES table units per test phase

  `PF_STATIC_ASSERT(UnwrapWidth, 2 ** UNWRAP_W == 4 * PHASES, "unwrap width")
  `PF_STATIC_ASSERT(TestWidth, 2 ** TEST_W == PHASES, "PHASES must be a power of two")

  typedef logic [UNWRAP_W-1:0] unwrap_t;

  logic [POLS-1:0][SUBS-1:0][TEST_W-1:0] best;

  assign best = best_i;

  // STEPS
  // Unwrap runs on u - PHASES/2, which starts at zero and gives the table index by a shift.
  // Steps between sub-blocks of a block need no state, since u of sub-block j-1 is bh_(j-1)
  // modulo PHASES, so only the first sub-block's step is left for the loop.
  logic [POLS-1:0][TEST_W-1:0] first_q;
  unwrap_t [POLS-1:0][SUBS-1:0] climb_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t climb;
      first_q[p] <= best[p][0] - TEST_W'(PHASES / 2);
      climb = '0;
      climb_q[p][0] <= '0;
      for (int unsigned j = 1; j < SUBS; j++) begin
        climb = climb + pf_step(best[p][j] - best[p][j-1]);
        climb_q[p][j] <= climb;
      end
    end
  end

  // UNWRAP
  logic unwrap_valid;
  logic [CTX_W-1:0] unwrap_ctx;
  unwrap_t [CONTEXTS-1:0][POLS-1:0] unwrap_state_q;
  unwrap_t [POLS-1:0] unwrap_prev;
  unwrap_t [POLS-1:0][SUBS-1:0] unwrap;
  unwrap_t [POLS-1:0][SUBS-1:0] unwrap_q;

  assign unwrap_valid = valid_i;
  assign unwrap_ctx   = ctx_i;
  assign unwrap_prev  = restart_i ? '0 : unwrap_state_q[unwrap_ctx];

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t first_step;
      first_step = pf_step(first_q[p] - unwrap_prev[p][TEST_W-1:0]);
      for (int unsigned j = 0; j < SUBS; j++) begin
        unwrap[p][j] = unwrap_prev[p] + first_step + climb_q[p][j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwrap_state_q <= '0;
    end else if (unwrap_valid) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        unwrap_state_q[unwrap_ctx][p] <= unwrap[p][SUBS-1];
      end
    end
  end

  // The half-turn flag is taken with the unwrap, so the index leaves from registers alone
  logic index_half_q;

  always_ff @(posedge clk_i) begin
    unwrap_q <= unwrap;
    index_half_q <= pf_half_turn(format_i);
  end

  // PHASE INDEX
  // A half-turn step is twice a quarter-turn one. The unwrapped phase keeps its 4*PHASES
  // range, and the dropped top bit is a whole turn.
  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned j = 0; j < SUBS; j++) begin
        index_o[p][j] = index_half_q ? {unwrap_q[p][j][UNWRAP_W-2:0], MU_SHIFT'(0), 1'b0}
                                     : {unwrap_q[p][j], MU_SHIFT'(0)};
      end
    end
  end

  // FUNCTIONS
  function automatic logic pf_half_turn(input pf_format_e format);
    return (format == FMT_BPSK) || (format == FMT_8QAM);
  endfunction

  // A difference of test phases modulo PHASES, read as signed
  function automatic unwrap_t pf_step(input logic [TEST_W-1:0] diff);
    return unwrap_t'($signed(diff));
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_i)
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

  // The first sub-block lands on its best test phase
  for (genvar p = 0; p < POLS; p++) begin : g_check_pol
    `PF_ASSERT(UnwrapOnBest, unwrap_valid |-> (unwrap[p][0][TEST_W-1:0] == first_q[p]))
  end

endmodule
