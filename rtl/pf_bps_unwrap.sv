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
    input logic [POLS-1:0][SUBS-1:0] ambiguous_i,  // with best_i, partner nearly as good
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
  `PF_STATIC_ASSERT(QuarterSteps, PHASES >= 4, "PHASES/4 must be a whole step")

  typedef logic [UNWRAP_W-1:0] unwrap_t;
  typedef logic [TEST_W-1:0] test_t;

  // Climbs within a block, one for every rule and landing of the first sub-block
  localparam int unsigned CLIMB_WHOLE = 0;  // every step modulo PHASES
  localparam int unsigned CLIMB_ON_BEST = 1;  // DP-8-QAM, first sub-block on its best
  localparam int unsigned CLIMB_ON_PARTNER = 2;  // DP-8-QAM, first sub-block on the partner
  localparam int unsigned CLIMBS = 3;
  localparam int unsigned CLIMB_W = $clog2(CLIMBS);

  logic [POLS-1:0][SUBS-1:0][TEST_W-1:0] best;
  logic [POLS-1:0][SUBS-1:0] ambiguous;

  assign best = best_i;
  assign ambiguous = ambiguous_i;

  // STEPS
  // Unwrap runs on u - PHASES/2, which starts at zero and gives the table index by a shift.
  // After a whole step u lands on bh_j modulo PHASES, and after a DP-8-QAM half-range step
  // on bh_j or its partner. So the steps between sub-blocks of a block need no state beyond
  // the first sub-block's landing, and the loop only picks one of the precomputed climbs.
  logic [POLS-1:0][TEST_W-1:0] first_q;
  logic [POLS-1:0] first_ambiguous_q;
  unwrap_t [CLIMBS-1:0][POLS-1:0][SUBS-1:0] climb_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      first_q[p] <= best[p][0] - TEST_W'(PHASES / 2);
      first_ambiguous_q[p] <= ambiguous[p][0];
      for (int unsigned c = 0; c < CLIMBS; c++) begin
        unwrap_t climb;
        logic on_partner;
        climb = '0;
        on_partner = (c == CLIMB_ON_PARTNER);
        climb_q[c][p][0] <= '0;
        for (int unsigned j = 1; j < SUBS; j++) begin
          test_t diff;
          diff = best[p][j] - best[p][j-1];
          if (c != CLIMB_WHOLE && ambiguous[p][j]) begin
            climb = climb + pf_half_step(diff[TEST_W-2:0]);
            on_partner = on_partner ^ pf_lands_on_partner(diff);
          end else begin
            climb = climb + pf_step(diff ^ {on_partner, (TEST_W - 1)'(0)});
            on_partner = 1'b0;
          end
          climb_q[c][p][j] <= climb;
        end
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

  logic eight_qam;
  logic [POLS-1:0] first_half;

  assign eight_qam = (format_i == FMT_8QAM);

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      test_t first_diff;
      unwrap_t first_step;
      logic [CLIMB_W-1:0] pick;
      first_diff = first_q[p] - unwrap_prev[p][TEST_W-1:0];
      first_half[p] = eight_qam && first_ambiguous_q[p];
      first_step = first_half[p] ? pf_half_step(first_diff[TEST_W-2:0]) : pf_step(first_diff);
      if (!eight_qam) begin
        pick = CLIMB_W'(CLIMB_WHOLE);
      end else if (first_half[p] && pf_lands_on_partner(first_diff)) begin
        pick = CLIMB_W'(CLIMB_ON_PARTNER);
      end else begin
        pick = CLIMB_W'(CLIMB_ON_BEST);
      end
      for (int unsigned j = 0; j < SUBS; j++) begin
        unwrap[p][j] = unwrap_prev[p] + first_step + climb_q[pick][p][j];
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
  function automatic unwrap_t pf_step(input test_t diff);
    return unwrap_t'($signed(diff));
  endfunction

  // The same difference modulo PHASES/2, from its low bits
  function automatic unwrap_t pf_half_step(input logic [TEST_W-2:0] diff);
    return unwrap_t'($signed(diff));
  endfunction

  // A half-range step from diff ends on the partner when diff is in [PHASES/4, 3*PHASES/4)
  function automatic logic pf_lands_on_partner(input test_t diff);
    return diff[TEST_W-1] ^ diff[TEST_W-2];
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_i)
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

  // The first sub-block lands on its best test phase, or on either partner after a half step
  for (genvar p = 0; p < POLS; p++) begin : g_check_pol
    `PF_ASSERT(UnwrapOnBest,
               unwrap_valid && !first_half[p] |-> (unwrap[p][0][TEST_W-1:0] == first_q[p]))
    `PF_ASSERT(
        UnwrapOnPair,
        unwrap_valid && first_half[p] |-> (unwrap[p][0][TEST_W-2:0] == first_q[p][TEST_W-2:0]))
  end

endmodule
