// Lanes of a block whose pair holds a pilot.
module pf_foe_mask
  import pf_pkg::*;
(
    input  logic                clk_i,
    input  logic [PERIOD_W-1:0] qp_i,         // pilot position
    input  logic [PERIOD_W-1:0] frame_pos_i,  // frame position of lane 0, beside qp_i
    input  logic [PERIOD_W-1:0] period_i,     // block one cycle after qp_i
    input  logic                locked_i,     // block two cycles after qp_i
    output logic [       P-1:0] pilot_o       // three cycles after qp_i
);

  `include "pf_assert.svh"

  localparam int unsigned OFFSET_W = PERIOD_W + 1;
  localparam int unsigned PILOT_PAIRS = 3;  // lanes on a pilot and the lane after the second

  `PF_STATIC_ASSERT(OnePeriod, P <= PERIOD_MIN, "a block must span at most one pilot period")

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // OFFSET
  offset_t offset_q;  // qp - frame_pos

  always_ff @(posedge clk_i) begin
    offset_q <= offset_t'(qp_i) - offset_t'(frame_pos_i);
  end

  // FIRST PILOT LANE
  // The first pilot sits on lane d = (qp - frame_pos) mod N, and the one a period earlier on
  // lane d - N, ahead of lane 0, where its pairs can still reach lanes 0 and 1. Both are kept,
  // so the lane test below needs no compare with N.
  offset_t first_q;  // d, 0 to N - 1
  offset_t wrapped_q;  // d - N, -N to -1

  always_ff @(posedge clk_i) begin
    if (offset_q < 0) begin
      first_q   <= offset_q + offset_t'(period_i);
      wrapped_q <= offset_q;
    end else begin
      first_q   <= offset_q;
      wrapped_q <= offset_q - offset_t'(period_i);
    end
  end

  // LANE MASK
  logic [P-1:0] pilot_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < P; k++) begin
      logic hit;
      hit = 1'b0;
      for (int j = 0; j < PILOT_PAIRS; j++) begin
        hit = hit || (first_q == offset_t'(k - j)) || (wrapped_q == offset_t'(k - j));
      end
      pilot_q[k] <= locked_i && hit;
    end
  end

  assign pilot_o = pilot_q;

endmodule
