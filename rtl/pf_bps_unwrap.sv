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
    input logic [POLS-1:0][SUBS-1:0] one_pair_i,  // with best_i, one DP-8-QAM outer pair
    input logic [POLS-1:0][SUBS-1:0] pair_b_i,  // with best_i, the pair is B, twin below
    input logic [POLS-1:0][SUBS-1:0] twin_far_i,  // with best_i, the further twin scores lower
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
  `PF_STATIC_ASSERT(TwinSteps, BPS_TWIN_NEAR + 1 < PHASES / 2, "twin step beyond the range")

  typedef logic [UNWRAP_W-1:0] unwrap_t;
  typedef logic [TEST_W-1:0] test_t;
  typedef logic signed [TEST_W-1:0] offset_t;

  localparam offset_t STEP_REACH = offset_t'(BPS_TWIN_STEP);
  localparam offset_t NEAR_REACH = offset_t'(BPS_TWIN_NEAR);
  localparam offset_t FAR_REACH = offset_t'(BPS_TWIN_NEAR + 1);

  // TARGETS
  // Unwrap runs on u - PHASES/2, which starts at zero and gives the table index by a shift.
  // The best test phase and its twin are moved into that frame.
  typedef struct packed {
    test_t best;
    test_t twin;
    logic  ambiguous;
    logic  twin_rule;  // one outer pair and not ambiguous
    logic  pair_b;
    logic  twin_far;
  } target_t;

  target_t [POLS-1:0][SUBS-1:0] targets;

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned j = 0; j < SUBS; j++) begin
        test_t best;
        test_t reach;
        best = best_i[p][j] - TEST_W'(PHASES / 2);
        reach = twin_far_i[p][j] ? TEST_W'(BPS_TWIN_NEAR + 1) : TEST_W'(BPS_TWIN_NEAR);
        targets[p][j].best = best;
        targets[p][j].twin = pair_b_i[p][j] ? best - reach : best + reach;
        targets[p][j].ambiguous = ambiguous_i[p][j];
        targets[p][j].twin_rule = one_pair_i[p][j] && !ambiguous_i[p][j];
        targets[p][j].pair_b = pair_b_i[p][j];
        targets[p][j].twin_far = twin_far_i[p][j];
      end
    end
  end

  // MOVES
  // A sub-block's step is the signed difference of where it lands and where it starts, because
  // every rule steps less than half a turn of test phases. The DP-8-QAM move of each sub-block
  // is registered for every test phase it can start on, as its landing and the turns that its
  // step wraps by, so the steps and compares stay out of the unwrap loop.
  localparam int unsigned TURN_W = UNWRAP_W - TEST_W;

  typedef logic [TURN_W-1:0] turn_t;
  typedef struct packed {
    turn_t wrap;
    test_t landing;
  } move_t;

  move_t [POLS-1:0][SUBS-1:0][PHASES-1:0] move_q;
  test_t [POLS-1:0][SUBS-1:0] best_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned j = 0; j < SUBS; j++) begin
        best_q[p][j] <= targets[p][j].best;
        for (int unsigned f = 0; f < PHASES; f++) begin
          move_q[p][j][f] <= pf_move(TEST_W'(f), targets[p][j]);
        end
      end
    end
  end

  // REACHES
  // The chain of sub-blocks runs for every test phase that the unwrap state can stand on, and
  // the loop only selects one reach by the state's test phase and adds the state's turns.
  // Chained behind the state read, the sub-blocks missed the clock. The other formats land on
  // their best test phases, so the state changes only the turns of their first step.
  unwrap_t [POLS-1:0][PHASES-1:0][SUBS-1:0] reach_rule;  // DP-8-QAM, start plus the steps
  unwrap_t [POLS-1:0][SUBS-1:0] reach_whole;  // first best test phase plus the later steps
  turn_t [POLS-1:0][PHASES-1:0] first_turn;  // turns of start plus the first whole step

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t whole;
      whole = unwrap_t'(best_q[p][0]);
      reach_whole[p][0] = whole;
      for (int unsigned j = 1; j < SUBS; j++) begin
        whole = whole + pf_step(best_q[p][j] - best_q[p][j-1]);
        reach_whole[p][j] = whole;
      end

      for (int unsigned x = 0; x < PHASES; x++) begin
        test_t from;
        turn_t turns;
        first_turn[p][x] = pf_wrap(TEST_W'(x), best_q[p][0]);
        from = TEST_W'(x);
        turns = '0;
        for (int unsigned j = 0; j < SUBS; j++) begin
          turns = turns + move_q[p][j][from].wrap;
          from = move_q[p][j][from].landing;
          reach_rule[p][x][j] = {turns, from};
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

  assign eight_qam = (format_i == FMT_8QAM);

  // The state's test phase is decoded per context from the registers, so the context select
  // passes a one-hot word and the reaches are picked by AND-OR behind it. A binary select
  // behind the context select loaded the state bits too heavily to close the loop.
  logic [CONTEXTS-1:0][POLS-1:0][PHASES-1:0] state_start;
  logic [POLS-1:0][PHASES-1:0] start;

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        state_start[c][p] = PHASES'(1) << unwrap_state_q[c][p][TEST_W-1:0];
      end
    end
  end

  assign start = restart_i ? {POLS{PHASES'(1)}} : state_start[unwrap_ctx];

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t [SUBS-1:0] rule;
      turn_t whole_turn;
      turn_t turns;
      rule = '0;
      whole_turn = '0;
      for (int unsigned x = 0; x < PHASES; x++) begin
        rule = rule | ({(SUBS * UNWRAP_W) {start[p][x]}} & reach_rule[p][x]);
        whole_turn = whole_turn | ({TURN_W{start[p][x]}} & first_turn[p][x]);
      end
      turns = unwrap_prev[p][UNWRAP_W-1:TEST_W];
      for (int unsigned j = 0; j < SUBS; j++) begin
        unwrap_t reach;
        reach = eight_qam ? rule[j] : reach_whole[p][j] + {whole_turn, TEST_W'(0)};
        unwrap[p][j] = {turns + reach[UNWRAP_W-1:TEST_W], reach[TEST_W-1:0]};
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
  // DP-8-QAM move of a sub-block that starts on test phase from. The landings on the best test
  // phase, its partner and the twin are formed side by side with their wraps, and the rules
  // only select one, or no step.
  function automatic move_t pf_move(input test_t from, input target_t target);
    test_t to_best;
    test_t partner;
    logic  past_step;
    logic  past_twin;
    move_t result;
    to_best = target.best - from;
    partner = target.best ^ test_t'(PHASES / 2);
    past_step = pf_past(to_best, target.pair_b, STEP_REACH);
    past_twin = target.twin_far ? pf_past(to_best, target.pair_b, FAR_REACH) :
        pf_past(to_best, target.pair_b, NEAR_REACH);
    if (target.ambiguous && pf_lands_on_partner(to_best)) begin
      result = '{wrap: pf_wrap(from, partner), landing: partner};
    end else if (target.twin_rule && past_step && past_twin) begin
      result = '{wrap: pf_wrap(from, target.twin), landing: target.twin};
    end else if (target.twin_rule && past_step) begin
      result = '{wrap: '0, landing: from};
    end else begin
      result = '{wrap: pf_wrap(from, target.best), landing: target.best};
    end
    return result;
  endfunction

  // A difference of test phases modulo PHASES, read as signed
  function automatic unwrap_t pf_step(input test_t diff);
    return unwrap_t'($signed(diff));
  endfunction

  // Turns by which the step from one test phase to another wraps, -1, 0 or 1
  function automatic turn_t pf_wrap(input test_t from, input test_t to);
    return turn_t'((unwrap_t'(from) + pf_step(to - from)) >> TEST_W);
  endfunction

  function automatic logic pf_half_turn(input pf_format_e format);
    return (format == FMT_BPSK) || (format == FMT_8QAM);
  endfunction

  // A half-range step from diff ends on the partner when diff is in [PHASES/4, 3*PHASES/4)
  function automatic logic pf_lands_on_partner(input test_t diff);
    return diff[TEST_W-1] ^ diff[TEST_W-2];
  endfunction

  // The step goes at least reach towards the image side, up for pair B and down for pair A.
  // Both compares are against constants, and the pair only selects.
  function automatic logic pf_past(input test_t diff, input logic pair_b, input offset_t reach);
    logic past_up;
    logic past_down;
    past_up   = offset_t'(diff) >= reach;
    past_down = offset_t'(diff) <= -reach;
    return pair_b ? past_up : past_down;
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_i)
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

  // Every sub-block lands where its move from the landing before it says, and on its best
  // test phase in the other formats
  for (genvar p = 0; p < POLS; p++) begin : g_check_pol
    for (genvar j = 0; j < SUBS; j++) begin : g_check_sub
      test_t landing;
      test_t previous;

      assign landing = unwrap[p][j][TEST_W-1:0];
      if (j == 0) begin : g_first
        assign previous = unwrap_prev[p][TEST_W-1:0];
      end else begin : g_later
        assign previous = unwrap[p][j-1][TEST_W-1:0];
      end

      `PF_ASSERT(LandsOnBest, unwrap_valid && !eight_qam |-> (landing == best_q[p][j]))
      `PF_ASSERT(LandsOnMove,
                 unwrap_valid && eight_qam |-> (landing == move_q[p][j][previous].landing))
    end
  end

endmodule
