// Pipelined vectoring CORDIC returning the angle of a complex value in turns.
module pf_cordic
  import pf_pkg::*;
#(
    // Derived; do not override.
    parameter int unsigned LATENCY = CORDIC_ITERS / 2
) (
    input logic clk_i,
    input logic signed [CORDIC_W-1:0] x_i,
    input logic signed [CORDIC_W-1:0] y_i,
    output phase_t angle_o
);

  `include "pf_assert.svh"

  localparam int unsigned ITERS_PER_STAGE = 2;
  localparam int unsigned STAGES = CORDIC_ITERS / ITERS_PER_STAGE;
  localparam int unsigned ATAN_COUNT = 14;
  localparam phase_t ATAN[ATAN_COUNT] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };
  localparam phase_t HALF_TURN = 16'h8000;

  `PF_STATIC_ASSERT(IterationsTable, CORDIC_ITERS == ATAN_COUNT, "arctangent table length")
  `PF_STATIC_ASSERT(IterationsSplit, CORDIC_ITERS % ITERS_PER_STAGE == 0, "iterations per stage")
  `PF_STATIC_ASSERT(Latency, LATENCY == STAGES, "one register per stage")

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef struct packed {
    coord_t x;
    coord_t y;
    phase_t angle;
  } vector_t;

  vector_t stage_q[STAGES];

  // PRE-ROTATION AND FIRST ITERATION
  // After the pre-rotation X is |x| and Y is +-y, so the first iteration (shift 0) gives
  // X = |x| + |y| and Y = +-(|y| - |x|). Both are single sums of the inputs with their
  // signs folded into the operands and carry-ins, which leaves room for the second
  // iteration in this stage.
  vector_t first;

  always_comb begin
    logic   x_negative;
    logic   y_negative;
    logic   toward;  // Y >= 0 after the pre-rotation
    coord_t x_ones;
    coord_t y_ones;
    x_negative = x_i < 0;
    y_negative = y_i < 0;
    toward = x_negative ? (y_i <= 0) : (y_i >= 0);
    x_ones = x_i ^ {CORDIC_W{x_negative}};
    y_ones = y_i ^ {CORDIC_W{y_negative}};
    first.x = x_ones + y_ones + coord_t'(x_negative) + coord_t'(y_negative);
    if (toward) begin
      first.y = y_ones + ~x_ones + coord_t'(y_negative) + coord_t'(!x_negative);
      first.angle = (x_negative ? HALF_TURN : '0) + ATAN[0];
    end else begin
      first.y = x_ones + ~y_ones + coord_t'(x_negative) + coord_t'(!y_negative);
      first.angle = (x_negative ? HALF_TURN : '0) - ATAN[0];
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0] <= pf_iterate_late(first, 1);
  end

  // ITERATIONS
  for (genvar s = 1; s < STAGES; s++) begin : g_stage
    always_ff @(posedge clk_i) begin
      stage_q[s] <= pf_iterate_late(pf_iterate(stage_q[s-1], 2 * s), 2 * s + 1);
    end
  end

  assign angle_o = stage_q[STAGES-1].angle;

  function automatic vector_t pf_iterate(input vector_t value, input int unsigned i);
    vector_t result;
    if (value.y >= 0) begin
      result.x = value.x + (value.y >>> i);
      result.y = value.y - (value.x >>> i);
      result.angle = value.angle + ATAN[i];
    end else begin
      result.x = value.x - (value.y >>> i);
      result.y = value.y + (value.x >>> i);
      result.angle = value.angle - ATAN[i];
    end
    return result;
  endfunction

  // The second iteration of a stage forms both directions and lets the sign of Y, the
  // last bit of the first iteration's add, select at the end.
  function automatic vector_t pf_iterate_late(input vector_t value, input int unsigned i);
    vector_t up;
    vector_t down;
    up.x = value.x + (value.y >>> i);
    up.y = value.y - (value.x >>> i);
    up.angle = value.angle + ATAN[i];
    down.x = value.x - (value.y >>> i);
    down.y = value.y + (value.x >>> i);
    down.angle = value.angle - ATAN[i];
    return (value.y >= 0) ? up : down;
  endfunction

  // CHECKS
  // The pre-rotation negates X, which must not be the most negative value.
  `PF_ASSERT_NEVER_AT(NegationFits, !$isunknown(x_i) && x_i == {1'b1, {(CORDIC_W - 1) {1'b0}}},
                      clk_i, 1'b0)

endmodule
