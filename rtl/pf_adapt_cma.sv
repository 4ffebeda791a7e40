// Modulus error of one FFE output symbol against the nearest of a list of radii.

`include "pf_assert.svh"

module pf_adapt_cma
  import pf_pkg::*;
#(
    parameter int unsigned RINGS  = 3,
    parameter int unsigned RING_W = 19
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  cplx_t                         y_i,
    input  logic  [RINGS-1:0][RING_W-1:0] radius_i,  // two cycles after y_i, ascending
    output cplx_t                         err_o
);

  localparam int unsigned SQUARE_W = 2 * SYM_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned MAG_W = POWER_W - CMA_MAG_SHIFT;
  localparam int unsigned GAIN_W = RING_W + 1;
  localparam int unsigned GAIN_LOW_W = GAIN_W / 2;
  localparam int unsigned GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int unsigned SPAN_W = RING_W + 2;
  localparam int unsigned PRODUCT_W = SYM_W + GAIN_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - CMA_ERR_SHIFT;
  localparam int unsigned LATENCY = 6;

  localparam logic signed [PRODUCT_W-1:0] HALF = 1 << (CMA_ERR_SHIFT - 1);

  typedef logic signed [GAIN_W-1:0] gain_t;

  cplx_t [LATENCY-2:1] y_q;
  logic signed [SQUARE_W-1:0] square_re_q;
  logic signed [SQUARE_W-1:0] square_im_q;
  logic signed [POWER_W-1:0] power;
  logic signed [MAG_W-1:0] magnitude_q;
  gain_t [RINGS-1:0] ring_gain_q;
  logic [RINGS-2:0] nearer_q;  // ring k is at least as near as ring k+1
  gain_t gain_q;
  logic signed [GAIN_LOW_W:0] gain_low;
  logic signed [SYM_W+GAIN_LOW_W:0] low_re_q;
  logic signed [SYM_W+GAIN_LOW_W:0] low_im_q;
  logic signed [SYM_W+GAIN_HIGH_W-1:0] high_re_q;
  logic signed [SYM_W+GAIN_HIGH_W-1:0] high_im_q;
  logic signed [PRODUCT_W-1:0] product_re;
  logic signed [PRODUCT_W-1:0] product_im;
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    y_q <= {y_q[LATENCY-3:1], y_i};
  end

  // SQUARES
  always_ff @(posedge clk_i) begin
    square_re_q <= y_i.re * y_i.re;
    square_im_q <= y_i.im * y_i.im;
  end

  // MAGNITUDE
  assign power = POWER_W'(square_re_q) + POWER_W'(square_im_q);

  always_ff @(posedge clk_i) begin
    magnitude_q <= MAG_W'(power >>> CMA_MAG_SHIFT);
  end

  // RING GAINS
  // Ring k is taken over ring k+1 when 2m <= rad(k) + rad(k+1), which keeps
  // the smaller ring on a tie. The radii ascend, so the first such k wins.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < RINGS; k++) begin
      ring_gain_q[k] <= $signed({1'b0, radius_i[k]}) - GAIN_W'(magnitude_q);
    end
    for (int k = 0; k < RINGS - 1; k++) begin
      logic signed [SPAN_W-1:0] span;
      span = $signed(SPAN_W'(radius_i[k])) + $signed(SPAN_W'(radius_i[k+1])) -
          (SPAN_W'(magnitude_q) <<< 1);
      nearer_q[k] <= span >= 0;
    end
  end

  // NEAREST RADIUS
  always_ff @(posedge clk_i) begin
    gain_q <= ring_gain_q[RINGS-1];
    for (int k = RINGS - 2; k >= 0; k--) begin
      if (nearer_q[k]) begin
        gain_q <= ring_gain_q[k];
      end
    end
  end

  // PRODUCTS
  // The multiply is split at the middle of the gain, and the two halves are
  // added with the rounding half in the next stage.
  assign gain_low = $signed({1'b0, gain_q[GAIN_LOW_W-1:0]});

  always_ff @(posedge clk_i) begin
    low_re_q  <= y_q[LATENCY-2].re * gain_low;
    low_im_q  <= y_q[LATENCY-2].im * gain_low;
    high_re_q <= y_q[LATENCY-2].re * $signed(gain_q[GAIN_W-1:GAIN_LOW_W]);
    high_im_q <= y_q[LATENCY-2].im * $signed(gain_q[GAIN_W-1:GAIN_LOW_W]);
  end

  // ROUND AND SATURATE
  assign product_re = (PRODUCT_W'(high_re_q) <<< GAIN_LOW_W) + PRODUCT_W'(low_re_q) + HALF;
  assign product_im = (PRODUCT_W'(high_im_q) <<< GAIN_LOW_W) + PRODUCT_W'(low_im_q) + HALF;

  always_ff @(posedge clk_i) begin
    err_o.re <= round_sat(product_re);
    err_o.im <= round_sat(product_im);
  end

  // The half is already in, so this only shifts. The range check looks at the
  // bits above the result instead of comparing.
  function automatic sym_t round_sat(input logic signed [PRODUCT_W-1:0] value);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'(value >>> CMA_ERR_SHIFT);
    if (!rounded[ROUNDED_W-1] && (rounded[ROUNDED_W-2:ERR_W-1] != '0)) begin
      return {1'b0, {(ERR_W - 1) {1'b1}}};
    end else if (rounded[ROUNDED_W-1] && (rounded[ROUNDED_W-2:ERR_W-1] != '1)) begin
      return {1'b1, {(ERR_W - 1) {1'b0}}};
    end
    return ERR_W'(rounded);
  endfunction

  // CHECKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  logic radii_ascending;

  always_comb begin
    radii_ascending = 1'b1;
    for (int k = 0; k < RINGS - 1; k++) begin
      radii_ascending &= radius_i[k] <= radius_i[k+1];
    end
  end

  `PF_STATIC_ASSERT(ErrWidth, ERR_W == SYM_W, "the error shares the symbol type")
  `PF_STATIC_ASSERT(RingCount, RINGS >= 2, "at least two radii")
  `PF_ASSERT_KNOWN_IF(InputKnown, y_i, valid_i)
  `PF_ASSERT_KNOWN_IF(RadiusKnown, radius_i, valid_q[1])
  `PF_ASSERT(RadiiAscend, valid_q[1] |-> radii_ascending)
  `PF_ASSERT_KNOWN_IF(ErrKnown, err_o, valid_q[LATENCY-1])

endmodule
