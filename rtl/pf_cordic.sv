// Pipelined vectoring CORDIC returning the angle of a complex value in turns.
module pf_cordic
  import pf_pkg::*;
(
    input logic clk_i,
    input logic signed [CORDIC_W-1:0] x_i,
    input logic signed [CORDIC_W-1:0] y_i,
    output phase_t angle_o
);

  `include "pf_assert.svh"

  // Two iterations per stage, each one carry-propagate add on X and on Y.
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

  typedef struct packed {
    logic [CORDIC_W-1:0] x;
    logic [CORDIC_W-1:0] y;
    phase_t angle;
  } vector_t;

  vector_t stage_q[STAGES+1];

  // PRE-ROTATION
  always_ff @(posedge clk_i) begin
    if (x_i < 0) begin
      stage_q[0].x <= -x_i;
      stage_q[0].y <= -y_i;
      stage_q[0].angle <= HALF_TURN;
    end else begin
      stage_q[0].x <= x_i;
      stage_q[0].y <= y_i;
      stage_q[0].angle <= '0;
    end
  end

  // ITERATIONS
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    always_ff @(posedge clk_i) begin
      vector_t value;
      value = stage_q[s-1];
      for (int unsigned n = 0; n < ITERS_PER_STAGE; n++) begin
        value = pf_iterate(value, (s - 1) * ITERS_PER_STAGE + n);
      end
      stage_q[s] <= value;
    end
  end

  assign angle_o = stage_q[STAGES].angle;

  function automatic vector_t pf_iterate(input vector_t value, input int unsigned i);
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    vector_t result;
    x = value.x;
    y = value.y;
    if (y >= 0) begin
      result.x = x + (y >>> i);
      result.y = y - (x >>> i);
      result.angle = value.angle + ATAN[i];
    end else begin
      result.x = x - (y >>> i);
      result.y = y + (x >>> i);
      result.angle = value.angle - ATAN[i];
    end
    return result;
  endfunction

  // CHECKS
  // The pre-rotation negates X, which must not be the most negative value.
  `PF_ASSERT_NEVER_AT(NegationFits, !$isunknown(x_i) && x_i == {1'b1, {(CORDIC_W - 1) {1'b0}}},
                      clk_i, 1'b0)

endmodule
