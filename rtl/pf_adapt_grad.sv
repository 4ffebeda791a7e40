// Forms the gradient products of one filter and sums them over the adapted symbols of a block.

`include "pf_assert.svh"

module pf_adapt_grad
  import pf_pkg::*;
#(
    parameter bit INVERT = 1'b0,  // hold the window registers complemented
    // Derived; do not override.
    parameter int unsigned CONTRIB_W = CMA_ERR_W + SAMPLE_W + $clog2(2 * ADAPT_SYMS)
) (
    input logic clk_i,
    // errors of the output polarization
    input cerr_t [ADAPT_SYMS-1:0] err_ring_i,
    input cplx_t [ADAPT_SYMS-1:0] err_dd_i,
    input logic dd_i,  // take the decision-directed error
    input logic zero_i,  // take no error
    input csample_t [ADAPT_SYMS-1:0][TAPS-1:0] window_i,  // input polarization
    output logic [TAPS-1:0][CONTRIB_W-1:0] contrib_re_o,  // two cycles after the errors
    output logic [TAPS-1:0][CONTRIB_W-1:0] contrib_im_o
);

  localparam int unsigned PRODUCT_W = CMA_ERR_W + SAMPLE_W;
  localparam int unsigned LOW_W = CMA_ERR_W / 2;  // low error piece, unsigned
  localparam int unsigned HIGH_W = CMA_ERR_W - LOW_W;

  typedef logic signed [CONTRIB_W-1:0] contrib_t;
  typedef struct packed {
    logic signed [HIGH_W+SAMPLE_W-1:0] high;
    logic signed [LOW_W+SAMPLE_W:0]    low;
  } product_t;

  // ERROR CHOICE
  // The decision-directed error is sign-extended to the ring error's width.
  cerr_t [ADAPT_SYMS-1:0] err_dd;
  cerr_t [ADAPT_SYMS-1:0] err;

  always_comb begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      err_dd[s].re = CMA_ERR_W'(err_dd_i[s].re);
      err_dd[s].im = CMA_ERR_W'(err_dd_i[s].im);
      err[s] = dd_i ? err_dd[s] : err_ring_i[s];
      if (zero_i) begin
        err[s] = '0;
      end
    end
  end

  // OPERANDS
  // Each filter keeps its own error and window registers, so that the
  // products start at a register inside the module. The window is held twice,
  // once for the products with err.re and once for those with err.im, so that
  // each register drives half the products. Synthesis joins equal registers,
  // even those of the other filter of the same input, so each copy is cleared
  // while its own error part is zero. That leaves its products at zero and
  // makes every copy depend on its own filter's error. The two filters of one
  // input also hold the window with opposite polarity (INVERT).
  localparam int unsigned PARTS = 2;  // error parts, each with a window copy
  localparam int unsigned PART_RE = 0;
  localparam int unsigned PART_IM = 1;

  typedef csample_t [ADAPT_SYMS-1:0][TAPS-1:0] window_t;

  cerr_t [ADAPT_SYMS-1:0] err_q;
  window_t [PARTS-1:0] window_cleared;  // by error part
  window_t [PARTS-1:0] window_q;
  window_t [PARTS-1:0] window;

  always_comb begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      window_cleared[PART_RE][s] = (err[s].re == '0) ? '0 : window_i[s];
      window_cleared[PART_IM][s] = (err[s].im == '0) ? '0 : window_i[s];
    end
  end

  always_ff @(posedge clk_i) begin
    err_q    <= err;
    window_q <= INVERT ? ~window_cleared : window_cleared;
  end

  assign window = INVERT ? ~window_q : window_q;

  // GRADIENT PRODUCTS
  // Each product is formed as two halves of the error, unsigned below the
  // top one, and the halves are added with the sum over the lanes. A whole
  // 16 by 8-bit product behind the fanout of the error missed the clock.
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_rr_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ii_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ir_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ri_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      for (int t = 0; t < TAPS; t++) begin
        prod_rr_q[s][t] <= split_product(err_q[s].re, window[PART_RE][s][t].re);
        prod_ri_q[s][t] <= split_product(err_q[s].re, window[PART_RE][s][t].im);
        prod_ii_q[s][t] <= split_product(err_q[s].im, window[PART_IM][s][t].im);
        prod_ir_q[s][t] <= split_product(err_q[s].im, window[PART_IM][s][t].re);
      end
    end
  end

  function automatic product_t split_product(input logic signed [CMA_ERR_W-1:0] value,
                                             input sample_t sample);
    product_t result;
    result.low  = $signed({1'b0, value[LOW_W-1:0]}) * sample;
    result.high = $signed(value[CMA_ERR_W-1:LOW_W]) * sample;
    return result;
  endfunction

  function automatic contrib_t join_product(input product_t product);
    return (CONTRIB_W'(product.high) <<< LOW_W) + CONTRIB_W'(product.low);
  endfunction

  // BLOCK CONTRIBUTION
  contrib_t [TAPS-1:0] contrib_re;
  contrib_t [TAPS-1:0] contrib_im;

  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      contrib_t sum_re;
      contrib_t sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int s = 0; s < ADAPT_SYMS; s++) begin
        sum_re = sum_re + join_product(prod_rr_q[s][t]) + join_product(prod_ii_q[s][t]);
        sum_im = sum_im + join_product(prod_ir_q[s][t]) - join_product(prod_ri_q[s][t]);
      end
      contrib_re[t] = sum_re;
      contrib_im[t] = sum_im;
    end
  end

  assign contrib_re_o = contrib_re;
  assign contrib_im_o = contrib_im;

  // CHECKS
  `PF_STATIC_ASSERT(DdNarrower, ERR_W <= CMA_ERR_W,
                    "decision-directed error wider than the ring error")
  `PF_STATIC_ASSERT(ProductSplit,
                    HIGH_W + LOW_W == CMA_ERR_W && HIGH_W + SAMPLE_W + LOW_W == PRODUCT_W,
                    "the error halves do not rebuild the product")
  `PF_STATIC_ASSERT(ContribFits, CONTRIB_W == PRODUCT_W + $clog2(2 * ADAPT_SYMS),
                    "contribution width overridden")

endmodule
