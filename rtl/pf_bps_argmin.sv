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
    output logic [INDEX_W-1:0] index_o
);

  `include "pf_assert.svh"

  // Two comparisons per stage, a register after every second level and after the last
  localparam int unsigned LEVELS = $clog2(PHASES);
  localparam int unsigned LEVELS_PER_STAGE = 2;
  localparam int unsigned REGISTERED = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int unsigned PAD = LATENCY - REGISTERED;

  `PF_STATIC_ASSERT(PowerOfTwo, PHASES == 2 ** LEVELS, "PHASES must be a power of two")
  `PF_STATIC_ASSERT(Depth, REGISTERED <= LATENCY, "too many levels for the latency")

  typedef struct packed {
    logic [VALUE_W-1:0] value;
    logic [INDEX_W-1:0] index;
  } candidate_t;

  // TREE
  for (genvar l = 1; l <= LEVELS; l++) begin : g_level
    localparam int unsigned NODES = PHASES >> l;
    localparam bit CLOSES_STAGE = (l % LEVELS_PER_STAGE == 0) || (l == LEVELS);

    for (genvar n = 0; n < NODES; n++) begin : g_node
      candidate_t lower;
      candidate_t upper;
      candidate_t best;
      candidate_t out;

      if (l == 1) begin : g_leaf
        assign lower = '{value: values_i[2*n], index: INDEX_W'(2 * n)};
        assign upper = '{value: values_i[2*n+1], index: INDEX_W'(2 * n + 1)};
      end else begin : g_inner
        assign lower = g_level[l-1].g_node[2*n].out;
        assign upper = g_level[l-1].g_node[2*n+1].out;
      end

      // The upper half wins only when strictly lower
      assign best = (upper.value < lower.value) ? upper : lower;

      if (CLOSES_STAGE) begin : g_reg
        always_ff @(posedge clk_i) begin
          out <= best;
        end
      end else begin : g_wire
        assign out = best;
      end
    end
  end

  // PADDING
  logic [INDEX_W-1:0] winner;

  assign winner = g_level[LEVELS].g_node[0].out.index;

  if (PAD == 0) begin : g_direct
    assign index_o = winner;
  end else begin : g_pad
    logic [INDEX_W-1:0] line_q[PAD];

    always_ff @(posedge clk_i) begin
      line_q[0] <= winner;
      for (int unsigned s = 1; s < PAD; s++) begin
        line_q[s] <= line_q[s-1];
      end
    end

    assign index_o = line_q[PAD-1];
  end

  // The last comparison has no use for the winning value
  logic unused_value;

  assign unused_value = ^g_level[LEVELS].g_node[0].out.value;

  // CHECKS
  `PF_ASSERT_NEVER_AT(IndexRange, !$isunknown(index_o) && (32'(index_o) >= PHASES), clk_i, 1'b0)

endmodule
