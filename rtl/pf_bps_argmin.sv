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
    output logic [INDEX_W-1:0] index_o,
    output logic ambiguous_o  // the partner half a search range away scores nearly as well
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

  typedef struct packed {
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index;
    logic ambiguous;
  } candidate_t;

  // INPUT PADDING
  // The spare stages go ahead of the tree, because the pair level carries an add and two
  // compares on top of its own comparison.
  logic [PHASES-1:0][VALUE_W-1:0] values;

  if (PAD == 0) begin : g_direct
    assign values = values_i;
  end else begin : g_pad
    logic [PHASES-1:0][VALUE_W-1:0] line_q[PAD];

    always_ff @(posedge clk_i) begin
      line_q[0] <= values_i;
      for (int unsigned s = 1; s < PAD; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end

    assign values = line_q[PAD-1];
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

  // The last comparison has no use for the winning value
  logic unused_value;

  assign unused_value = ^g_level[LEVELS].g_node[0].out.value;

  // CHECKS
  `PF_ASSERT_NEVER_AT(IndexRange, !$isunknown(index_o) && (32'(index_o) >= PHASES), clk_i, 1'b0)

endmodule
