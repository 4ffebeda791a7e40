// Rotates a complex value by a phasor-table angle, rounded and saturated.
module pf_rotate
  import pf_pkg::*;
  import pf_trig_pkg::*;
#(
    parameter int unsigned IN_W = SYM_W,
    parameter int unsigned OUT_W = SYM_W,
    parameter bit FORWARD = 1'b0  // 0: derot, minus the angle; 1: rot, plus the angle
) (
    input logic clk_i,
    input logic signed [IN_W-1:0] re_i,
    input logic signed [IN_W-1:0] im_i,
    input logic [LUT_W-1:0] index_i,
    output logic signed [OUT_W-1:0] re_o,
    output logic signed [OUT_W-1:0] im_o
);

  `include "pf_assert.svh"

  localparam int unsigned PRODUCT_W = IN_W + TRIG_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;

  `PF_STATIC_ASSERT(OutputWidth, OUT_W <= SUM_W - TRIG_SHIFT, "output wider than the rotated value")

  phasor_t phasor_q;
  logic signed [IN_W-1:0] re_q;
  logic signed [IN_W-1:0] im_q;
  logic signed [PRODUCT_W-1:0] re_cos_q;
  logic signed [PRODUCT_W-1:0] im_sin_q;
  logic signed [PRODUCT_W-1:0] im_cos_q;
  logic signed [PRODUCT_W-1:0] re_sin_q;
  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;

  // TABLE LOOKUP
  always_ff @(posedge clk_i) begin
    phasor_q <= phasor(index_i);
    re_q <= re_i;
    im_q <= im_i;
  end

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    re_cos_q <= re_q * phasor_q.cosine;
    im_sin_q <= im_q * phasor_q.sine;
    im_cos_q <= im_q * phasor_q.cosine;
    re_sin_q <= re_q * phasor_q.sine;
  end

  // SUM, ROUND, SATURATE
  always_comb begin
    if (FORWARD) begin
      re_sum = SUM_W'(re_cos_q) - SUM_W'(im_sin_q);
      im_sum = SUM_W'(im_cos_q) + SUM_W'(re_sin_q);
    end else begin
      re_sum = SUM_W'(re_cos_q) + SUM_W'(im_sin_q);
      im_sum = SUM_W'(im_cos_q) - SUM_W'(re_sin_q);
    end
  end

  always_ff @(posedge clk_i) begin
    re_o <= pf_round_sat(re_sum);
    im_o <= pf_round_sat(im_sum);
  end

  function automatic logic signed [OUT_W-1:0] pf_round_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-TRIG_SHIFT:0] rounded;
    rounded = (SUM_W - TRIG_SHIFT + 1)'((value + (SUM_W'(1) <<< (TRIG_SHIFT - 1))) >>> TRIG_SHIFT);
    if (rounded > $signed((SUM_W - TRIG_SHIFT + 1)'((1 << (OUT_W - 1)) - 1))) begin
      return {1'b0, {(OUT_W - 1) {1'b1}}};
    end else if (rounded < -$signed((SUM_W - TRIG_SHIFT + 1)'(1 << (OUT_W - 1)))) begin
      return {1'b1, {(OUT_W - 1) {1'b0}}};
    end
    return OUT_W'(rounded);
  endfunction

endmodule
