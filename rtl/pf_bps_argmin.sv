// Pipelined search for the lowest of the test-phase windows, lowest index on a tie.
module pf_bps_argmin
  import pf_pkg::*;
#(
    parameter int unsigned VALUE_W = BPS_SUM_W,
    parameter int unsigned LATENCY = 3,
    // Derived; do not override.
    parameter int unsigned INDEX_W = $clog2(PHASES)
) (
    input logic clk_i,
    input logic [PHASES-1:0][VALUE_W-1:0] values_i,
    input bps_pairs_t [PHASES-1:0] pairs_i,  // DP-8-QAM outer pairs, with values_i
    output logic [INDEX_W-1:0] index_o,
    output logic ambiguous_o,  // the partner half a search range away scores nearly as well
    output logic one_pair_o,  // exactly one outer pair at index_o
    output logic pair_b_o,  // pair B at index_o, twin below it
    output logic twin_far_o  // the twin test phase one further from index_o scores lower
);

  `include "pf_assert.svh"

  // The pair level in a stage of its own, then two comparisons per stage
  localparam int unsigned LEVELS = $clog2(PHASES);
  localparam int unsigned LEVELS_PER_STAGE = 2;
  localparam int unsigned REGISTERED = 1 + (LEVELS - 1 + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int unsigned PAD = LATENCY - REGISTERED;
  localparam int unsigned PAIRS = PHASES / 2;
  localparam int unsigned MARGIN_W = VALUE_W + 1;

  `PF_STATIC_ASSERT(PowerOfTwo, PHASES == 2 ** LEVELS, "PHASES must be a power of two")
  `PF_STATIC_ASSERT(Partners, PHASES >= 2, "PHASES must be at least two")
  `PF_STATIC_ASSERT(Depth, REGISTERED <= LATENCY, "too many levels for the latency")
  `PF_STATIC_ASSERT(TwinRange, BPS_TWIN_NEAR + 1 < PHASES / 2, "twin beyond the partner")

  typedef struct packed {
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index;
    logic ambiguous;
    logic one_pair;
    logic pair_b;
    logic twin_far;
  } candidate_t;

  // INPUT PADDING
  // The spare stages go ahead of the tree, because the pair level carries an add and two
  // compares on top of its own comparison.
  logic [PHASES-1:0][VALUE_W-1:0] values;
  bps_pairs_t [PHASES-1:0] pairs;

  if (PAD == 0) begin : g_direct
    assign values = values_i;
    assign pairs  = pairs_i;
  end else begin : g_pad
    logic [PHASES-1:0][VALUE_W-1:0] line_q[PAD];
    bps_pairs_t [PHASES-1:0] pairs_line_q[PAD];

    always_ff @(posedge clk_i) begin
      line_q[0] <= values_i;
      pairs_line_q[0] <= pairs_i;
      for (int unsigned s = 1; s < PAD; s++) begin
        line_q[s] <= line_q[s-1];
        pairs_line_q[s] <= pairs_line_q[s-1];
      end
    end

    assign values = line_q[PAD-1];
    assign pairs  = pairs_line_q[PAD-1];
  end

  // TWINS
  // Both twin comparisons of a test phase sit beside the pair level, and its pair B flag
  // selects one, so the flags leave the first stage with the winner.
  logic [PHASES-1:0] one_pair;
  logic [PHASES-1:0] twin_far;

  for (genvar b = 0; b < PHASES; b++) begin : g_twin
    localparam int unsigned BELOW_NEAR = (b + PHASES - BPS_TWIN_NEAR) % PHASES;
    localparam int unsigned BELOW_FAR = (b + PHASES - BPS_TWIN_NEAR - 1) % PHASES;
    localparam int unsigned ABOVE_NEAR = (b + BPS_TWIN_NEAR) % PHASES;
    localparam int unsigned ABOVE_FAR = (b + BPS_TWIN_NEAR + 1) % PHASES;

    logic below_far;
    logic above_far;

    assign below_far   = values[BELOW_FAR] < values[BELOW_NEAR];
    assign above_far   = values[ABOVE_FAR] < values[ABOVE_NEAR];
    assign twin_far[b] = pairs[b].pair_b ? below_far : above_far;
    assign one_pair[b] = pairs[b].pair_a ^ pairs[b].pair_b;
  end

  // TREE
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NODES = PHASES >> l;
    localparam bit CLOSES_STAGE = ((l - 1) % LEVELS_PER_STAGE == 0) || (l == LEVELS);

    for (genvar n = 0; n < NODES; n++) begin : g_node
      candidate_t best;
      candidate_t out;

      if (l == 1) begin : g_pair
        // Test phase n against its partner n + PHASES/2
        logic [VALUE_W-1:0] lower;
        logic [VALUE_W-1:0] upper;
        logic [MARGIN_W-1:0] lower_reach;  // value plus its tie margin
        logic [MARGIN_W-1:0] upper_reach;
        logic lower_near;
        logic upper_near;

        assign lower = values[n];
        assign upper = values[n+PAIRS];

        assign lower_reach = MARGIN_W'(lower) + MARGIN_W'(lower >> BPS_TIE_SHIFT);
        assign upper_reach = MARGIN_W'(upper) + MARGIN_W'(upper >> BPS_TIE_SHIFT);

        assign best.value = (upper < lower) ? upper : lower;
        assign best.index = (upper < lower) ? INDEX_W'(n + PAIRS) : INDEX_W'(n);
        assign best.one_pair = (upper < lower) ? one_pair[n+PAIRS] : one_pair[n];
        assign best.pair_b = (upper < lower) ? pairs[n+PAIRS].pair_b : pairs[n].pair_b;
        assign best.twin_far = (upper < lower) ? twin_far[n+PAIRS] : twin_far[n];

        // Each side is tested against the other's reach. The losing side always passes,
        // so the flag needs no select on the winner. The pair level keeps a stage of its own,
        // because in one stage with the next level synthesis moved these compares behind that
        // level's select.
        assign lower_near = MARGIN_W'(lower) <= upper_reach;
        assign upper_near = MARGIN_W'(upper) <= lower_reach;
        assign best.ambiguous = lower_near && upper_near;
      end else begin : g_inner
        // A pair's winner can be the upper partner, so equal values fall back on the index
        candidate_t lower;
        candidate_t upper;

        assign lower = g_level[l-1].g_node[2*n].out;
        assign upper = g_level[l-1].g_node[2*n+1].out;

        assign best  = ({upper.value, upper.index} < {lower.value, lower.index}) ? upper : lower;
      end

      if (CLOSES_STAGE) begin : g_reg
        always_ff @(posedge clk_i) begin
          out <= best;
        end
      end else begin : g_wire
        assign out = best;
      end
    end
  end

  // RESULT
  assign index_o = g_level[LEVELS].g_node[0].out.index;
  assign ambiguous_o = g_level[LEVELS].g_node[0].out.ambiguous;
  assign one_pair_o = g_level[LEVELS].g_node[0].out.one_pair;
  assign pair_b_o = g_level[LEVELS].g_node[0].out.pair_b;
  assign twin_far_o = g_level[LEVELS].g_node[0].out.twin_far;

  // The last comparison has no use for the winning value
  logic unused_value;

  assign unused_value = ^g_level[LEVELS].g_node[0].out.value;

  // CHECKS
  `PF_ASSERT_NEVER_AT(IndexRange, !$isunknown(index_o) && (32'(index_o) >= PHASES), clk_i, 1'b0)

endmodule
