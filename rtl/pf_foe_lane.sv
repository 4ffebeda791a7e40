// Frequency statistic term of one symbol for both polarizations.
module pf_foe_lane
  import pf_pkg::*;
(
    input  logic                    clk_i,
    input  pf_format_e              input_format_i,  // format of y_i, a cycle ahead of it
    input  pf_format_e              v_format_i,      // formats of the stages that form v, w
    input  pf_format_e              w_format_i,
    input  pf_format_e              mask_format_i,   // and the q mask
    input  logic                    pilot_i,         // pair holds a pilot, beside w_format_i
    input  foe_factor_t  [POLS-1:0] y_i,
    input  foe_earlier_t [POLS-1:0] earlier_i,       // the symbol before, beside y_i
    input  logic         [POLS-1:0] ring_i,          // inner or outer ring, three cycles after y_i
    input  logic         [POLS-1:0] earlier_ring_i,
    output cplx_t        [POLS-1:0] q_o              // six cycles after y_i
);

  `include "pf_assert.svh"

  localparam int unsigned MUL_W = 2 * SYM_W;
  localparam int unsigned PIECE_W = 4;  // unsigned low pieces of a split factor
  localparam int unsigned HALF_W = SYM_W / 2;  // unsigned low half of a split factor
  localparam int unsigned PRODUCT_W = 2 * SYM_W + 1;  // every sum below, with its rounding half
  localparam int unsigned LOW_W = PRODUCT_W / 2;  // low part of each carry-propagate add
  localparam int unsigned FOE_V_WIDE_SHIFT = 8;  // DP-16-QAM
  localparam int unsigned FOE_INNER_PAIR_LOG2 = 19;  // twice |v|^2 of two inner points at level 128
  localparam int unsigned FOE_SQ_WIDE_SHIFT = 11;  // DP-16-QAM

  // Every product is registered alone, and the next stage takes the products of a component
  // and the rounding half through carry-save rows into one carry-propagate add. Both shifts
  // of the sum are saturated side by side, and a format flag decoded a cycle ahead picks one.
  // The first product takes three multiplies, each cut into three at its sum or difference
  // factor, and re * im is registered as the products with both halves of im, because the
  // whole multiplies missed the clock. The first product's rounding half rides in the low
  // piece of the shared multiply, so its flag reaches only the final pick. DP-8-QAM keeps q
  // only where |v|^2 shows two inner points, because the outer ring has no common fourth
  // power. DP-16-QAM keeps q only where both points sit on the inner or the outer ring,
  // whose phases are odd multiples of 45 degrees. Every format drops a pair that holds a
  // pilot once the frame is locked.
  typedef logic signed [MUL_W-1:0] mul_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SYM_W+PIECE_W:0] piece_t;
  typedef logic [PRODUCT_W-LOW_W-1:0] high_t;
  typedef struct packed {
    logic signed [SYM_W+SYM_W-2*PIECE_W:0] high;
    piece_t middle;
    piece_t low;
  } split_t;
  typedef struct packed {
    split_t e_re_y_sum;   // e.re * (y.re + y.im), with the rounding half
    split_t y_re_e_sum;   // y.re * (e.re + e.im)
    split_t y_im_e_diff;  // y.im * (e.re - e.im)
  } conj_terms_t;
  typedef struct packed {
    logic signed [SYM_W+HALF_W-1:0] high;
    logic signed [SYM_W+HALF_W-1:0] low;
  } halves_t;
  typedef struct packed {
    mul_t re_re;
    mul_t im_im;
    halves_t re_im;
  } square_terms_t;
  typedef struct packed {
    product_t sum_word;
    product_t carry_word;
  } rows_t;

  pf_format_e y_format_q;
  pf_format_e v_format_q;
  logic v_wide_q;
  logic w_wide_q;
  logic w_pair_q;
  logic q_inner_only_q;
  logic q_rings_only_q;
  logic q_wide_q;
  logic q_pilot_q;
  piece_t v_half;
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

  // FORMAT FLAGS
  // Each stage takes its flags from registers decoded from the format of the stage before.
  always_ff @(posedge clk_i) begin
    y_format_q <= input_format_i;
    v_format_q <= v_format_i;
    v_wide_q <= y_format_q == FMT_16QAM;
    w_wide_q <= v_format_q == FMT_16QAM;
    w_pair_q <= v_format_q == FMT_BPSK;
    q_inner_only_q <= w_format_i == FMT_8QAM;
    q_rings_only_q <= w_format_i == FMT_16QAM;
    q_wide_q <= mask_format_i == FMT_16QAM;
    q_pilot_q <= pilot_i;
  end

  assign v_half = piece_t'(pf_half(y_format_q == FMT_16QAM, FOE_V_SHIFT, FOE_V_WIDE_SHIFT));

  // POWERS
  always_ff @(posedge clk_i) begin
    for (int unsigned o = 0; o < POLS; o++) begin
      v_terms_q[o] <= pf_conj_terms(y_i[o].value, y_i[o].sum, earlier_i[o], v_half);
      v_q[o] <= pf_conj_round(v_terms_q[o], v_wide_q);
      w_terms_q[o] <= pf_square_terms(v_q[o]);
      v_late_q[o] <= v_q[o];
      w_q[o] <= w_next[o];
      outer_q[o] <= pf_outer_pair(w_terms_q[o].re_re, w_terms_q[o].im_im);
      pair_kept_q[o] <= ring_i[o] && earlier_ring_i[o];
      if (q_pilot_q || (q_inner_only_q && outer_q[o]) || (q_rings_only_q && !pair_kept_q[o])) begin
        q_terms_q[o] <= '0;
      end else begin
        q_terms_q[o] <= pf_square_terms(w_q[o]);
      end
      q_q[o] <= pf_square_round(q_terms_q[o], q_wide_q);
    end
  end

  // DP-BPSK squares the sum of both polarizations' v in the last product stage, because that
  // sum does not change when a unitary filter mixes the two streams. A CMA output that
  // mixes them has no second-power tone of its own.
  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      w_next[o] = pf_square_round(w_terms_q[o], w_wide_q);
    end
    if (w_pair_q) begin
      w_next[0].re = pf_sat_sum(v_late_q[0].re, v_late_q[1].re);
      w_next[0].im = pf_sat_sum(v_late_q[0].im, v_late_q[1].im);
      w_next[1] = '0;
    end
  end

  assign q_o = q_q;

  // FUNCTIONS
  // a * b as the products of a with three pieces of b, the low one with an addend
  function automatic split_t pf_split_mul(input sym_t a, input foe_pair_t b, input piece_t addend);
    split_t result;
    result.high   = a * $signed(b[SYM_W:2*PIECE_W]);
    result.middle = a * $signed({1'b0, b[2*PIECE_W-1:PIECE_W]});
    result.low    = a * $signed({1'b0, b[PIECE_W-1:0]}) + addend;
    return result;
  endfunction

  // Products of y * conj(e) in three multiplies:
  // re = e.re*(y.re + y.im) - y.im*(e.re - e.im), im = e.re*(y.re + y.im) - y.re*(e.re + e.im)
  function automatic conj_terms_t pf_conj_terms(input cplx_t y, input foe_pair_t y_sum,
                                                input foe_earlier_t e, input piece_t half);
    conj_terms_t result;
    result.e_re_y_sum  = pf_split_mul(e.re, y_sum, half);
    result.y_re_e_sum  = pf_split_mul(y.re, e.sum, '0);
    result.y_im_e_diff = pf_split_mul(y.im, e.diff, '0);
    return result;
  endfunction

  // The three pieces of a product at their weights in one carry-save row, inverted for a
  // difference with its one in the free low bit of the carry row
  function automatic rows_t pf_split_rows(input split_t value, input logic negate);
    product_t high;
    product_t middle;
    product_t low;
    high   = PRODUCT_W'(value.high) <<< (2 * PIECE_W);
    middle = PRODUCT_W'(value.middle) <<< PIECE_W;
    low    = PRODUCT_W'(value.low);
    if (negate) begin
      return pf_compress(~high, ~middle, ~low, 1'b1);
    end
    return pf_compress(high, middle, low, 1'b0);
  endfunction

  // Both components of y * conj(e) stay within 2^23 in magnitude, so the sum cannot wrap. The
  // other two ones of each difference go into the free low bits of the later carry rows.
  function automatic cplx_t pf_conj_round(input conj_terms_t terms, input logic wide);
    rows_t shared;
    rows_t re_rows;
    rows_t im_rows;
    shared  = pf_split_rows(terms.e_re_y_sum, 1'b0);
    re_rows = pf_split_rows(terms.y_im_e_diff, 1'b1);
    im_rows = pf_split_rows(terms.y_re_e_sum, 1'b1);
    re_rows = pf_merge(pf_merge(shared, re_rows.sum_word), re_rows.carry_word);
    im_rows = pf_merge(pf_merge(shared, im_rows.sum_word), im_rows.carry_word);
    return pf_round(
        pf_add_rows(re_rows), pf_add_rows(im_rows), wide, FOE_V_SHIFT, FOE_V_WIDE_SHIFT
    );
  endfunction

  function automatic square_terms_t pf_square_terms(input cplx_t a);
    square_terms_t result;
    result.re_re = a.re * a.re;
    result.im_im = a.im * a.im;
    result.re_im.high = a.re * $signed(a.im[SYM_W-1:HALF_W]);
    result.re_im.low = a.re * $signed({1'b0, a.im[HALF_W-1:0]});
    return result;
  endfunction

  // re^2 - im^2 with the half in one carry-save row, the one of the difference in its free low
  // bit, and 2 re*im as its two halves and the half in another
  function automatic cplx_t pf_square_round(input square_terms_t terms, input logic wide);
    product_t half;
    product_t re_im_high;
    product_t re_im_low;
    half = pf_half(wide, FOE_SQ_SHIFT, FOE_SQ_WIDE_SHIFT);
    re_im_high = PRODUCT_W'(terms.re_im.high) <<< (HALF_W + 1);
    re_im_low = PRODUCT_W'(terms.re_im.low) <<< 1;
    return pf_round(
        pf_add_rows(
            pf_compress(PRODUCT_W'(terms.re_re), ~PRODUCT_W'(terms.im_im), half, 1'b1)
        ),
        pf_add_rows(
            pf_compress(re_im_high, re_im_low, half, 1'b0)
        ),
        wide,
        FOE_SQ_SHIFT,
        FOE_SQ_WIDE_SHIFT
    );
  endfunction

  // |v|^2 from the square terms, one add and a test of its high bits
  function automatic logic pf_outer_pair(input mul_t re_re, input mul_t im_im);
    logic [MUL_W:0] magnitude;
    magnitude = (MUL_W + 1)'(re_re) + (MUL_W + 1)'(im_im);
    return magnitude >= (MUL_W + 1)'(2 ** FOE_INNER_PAIR_LOG2);
  endfunction

  // The half of either shift as a word of two flag bits
  function automatic product_t pf_half(input logic wide, input int unsigned narrow_shift,
                                       input int unsigned wide_shift);
    return (PRODUCT_W'(wide) <<< (wide_shift - 1)) | (PRODUCT_W'(!wide) <<< (narrow_shift - 1));
  endfunction

  // One carry-save row of three words, with a bit for the free low bit of its carry word
  function automatic rows_t pf_compress(input product_t a, input product_t b, input product_t c,
                                        input logic carry_in);
    rows_t result;
    logic [PRODUCT_W-2:0] majority;
    majority          = (PRODUCT_W - 1)'((a & b) | (a & c) | (b & c));
    result.sum_word   = a ^ b ^ c;
    result.carry_word = {majority, carry_in};
    return result;
  endfunction

  // Two rows and one more word in one carry-save row, with a one in the free low bit
  function automatic rows_t pf_merge(input rows_t rows, input product_t word);
    return pf_compress(rows.sum_word, rows.carry_word, word, 1'b1);
  endfunction

  // The carry-propagate add of two rows. Its upper part is formed for both carries of the
  // lower part, the carry-in case with its own carry-save row, so that synthesis builds two
  // adders and does not derive it from the first by an increment.
  function automatic product_t pf_add_rows(input rows_t rows);
    logic [LOW_W:0] low;
    high_t high_sum;
    high_t high_carry;
    high_t high_carry0;
    high_t high_carry1;
    low = {1'b0, rows.sum_word[LOW_W-1:0]} + {1'b0, rows.carry_word[LOW_W-1:0]};
    high_sum = rows.sum_word[PRODUCT_W-1:LOW_W];
    high_carry = rows.carry_word[PRODUCT_W-1:LOW_W];
    high_carry0 = high_sum + high_carry;
    high_carry1 = (high_sum ^ high_carry ^ high_t'(1))
        + ((high_sum & high_carry | (high_sum | high_carry) & high_t'(1)) << 1);
    return {low[LOW_W] ? high_carry1 : high_carry0, low[LOW_W-1:0]};
  endfunction

  // Both shifts of a rounded sum are saturated side by side, and the flag picks one
  function automatic cplx_t pf_round(input product_t re, input product_t im, input logic wide,
                                     input int unsigned narrow_shift,
                                     input int unsigned wide_shift);
    cplx_t result;
    result.re = wide ? pf_saturate(re, wide_shift) : pf_saturate(re, narrow_shift);
    result.im = wide ? pf_saturate(im, wide_shift) : pf_saturate(im, narrow_shift);
    return result;
  endfunction

  // The result fits where every bit above it equals its sign, which needs no compare
  function automatic sym_t pf_saturate(input product_t sum, input int unsigned shift);
    product_t shifted;
    product_t high;
    shifted = sum >>> shift;
    high = shifted >>> (SYM_W - 1);
    if (high != '0 && high != '1) begin
      return {sum[PRODUCT_W-1], {(SYM_W - 1) {!sum[PRODUCT_W-1]}}};
    end
    return SYM_W'(shifted);
  endfunction

  function automatic sym_t pf_sat_sum(input sym_t a, input sym_t b);
    logic signed [SYM_W:0] sum;
    sum = (SYM_W + 1)'(a) + (SYM_W + 1)'(b);
    if (sum[SYM_W] != sum[SYM_W-1]) begin
      return {sum[SYM_W], {(SYM_W - 1) {!sum[SYM_W]}}};
    end
    return SYM_W'(sum);
  endfunction

  // CHECKS
  `PF_STATIC_ASSERT(TwoPolarizations, POLS == 2, "DP-BPSK sums the two polarizations' v")

endmodule
