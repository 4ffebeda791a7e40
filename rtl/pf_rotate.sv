// Rotates a complex value by a phasor-table angle, rounded and saturated.
module pf_rotate
  import pf_pkg::*;
  import pf_trig_pkg::*;
#(
    parameter int unsigned IN_W = SYM_W,
    parameter int unsigned OUT_W = SYM_W,
    parameter bit FORWARD = 1'b0,  // 0: derot, minus the angle; 1: rot, plus the angle
    parameter int unsigned OFFSET = 0  // added to the stored phasor, see TABLE LOOKUP
) (
    input logic clk_i,
    input logic signed [IN_W-1:0] re_i,
    input logic signed [IN_W-1:0] im_i,
    input logic [LUT_W-1:0] index_i,
    output logic signed [OUT_W-1:0] re_o,
    output logic signed [OUT_W-1:0] im_o
);

  `include "pf_assert.svh"

  localparam int unsigned LOW_W = TRIG_W / 2;
  localparam int unsigned HIGH_W = TRIG_W - LOW_W;
  localparam int unsigned PRODUCT_W = IN_W + TRIG_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (TRIG_SHIFT - 1);

  `PF_STATIC_ASSERT(OutputWidth, OUT_W <= SUM_W - TRIG_SHIFT, "output wider than the rotated value")
  `PF_STATIC_ASSERT(OffsetFits, OFFSET + (1 << TRIG_SHIFT) < 2 ** (TRIG_W - 1),
                    "phasor offset overflows")

  typedef logic signed [TRIG_W-1:0] trig_t;

  // A product split at the middle of the phasor component
  typedef struct packed {
    logic signed [IN_W+HIGH_W-1:0] high;
    logic signed [IN_W+LOW_W:0] low;
  } split_t;

  phasor_t phasor_d;
  trig_t cos_q;
  trig_t sin_q;
  trig_t cos_neg_q;
  trig_t sin_neg_q;
  logic signed [IN_W-1:0] re_q;
  logic signed [IN_W-1:0] im_q;
  logic signed [IN_W-1:0] re_late_q;
  logic signed [IN_W-1:0] im_late_q;
  logic signed [SUM_W-1:0] re_offset;
  logic signed [SUM_W-1:0] im_offset;
  split_t re_cos_q;
  split_t im_sin_q;
  split_t im_cos_neg_q;
  split_t re_sin_neg_q;
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;
  logic signed [SUM_W-1:0] re_sum_q;
  logic signed [SUM_W-1:0] im_sum_q;

  // TABLE LOOKUP
  // Each product has a phasor register of its own, and the two that would
  // be equal hold the negated component instead, so that synthesis keeps
  // them apart. A shared component fanned out to two multipliers and missed
  // the clock. Rotators that share an angle keep apart the same way, each
  // with its own OFFSET on the stored components, which the sum takes back
  // out as OFFSET times the input.
  assign phasor_d = phasor(index_i);

  always_ff @(posedge clk_i) begin
    cos_q <= phasor_d.cosine + TRIG_W'(OFFSET);
    sin_q <= phasor_d.sine + TRIG_W'(OFFSET);
    cos_neg_q <= -phasor_d.cosine + TRIG_W'(OFFSET);
    sin_neg_q <= -phasor_d.sine + TRIG_W'(OFFSET);
    re_q <= re_i;
    im_q <= im_i;
  end

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    re_cos_q <= split_product(re_q, cos_q);
    im_sin_q <= split_product(im_q, sin_q);
    im_cos_neg_q <= split_product(im_q, cos_neg_q);
    re_sin_neg_q <= split_product(re_q, sin_neg_q);
    re_late_q <= re_q;
    im_late_q <= im_q;
  end

  // SUM
  // The rounding half goes into the sum, which leaves a shift and a range check.
  assign re_offset = SUM_W'(re_late_q) * $signed(SUM_W'(OFFSET));
  assign im_offset = SUM_W'(im_late_q) * $signed(SUM_W'(OFFSET));

  always_comb begin
    if (FORWARD) begin
      re_sum = HALF + joined(re_cos_q) - joined(im_sin_q) - re_offset + im_offset;
      im_sum = HALF - joined(im_cos_neg_q) - joined(re_sin_neg_q) + im_offset + re_offset;
    end else begin
      re_sum = HALF + joined(re_cos_q) + joined(im_sin_q) - re_offset - im_offset;
      im_sum = HALF - joined(im_cos_neg_q) + joined(re_sin_neg_q) + im_offset - re_offset;
    end
  end

  always_ff @(posedge clk_i) begin
    re_sum_q <= re_sum;
    im_sum_q <= im_sum;
  end

  // ROUND AND SATURATE
  always_ff @(posedge clk_i) begin
    re_o <= pf_round_sat(re_sum_q);
    im_o <= pf_round_sat(im_sum_q);
  end

  // FUNCTIONS
  function automatic split_t split_product(input logic signed [IN_W-1:0] value,
                                           input trig_t factor);
    split_t result;
    result.high = value * $signed(factor[TRIG_W-1:LOW_W]);
    result.low  = value * $signed({1'b0, factor[LOW_W-1:0]});
    return result;
  endfunction

  function automatic logic signed [SUM_W-1:0] joined(input split_t value);
    return (SUM_W'(value.high) <<< LOW_W) + SUM_W'(value.low);
  endfunction

  function automatic logic signed [OUT_W-1:0] pf_round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-TRIG_SHIFT:0] rounded;
    rounded = (SUM_W - TRIG_SHIFT + 1)'(value >>> TRIG_SHIFT);
    if (rounded > $signed((SUM_W - TRIG_SHIFT + 1)'((1 << (OUT_W - 1)) - 1))) begin
      return {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (rounded < -$signed((SUM_W - TRIG_SHIFT + 1)'(1 << (OUT_W - 1)))) begin
      return {1'b1, {(OUT_W - 1) {1'b0}}};
    end
    return OUT_W'(rounded);
  endfunction

endmodule
