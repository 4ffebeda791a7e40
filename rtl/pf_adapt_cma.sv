// Constant-modulus error of one FFE output symbol.

`include "pf_assert.svh"

module pf_adapt_cma
  import pf_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  cplx_t                y_i,
    input  logic  [RADIUS_W-1:0] radius_i,  // one cycle after y_i
    output cplx_t                err_o
);

  localparam int unsigned SQUARE_W = 2 * SYM_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned GAIN_W = RADIUS_W + 2;
  localparam int unsigned PRODUCT_W = SYM_W + GAIN_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - CMA_ERR_SHIFT + 1;

  logic signed [SQUARE_W-1:0] square_re_q;
  logic signed [SQUARE_W-1:0] square_im_q;
  logic signed [POWER_W-1:0] power;
  logic signed [GAIN_W-1:0] gain_q;
  cplx_t y_q;
  cplx_t y_qq;
  logic signed [PRODUCT_W-1:0] product_re_q;
  logic signed [PRODUCT_W-1:0] product_im_q;
  logic [3:0] valid_q;

  // SQUARES
  always_ff @(posedge clk_i) begin
    square_re_q <= y_i.re * y_i.re;
    square_im_q <= y_i.im * y_i.im;
    y_q <= y_i;
  end

  // GAIN
  assign power = POWER_W'(square_re_q) + POWER_W'(square_im_q);

  always_ff @(posedge clk_i) begin
    gain_q <= $signed({2'b00, radius_i}) - GAIN_W'(power >>> CMA_MAG_SHIFT);
    y_qq   <= y_q;
  end

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    product_re_q <= y_qq.re * gain_q;
    product_im_q <= y_qq.im * gain_q;
  end

  // ROUND AND SATURATE
  always_ff @(posedge clk_i) begin
    err_o.re <= round_sat(product_re_q);
    err_o.im <= round_sat(product_im_q);
  end

  function automatic sym_t round_sat(input logic signed [PRODUCT_W-1:0] value);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'((value + PRODUCT_W'(1 << (CMA_ERR_SHIFT - 1))) >>> CMA_ERR_SHIFT);
    if (rounded > $signed(ROUNDED_W'((1 << (ERR_W - 1)) - 1))) begin
      return {1'b0, {(ERR_W - 1) {1'b1}}};
    end else if (rounded < -$signed(ROUNDED_W'(1 << (ERR_W - 1)))) begin
      return {1'b1, {(ERR_W - 1) {1'b0}}};
    end
    return ERR_W'(rounded);
  endfunction

  // CHECKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  `PF_STATIC_ASSERT(ErrWidth, ERR_W == SYM_W, "the error shares the symbol type")
  `PF_ASSERT_KNOWN_IF(InputKnown, y_i, valid_i)
  `PF_ASSERT_KNOWN_IF(ErrKnown, err_o, valid_q[3])

endmodule
