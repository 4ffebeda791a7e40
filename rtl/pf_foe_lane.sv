// Frequency statistic term of one symbol for both polarizations.
module pf_foe_lane
  import pf_pkg::*;
(
    input  logic                    clk_i,
    input  pf_format_e              v_format_i,      // format of each stage that uses it
    input  pf_format_e              w_format_i,
    input  pf_format_e              mask_format_i,
    input  pf_format_e              q_format_i,
    input  foe_factor_t  [POLS-1:0] y_i,
    input  foe_earlier_t [POLS-1:0] earlier_i,       // the symbol before, beside y_i
    input  logic         [POLS-1:0] ring_i,          // inner or outer ring, three cycles after y_i
    input  logic         [POLS-1:0] earlier_ring_i,
    output cplx_t        [POLS-1:0] q_o              // six cycles after y_i
);

  `include "pf_assert.svh"

  localparam int unsigned MUL_W = 2 * SYM_W;
  localparam int unsigned PIECE_W = 4;  // unsigned low pieces of a split factor
  localparam int unsigned PRODUCT_W = 2 * SYM_W + 1;
  localparam int unsigned FOE_V_WIDE_SHIFT = 8;  // DP-16-QAM
  localparam int unsigned FOE_INNER_PAIR_LOG2 = 19;  // twice |v|^2 of two inner points at level 128
  localparam int unsigned FOE_SQ_WIDE_SHIFT = 11;  // DP-16-QAM

  // Every product is registered alone, and the next stage adds the products of a component
  // with the rounding constant, then shifts and saturates. The first product takes three
  // multiplies, each cut into three at its sum or difference factor, because four whole
  // multiplies from the input registers missed the clock. DP-8-QAM keeps q only where |v|^2
  // shows two inner points, because the outer ring has no common fourth power. DP-16-QAM keeps
  // q only where both points sit on the inner or the outer ring, whose phases are odd
  // multiples of 45 degrees.
  typedef logic signed [MUL_W-1:0] mul_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef struct packed {
    product_t im;
    product_t re;
  } cproduct_t;
  typedef struct packed {
    logic signed [SYM_W+SYM_W-2*PIECE_W:0] high;
    logic signed [SYM_W+PIECE_W:0] middle;
    logic signed [SYM_W+PIECE_W:0] low;
  } split_t;
  typedef struct packed {
    split_t e_re_y_sum;   // e.re * (y.re + y.im)
    split_t y_re_e_sum;   // y.re * (e.re + e.im)
    split_t y_im_e_diff;  // y.im * (e.re - e.im)
  } conj_terms_t;
  typedef struct packed {
    mul_t re_re;
    mul_t im_im;
    mul_t re_im;
  } square_terms_t;

  logic v_wide;
  logic w_wide;
  logic w_pair;
  logic q_inner_only;
  logic q_rings_only;
  logic q_wide;
  conj_terms_t [POLS-1:0] v_terms_q;
  cplx_t [POLS-1:0] v_q;
  square_terms_t [POLS-1:0] w_terms_q;
  cplx_t [POLS-1:0] v_late_q;
  cplx_t [POLS-1:0] w_next;
  cplx_t [POLS-1:0] w_q;
  logic [POLS-1:0] outer_q;  // |v|^2 at or above the inner-pair bound
  logic [POLS-1:0] pair_kept_q;  // both points on the inner or the outer ring
  square_terms_t [POLS-1:0] q_terms_q;
  cplx_t [POLS-1:0] q_q;

  assign v_wide = v_format_i == FMT_16QAM;
  assign w_wide = w_format_i == FMT_16QAM;
  assign w_pair = w_format_i == FMT_BPSK;
  assign q_inner_only = mask_format_i == FMT_8QAM;
  assign q_rings_only = mask_format_i == FMT_16QAM;
  assign q_wide = q_format_i == FMT_16QAM;

  // POWERS
  always_ff @(posedge clk_i) begin
    for (int unsigned o = 0; o < POLS; o++) begin
      v_terms_q[o] <= pf_conj_terms(y_i[o].value, y_i[o].sum, earlier_i[o]);
      v_q[o] <= pf_round_cplx(pf_conj_sum(v_terms_q[o]), v_wide, FOE_V_SHIFT, FOE_V_WIDE_SHIFT);
      w_terms_q[o] <= pf_square_terms(v_q[o]);
      v_late_q[o] <= v_q[o];
      w_q[o] <= w_next[o];
      outer_q[o] <= pf_outer_pair(w_terms_q[o].re_re, w_terms_q[o].im_im);
      pair_kept_q[o] <= ring_i[o] && earlier_ring_i[o];
      if ((q_inner_only && outer_q[o]) || (q_rings_only && !pair_kept_q[o])) begin
        q_terms_q[o] <= '0;
      end else begin
        q_terms_q[o] <= pf_square_terms(w_q[o]);
      end
      q_q[o] <= pf_round_cplx(pf_square_sum(q_terms_q[o]), q_wide, FOE_SQ_SHIFT, FOE_SQ_WIDE_SHIFT);
    end
  end

  // DP-BPSK squares the sum of both polarizations' v in the last product stage, because that
  // sum does not change when a unitary filter mixes the two streams. A CMA output that
  // mixes them has no second-power tone of its own.
  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      w_next[o] =
          pf_round_cplx(pf_square_sum(w_terms_q[o]), w_wide, FOE_SQ_SHIFT, FOE_SQ_WIDE_SHIFT);
    end
    if (w_pair) begin
      w_next[0].re = pf_sat_sum(v_late_q[0].re, v_late_q[1].re);
      w_next[0].im = pf_sat_sum(v_late_q[0].im, v_late_q[1].im);
      w_next[1] = '0;
    end
  end

  assign q_o = q_q;

  // FUNCTIONS
  // |v|^2 from the square terms, one add and a test of its high bits
  function automatic logic pf_outer_pair(input mul_t re_re, input mul_t im_im);
    logic [MUL_W:0] magnitude;
    magnitude = (MUL_W + 1)'(re_re) + (MUL_W + 1)'(im_im);
    return magnitude >= (MUL_W + 1)'(2 ** FOE_INNER_PAIR_LOG2);
  endfunction

  // a * b as the products of a with three pieces of b
  function automatic split_t pf_split_mul(input sym_t a, input foe_pair_t b);
    split_t result;
    result.high   = a * $signed(b[SYM_W:2*PIECE_W]);
    result.middle = a * $signed({1'b0, b[2*PIECE_W-1:PIECE_W]});
    result.low    = a * $signed({1'b0, b[PIECE_W-1:0]});
    return result;
  endfunction

  function automatic product_t pf_join(input split_t value);
    return (PRODUCT_W'(value.high) <<< (2 * PIECE_W)) + (PRODUCT_W'(value.middle) <<< PIECE_W)
        + PRODUCT_W'(value.low);
  endfunction

  // Products of y * conj(e) in three multiplies, and their sums:
  // re = e.re*(y.re + y.im) - y.im*(e.re - e.im), im = e.re*(y.re + y.im) - y.re*(e.re + e.im)
  function automatic conj_terms_t pf_conj_terms(input cplx_t y, input foe_pair_t y_sum,
                                                input foe_earlier_t e);
    conj_terms_t result;
    result.e_re_y_sum  = pf_split_mul(e.re, y_sum);
    result.y_re_e_sum  = pf_split_mul(y.re, e.sum);
    result.y_im_e_diff = pf_split_mul(y.im, e.diff);
    return result;
  endfunction

  function automatic cproduct_t pf_conj_sum(input conj_terms_t terms);
    cproduct_t result;
    result.re = pf_join(terms.e_re_y_sum) - pf_join(terms.y_im_e_diff);
    result.im = pf_join(terms.e_re_y_sum) - pf_join(terms.y_re_e_sum);
    return result;
  endfunction

  // Products of a * a, and their sums
  function automatic square_terms_t pf_square_terms(input cplx_t a);
    square_terms_t result;
    result.re_re = a.re * a.re;
    result.im_im = a.im * a.im;
    result.re_im = a.re * a.im;
    return result;
  endfunction

  function automatic cproduct_t pf_square_sum(input square_terms_t terms);
    cproduct_t result;
    result.re = PRODUCT_W'(terms.re_re) - PRODUCT_W'(terms.im_im);
    result.im = PRODUCT_W'(terms.re_im) <<< 1;
    return result;
  endfunction

  function automatic sym_t pf_sat_sum(input sym_t a, input sym_t b);
    logic signed [SYM_W:0] sum;
    sum = (SYM_W + 1)'(a) + (SYM_W + 1)'(b);
    if (sum[SYM_W] != sum[SYM_W-1]) begin
      return {sum[SYM_W], {(SYM_W - 1) {!sum[SYM_W]}}};
    end
    return SYM_W'(sum);
  endfunction

  function automatic cplx_t pf_round_cplx(input cproduct_t value, input logic wide,
                                          input int unsigned narrow_shift,
                                          input int unsigned wide_shift);
    cplx_t result;
    result.re = pf_round_sat(value.re, wide, narrow_shift, wide_shift);
    result.im = pf_round_sat(value.im, wide, narrow_shift, wide_shift);
    return result;
  endfunction

  // Rounded by one of two shifts and saturated to a symbol
  function automatic sym_t pf_round_sat(input product_t value, input logic wide,
                                        input int unsigned narrow_shift,
                                        input int unsigned wide_shift);
    logic signed [PRODUCT_W:0] half;
    logic signed [PRODUCT_W:0] sum;
    logic signed [PRODUCT_W:0] rounded;
    half = (PRODUCT_W + 1)'(1) <<< ((wide ? wide_shift : narrow_shift) - 1);
    sum = (PRODUCT_W + 1)'(value) + half;
    rounded = wide ? sum >>> wide_shift : sum >>> narrow_shift;
    if (rounded > (PRODUCT_W + 1)'(2 ** (SYM_W - 1) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (rounded < -(PRODUCT_W + 1)'(2 ** (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return SYM_W'(rounded);
  endfunction

  // CHECKS
  `PF_STATIC_ASSERT(TwoPolarizations, POLS == 2, "DP-BPSK sums the two polarizations' v")

endmodule
