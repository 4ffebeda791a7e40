// Test-phase rotations, decision distances and sub-block sums of one polarization.
module pf_bps_dist
  import pf_pkg::*;
  import pf_trig_pkg::*;
#(
    parameter int unsigned SUM_W = 14
) (
    input logic clk_i,
    input pol_syms_t z_i,
    input pf_format_e format_i,
    input logic [LEVEL_W-1:0] level_i,
    output logic [SUBS-1:0][PHASES-1:0][SUM_W-1:0] sums_o,
    output bps_pairs_t [SUBS-1:0][PHASES-1:0] pairs_o,
    output logic [SUBS-1:0][PHASES-1:0][BPS_INNER_W-1:0] inner_o
);

  `include "pf_assert.svh"

  localparam int unsigned PRODUCT_W = SYM_W + TRIG_W + 1;
  localparam int unsigned PART_W = SYM_W + TRIG_W;  // one symbol part times one phasor part
  localparam int unsigned ANGLES = PHASES / 2 + 1;  // test phase angles up to the sign
  localparam int unsigned MULTIPLE_W = SYM_W + 3;  // up to 7 times a symbol part
  localparam int unsigned DIGITS = TRIG_W / 4 + 1;  // radix-16 digits of a phasor part
  localparam int unsigned MAG_W = DEC_W + 1;
  localparam int unsigned ERR_CAP = BPS_DIST_CAP;
  localparam int unsigned CAPPED_W = $clog2(ERR_CAP + 1);
  localparam int unsigned STEP = 256 / PHASES;  // quarter-turn step in table units

  `PF_STATIC_ASSERT(SumWidth, 2 ** SUM_W > SUB_LEN * 2 * ERR_CAP * ERR_CAP,
                    "sub-block sum overflows")
  `PF_STATIC_ASSERT(QuarterPhases, PHASES % 4 == 0, "half-turn phases map onto quarter-turn ones")

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [4:0] digit_t;  // -8 to 8
  typedef digit_t [DIGITS-1:0] digits_t;
  localparam product_t ROUND_HALF = PRODUCT_W'(2 ** (TRIG_SHIFT - 1));

  typedef logic signed [MAG_W-1:0] mag_t;
  typedef logic [CAPPED_W-1:0] err_t;
  typedef struct packed {
    err_t im;
    err_t re;
  } cerr_t;

  // Source of each half-turn test value: the quarter-turn rotation of test phase SOURCE,
  // turned by a further quarter turn where the angle leaves the quarter-turn range.
  typedef enum logic [1:0] {
    TURN_NONE  = 2'd0,
    TURN_PLUS  = 2'd1,  // index + 256: (im, -re)
    TURN_MINUS = 2'd2   // index - 256: (-im, re)
  } turn_e;

  function automatic int unsigned pf_half_source(input int unsigned b);
    if (b < PHASES / 4) return 2 * b + PHASES / 2;
    if (b < 3 * PHASES / 4) return 2 * b - PHASES / 2;
    return 2 * b - 3 * PHASES / 2;
  endfunction

  function automatic turn_e pf_half_turn(input int unsigned b);
    if (b < PHASES / 4) return TURN_MINUS;
    if (b < 3 * PHASES / 4) return TURN_NONE;
    return TURN_PLUS;
  endfunction

  // MULTIPLES
  // The inputs are registered as z, 3z, 5z and 7z. Every product with a phasor part is then a
  // sum of at most DIGITS shifted multiples, by the radix-16 digits of the constant, and no
  // input bit drives every product. The plain products from one input register missed the
  // clock on that fan-out.
  typedef logic signed [MULTIPLE_W-1:0] multiple_t;
  typedef struct packed {
    multiple_t times7;
    multiple_t times5;
    multiple_t times3;
    multiple_t times1;
  } multiples_t;

  typedef struct packed {
    multiples_t im;
    multiples_t re;
  } cmultiples_t;

  cmultiples_t [P-1:0] multiples_q;
  pf_format_e [2:1] format_q;
  logic [2:1][LEVEL_W-1:0] level_in_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      multiples_q[k].re <= pf_multiples(z_i[k].re);
      multiples_q[k].im <= pf_multiples(z_i[k].im);
    end
    format_q[1]   <= format_i;
    level_in_q[1] <= level_i;
    format_q[2]   <= format_q[1];
    level_in_q[2] <= level_in_q[1];
  end

  // PRODUCTS
  // Test phases b and PHASES - b turn by opposite angles, so they share their products
  // with the phasor parts, and the sign of the sine is applied in the sum.
  typedef logic signed [PART_W-1:0] part_t;
  typedef struct packed {
    part_t re_sin;
    part_t im_sin;
    part_t re_cos;
    part_t im_cos;
  } angle_products_t;

  angle_products_t [P-1:0][ANGLES-1:0] product_q;

  for (genvar a = 0; a < ANGLES; a++) begin : g_angle
    localparam phasor_t PHASOR = phasor(LUT_W'(a * STEP));
    localparam digits_t COS_DIGITS = pf_digits(int'(PHASOR.cosine));
    localparam digits_t SIN_DIGITS = pf_digits(int'(PHASOR.sine));

    `PF_STATIC_ASSERT(DigitsExact, pf_digits_value(COS_DIGITS
                      ) == int'(PHASOR.cosine) && pf_digits_value(SIN_DIGITS) == int'(PHASOR.sine),
                      "digits lose the phasor")

    for (genvar k = 0; k < P; k++) begin : g_lane
      always_ff @(posedge clk_i) begin
        product_q[k][a].re_cos <= pf_times(multiples_q[k].re, COS_DIGITS);
        product_q[k][a].im_cos <= pf_times(multiples_q[k].im, COS_DIGITS);
        product_q[k][a].re_sin <= pf_times(multiples_q[k].re, SIN_DIGITS);
        product_q[k][a].im_sin <= pf_times(multiples_q[k].im, SIN_DIGITS);
      end
    end
  end

  // QUARTER-TURN ROTATIONS
  // The rounding constant sits inside each sum, and a negated part is rounded from its own
  // negated sum, because rounding half up does not commute with negation. Only the
  // negated parts that a half-turn test phase reads are kept by synthesis.
  cplx_t [P-1:0][PHASES-1:0] rotated;
  cplx_t [P-1:0][PHASES-1:0] negated;

  for (genvar b = 0; b < PHASES; b++) begin : g_rotor
    localparam int unsigned ANGLE = (b < PHASES / 2) ? PHASES / 2 - b : b - PHASES / 2;
    localparam bit BELOW = b < PHASES / 2;  // negative angle, negative sine

    for (genvar k = 0; k < P; k++) begin : g_lane
      assign rotated[k][b] = pf_derot(product_q[k][ANGLE], BELOW, 1'b0);
      assign negated[k][b] = pf_derot(product_q[k][ANGLE], BELOW, 1'b1);
    end
  end

  // DECISION LEVELS
  // The decision has the sign of the value, so |x - d(x)| is ||x| - m| for the decision's
  // magnitude m (L, 3L, or 0 for the DP-BPSK imaginary part). The levels are registered
  // with the test values.
  mag_t level_q;
  mag_t level2_q;
  mag_t level3_q;
  logic re_four_q;
  logic im_four_q;
  logic im_zero_q;
  logic eight_qam_q;
  logic level_zero_q;

  always_ff @(posedge clk_i) begin
    level_q <= MAG_W'(level_in_q[2]);
    level2_q <= MAG_W'(level_in_q[2]) <<< 1;
    level3_q <= MAG_W'(level_in_q[2]) + (MAG_W'(level_in_q[2]) <<< 1);
    re_four_q <= (format_q[2] == FMT_8QAM) || (format_q[2] == FMT_16QAM);
    im_four_q <= format_q[2] == FMT_16QAM;
    im_zero_q <= format_q[2] == FMT_BPSK;
    eight_qam_q <= format_q[2] == FMT_8QAM;
    level_zero_q <= level_in_q[2] == '0;
  end

  // TEST VALUES
  logic half;
  cplx_t [P-1:0][PHASES-1:0] test_q;
  cerr_t [P-1:0][PHASES-1:0] err_q;

  assign half = (format_q[2] == FMT_BPSK) || (format_q[2] == FMT_8QAM);

  for (genvar b = 0; b < PHASES; b++) begin : g_phase
    localparam int unsigned SOURCE = pf_half_source(b);
    localparam turn_e TURN = pf_half_turn(b);

    for (genvar k = 0; k < P; k++) begin : g_lane
      cplx_t turned;

      always_comb begin
        unique case (TURN)
          TURN_PLUS: turned = '{re: rotated[k][SOURCE].im, im: negated[k][SOURCE].re};
          TURN_MINUS: turned = '{re: negated[k][SOURCE].im, im: rotated[k][SOURCE].re};
          default: turned = rotated[k][SOURCE];
        endcase
      end

      always_ff @(posedge clk_i) begin
        test_q[k][b] <= half ? turned : rotated[k][b];
      end

      always_ff @(posedge clk_i) begin
        err_q[k][b].re <= pf_error(test_q[k][b].re, re_four_q, 1'b0);
        err_q[k][b].im <= pf_error(test_q[k][b].im, im_four_q, im_zero_q);
      end
    end
  end

  // OUTER PAIRS AND INNER COUNTS
  // The pair flags and inner counts are taken from the test values beside the distances and
  // wait one stage for the sums.
  bps_pairs_t [SUBS-1:0][PHASES-1:0] pairs_q;
  logic [SUBS-1:0][PHASES-1:0][BPS_INNER_W-1:0] inner_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < SUBS; j++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        bps_pairs_t pairs;
        logic [BPS_INNER_W-1:0] inner;
        pairs = '0;
        inner = '0;
        for (int unsigned k = j * SUB_LEN; k < (j + 1) * SUB_LEN; k++) begin
          pairs = pairs | pf_pairs(test_q[k][b]);
          inner = inner + BPS_INNER_W'(pf_inner(test_q[k][b].re));
        end
        pairs_q[j][b] <= pairs;
        inner_q[j][b] <= inner;
      end
    end
  end

  // SUB-BLOCK SUMS
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < SUBS; j++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        logic [SUM_W-1:0] sum;
        sum = '0;
        for (int unsigned k = j * SUB_LEN; k < (j + 1) * SUB_LEN; k++) begin
          sum = sum + SUM_W'(err_q[k][b].re * err_q[k][b].re) + SUM_W'(err_q[k][b].im * err_q[k][b].im);
        end
        sums_o[j][b]  <= sum;
        pairs_o[j][b] <= pairs_q[j][b];
        inner_o[j][b] <= inner_q[j][b];
      end
    end
  end

  // FUNCTIONS
  function automatic multiples_t pf_multiples(input sym_t value);
    multiples_t result;
    result.times1 = MULTIPLE_W'(value);
    result.times3 = MULTIPLE_W'(value) + (MULTIPLE_W'(value) <<< 1);
    result.times5 = MULTIPLE_W'(value) + (MULTIPLE_W'(value) <<< 2);
    result.times7 = (MULTIPLE_W'(value) <<< 3) - MULTIPLE_W'(value);
    return result;
  endfunction

  // Radix-16 digits of a constant, each from -8 to 7, lowest first
  function automatic digits_t pf_digits(input int value);
    int rest;
    int digit;
    digits_t digits;
    rest = value;
    for (int k = 0; k < DIGITS; k++) begin
      digit = rest & 15;
      rest  = rest >>> 4;
      if (digit >= 8) begin
        digit = digit - 16;
        rest  = rest + 1;
      end
      digits[k] = 5'(digit);
    end
    return digits;
  endfunction

  function automatic int pf_digits_value(input digits_t digits);
    int value;
    value = 0;
    for (int k = 0; k < DIGITS; k++) begin
      value = value + (int'(digits[k]) <<< (4 * k));
    end
    return value;
  endfunction

  // value * constant from the multiples of value and the digits of the constant
  function automatic part_t pf_times(input multiples_t value, input digits_t digits);
    part_t sum;
    sum = '0;
    for (int k = 0; k < DIGITS; k++) begin
      digit_t digit;
      part_t  term;
      digit = digits[k];
      unique case ((digit < 0) ? -digit : digit)
        5'sd0:   term = '0;
        5'sd1:   term = PART_W'(value.times1);
        5'sd2:   term = PART_W'(value.times1) <<< 1;
        5'sd3:   term = PART_W'(value.times3);
        5'sd4:   term = PART_W'(value.times1) <<< 2;
        5'sd5:   term = PART_W'(value.times5);
        5'sd6:   term = PART_W'(value.times3) <<< 1;
        5'sd7:   term = PART_W'(value.times7);
        default: term = PART_W'(value.times1) <<< 3;
      endcase
      if (digit < 0) begin
        sum = sum - (term <<< (4 * k));
      end else begin
        sum = sum + (term <<< (4 * k));
      end
    end
    return sum;
  endfunction

  // derot(z), or each part of it rounded from the negated sum, from the products with the
  // phasor of the angle's magnitude
  function automatic cplx_t pf_derot(input angle_products_t z, input logic below,
                                     input logic negate);
    product_t re_sin;
    product_t im_sin;
    product_t re;
    product_t im;
    cplx_t result;
    re_sin = below ? -PRODUCT_W'(z.re_sin) : PRODUCT_W'(z.re_sin);
    im_sin = below ? -PRODUCT_W'(z.im_sin) : PRODUCT_W'(z.im_sin);
    if (negate) begin
      re = ROUND_HALF - PRODUCT_W'(z.re_cos) - im_sin;
      im = ROUND_HALF - PRODUCT_W'(z.im_cos) + re_sin;
    end else begin
      re = ROUND_HALF + PRODUCT_W'(z.re_cos) + im_sin;
      im = ROUND_HALF + PRODUCT_W'(z.im_cos) - re_sin;
    end
    result.re = pf_shift_sat(re);
    result.im = pf_shift_sat(im);
    return result;
  endfunction

  function automatic sym_t pf_shift_sat(input product_t value);
    product_t shifted;
    shifted = value >>> TRIG_SHIFT;
    if (shifted > PRODUCT_W'(2 ** (SYM_W - 1) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (shifted < -PRODUCT_W'(2 ** (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return SYM_W'(shifted);
  endfunction

  // min(||value| - m| >> 3, 31). Each difference is one add of the ones' complement of
  // the value, with its sign as carry-in, and both signs of it are formed side by side.
  function automatic err_t pf_error(input sym_t value, input logic four, input logic zero);
    logic negative;
    mag_t ones;
    mag_t magnitude;
    mag_t near_up;
    mag_t near_down;
    mag_t far_up;
    mag_t far_down;
    mag_t outer_margin;
    mag_t diff;
    negative = value < 0;
    ones = MAG_W'(value ^ {SYM_W{negative}});
    magnitude = ones + mag_t'(negative);
    near_up = ones - level_q + mag_t'(negative);
    near_down = level_q + ~ones + mag_t'(!negative);
    far_up = ones - level3_q + mag_t'(negative);
    far_down = level3_q + ~ones + mag_t'(!negative);
    outer_margin = level2_q + ~ones + mag_t'(!negative);
    if (zero) begin
      diff = magnitude;
    end else if (four && outer_margin < 0) begin
      diff = (far_up >= 0) ? far_up : far_down;
    end else begin
      diff = (near_up >= 0) ? near_up : near_down;
    end
    return (diff >= mag_t'((ERR_CAP + 1) << BPS_DIST_SHIFT)) ? err_t'(ERR_CAP) : err_t'(diff >>> BPS_DIST_SHIFT);
  endfunction

  // |re| above 2L, where the decision's real part is 3L
  function automatic logic pf_outer(input sym_t re);
    logic negative;
    mag_t ones;
    mag_t outer_margin;
    negative = re < 0;
    ones = MAG_W'(re ^ {SYM_W{negative}});
    outer_margin = level2_q + ~ones + mag_t'(!negative);
    return outer_margin < 0;
  endfunction

  // DP-8-QAM pairs of a test value: an outer decision is pair A when the signs of its parts
  // agree. A zero level decides every point as (0, 0), which counts as pair A.
  function automatic bps_pairs_t pf_pairs(input cplx_t value);
    logic negative;
    logic outer;
    logic differ;
    bps_pairs_t pairs;
    negative = value.re < 0;
    outer = eight_qam_q && (level_zero_q || pf_outer(value.re));
    differ = !level_zero_q && (negative != (value.im < 0));
    pairs.pair_b = outer && differ;
    pairs.pair_a = outer && !differ;
    return pairs;
  endfunction

  // DP-8-QAM inner decision of a test value (|re| at most 2L). A zero level decides every
  // point as (0, 0), which is inner as well as outer.
  function automatic logic pf_inner(input sym_t re);
    return eight_qam_q && (level_zero_q || !pf_outer(re));
  endfunction

  // CHECKS
  `PF_ASSERT_NEVER_AT(SumRange, !$isunknown(sums_o)
                      && (32'(sums_o[0][0]) > SUB_LEN * 2 * ERR_CAP * ERR_CAP), clk_i, 1'b0)

endmodule
