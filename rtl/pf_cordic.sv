// Pipelined vectoring CORDIC returning the angle of a complex value in turns.
module pf_cordic
  import pf_pkg::*;
#(
    // Derived; do not override.
    parameter int unsigned LATENCY = CORDIC_ITERS + 1
) (
    input logic clk_i,
    input logic signed [CORDIC_W-1:0] x_i,
    input logic signed [CORDIC_W-1:0] y_i,
    output phase_t angle_o
);

  `include "pf_assert.svh"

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
  `PF_STATIC_ASSERT(Latency, LATENCY == CORDIC_ITERS + 1, "input register and one per iteration")

  typedef logic signed [CORDIC_W-1:0] coord_t;
  typedef struct packed {
    coord_t x;
    coord_t y;
    phase_t angle;
  } vector_t;

  vector_t stage_q[CORDIC_ITERS];

  // PRE-ROTATION AND FIRST ITERATION
  // After the pre-rotation X is |x| and Y is +-y, so the first iteration (shift 0) gives
  // X = |x| + |y| and Y = +-(|y| - |x|). Both are single sums of the inputs with their
  // signs folded into the operands and carry-ins. The signs and the folded operands are
  // registered first, so the first iteration holds only its adds.
  typedef struct packed {
    logic x_negative;
    logic y_negative;
    logic toward;  // Y >= 0 after the pre-rotation
    coord_t x_ones;
    coord_t y_ones;
  } folded_t;

  folded_t folded;
  folded_t folded_q;
  vector_t first;

  always_comb begin
    folded.x_negative = x_i < 0;
    folded.y_negative = y_i < 0;
    folded.toward = folded.x_negative ? (y_i <= 0) : (y_i >= 0);
    folded.x_ones = x_i ^ {CORDIC_W{folded.x_negative}};
    folded.y_ones = y_i ^ {CORDIC_W{folded.y_negative}};
  end

  always_ff @(posedge clk_i) begin
    folded_q <= folded;
  end

  always_comb begin
    first.x = folded_q.x_ones + folded_q.y_ones + coord_t'(folded_q.x_negative)
        + coord_t'(folded_q.y_negative);
    if (folded_q.toward) begin
      first.y = folded_q.y_ones + ~folded_q.x_ones + coord_t'(folded_q.y_negative)
          + coord_t'(!folded_q.x_negative);
      first.angle = (folded_q.x_negative ? HALF_TURN : '0) + ATAN[0];
    end else begin
      first.y = folded_q.x_ones + ~folded_q.y_ones + coord_t'(folded_q.x_negative)
          + coord_t'(!folded_q.y_negative);
      first.angle = (folded_q.x_negative ? HALF_TURN : '0) - ATAN[0];
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[0] <= first;
  end

  // ITERATIONS
  for (genvar i = 1; i < CORDIC_ITERS; i++) begin : g_stage
    always_ff @(posedge clk_i) begin
      stage_q[i] <= pf_iterate(stage_q[i-1], i);
    end
  end

  assign angle_o = stage_q[CORDIC_ITERS-1].angle;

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

  // CHECKS
  // The pre-rotation negates X, which must not be the most negative value.
  `PF_ASSERT_NEVER_AT(NegationFits, !$isunknown(x_i) && x_i == {1'b1, {(CORDIC_W - 1) {1'b0}}},
                      clk_i, 1'b0)

endmodule
