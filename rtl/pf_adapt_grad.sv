// Forms the gradient products of one filter and sums them over the adapted symbols of a block.

`include "pf_assert.svh"

module pf_adapt_grad
  import pf_pkg::*;
#(
    // Derived; do not override.
    parameter int unsigned CONTRIB_W = ERR_W + SAMPLE_W + $clog2(2 * ADAPT_SYMS)
) (
    input logic clk_i,
    // errors of the output polarization
    input cplx_t [ADAPT_SYMS-1:0] err_ring_i,
    input cplx_t [ADAPT_SYMS-1:0] err_dd_i,
    input logic dd_i,  // take the decision-directed error
    input logic zero_i,  // take no error
    input csample_t [ADAPT_SYMS-1:0][TAPS-1:0] window_i,  // input polarization
    output logic [TAPS-1:0][CONTRIB_W-1:0] contrib_re_o,  // two cycles after the errors
    output logic [TAPS-1:0][CONTRIB_W-1:0] contrib_im_o
);

  localparam int unsigned PRODUCT_W = ERR_W + SAMPLE_W;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CONTRIB_W-1:0] contrib_t;

  // ERROR CHOICE
  cplx_t [ADAPT_SYMS-1:0] err;

  always_comb begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      err[s] = dd_i ? err_dd_i[s] : err_ring_i[s];
      if (zero_i) begin
        err[s] = '0;
      end
    end
  end

  // OPERANDS
  // Each filter keeps its own copy of its error and window registers, so
  // that the products start at a register inside the module.
  cplx_t [ADAPT_SYMS-1:0] err_q;
  csample_t [ADAPT_SYMS-1:0][TAPS-1:0] window_q;

  always_ff @(posedge clk_i) begin
    err_q    <= err;
    window_q <= window_i;
  end

  // GRADIENT PRODUCTS
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_rr_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ii_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ir_q;
  product_t [ADAPT_SYMS-1:0][TAPS-1:0] prod_ri_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ADAPT_SYMS; s++) begin
      for (int t = 0; t < TAPS; t++) begin
        prod_rr_q[s][t] <= err_q[s].re * window_q[s][t].re;
        prod_ii_q[s][t] <= err_q[s].im * window_q[s][t].im;
        prod_ir_q[s][t] <= err_q[s].im * window_q[s][t].re;
        prod_ri_q[s][t] <= err_q[s].re * window_q[s][t].im;
      end
    end
  end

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
        sum_re = sum_re + CONTRIB_W'(prod_rr_q[s][t]) + CONTRIB_W'(prod_ii_q[s][t]);
        sum_im = sum_im + CONTRIB_W'(prod_ir_q[s][t]) - CONTRIB_W'(prod_ri_q[s][t]);
      end
      contrib_re[t] = sum_re;
      contrib_im[t] = sum_im;
    end
  end

  assign contrib_re_o = contrib_re;
  assign contrib_im_o = contrib_im;

  // CHECKS
  `PF_STATIC_ASSERT(ContribFits, CONTRIB_W == PRODUCT_W + $clog2(2 * ADAPT_SYMS),
                    "contribution width overridden")

endmodule
