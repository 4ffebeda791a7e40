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
    output logic [SUBS-1:0][PHASES-1:0][SUM_W-1:0] sums_o
);

  `include "pf_assert.svh"

  localparam int unsigned PRODUCT_W = SYM_W + TRIG_W + 1;
  localparam int unsigned MAG_W = DEC_W + 1;
  localparam int unsigned ERR_CAP = BPS_DIST_CAP;
  localparam int unsigned CAPPED_W = $clog2(ERR_CAP + 1);
  localparam int unsigned STEP = 256 / PHASES;  // quarter-turn step in table units

  `PF_STATIC_ASSERT(SumWidth, 2 ** SUM_W > SUB_LEN * 2 * ERR_CAP * ERR_CAP,
                    "sub-block sum overflows")
  `PF_STATIC_ASSERT(QuarterPhases, PHASES % 4 == 0, "half-turn phases map onto quarter-turn ones")

  typedef logic signed [PRODUCT_W-1:0] product_t;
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

  // QUARTER-TURN ROTATIONS
  // The rounding constant sits inside each sum, and a negated part is rounded from its own
  // negated sum, because rounding half up does not commute with negation. Only the
  // negated parts that a half-turn test phase reads are kept by synthesis.
  cplx_t [P-1:0][PHASES-1:0] rotated;
  cplx_t [P-1:0][PHASES-1:0] negated;

  for (genvar b = 0; b < PHASES; b++) begin : g_rotor
    localparam logic [LUT_W-1:0] INDEX = LUT_W'((int'(b) - int'(PHASES / 2)) * int'(STEP) + 1024);
    localparam phasor_t PHASOR = phasor(INDEX);

    for (genvar k = 0; k < P; k++) begin : g_lane
      assign rotated[k][b] = pf_derot(z_i[k], PHASOR, 1'b0);
      assign negated[k][b] = pf_derot(z_i[k], PHASOR, 1'b1);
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

  always_ff @(posedge clk_i) begin
    level_q   <= MAG_W'(level_i);
    level2_q  <= MAG_W'(level_i) <<< 1;
    level3_q  <= MAG_W'(level_i) + (MAG_W'(level_i) <<< 1);
    re_four_q <= (format_i == FMT_8QAM) || (format_i == FMT_16QAM);
    im_four_q <= format_i == FMT_16QAM;
    im_zero_q <= format_i == FMT_BPSK;
  end

  // TEST VALUES
  logic half;
  cplx_t [P-1:0][PHASES-1:0] test_q;
  cerr_t [P-1:0][PHASES-1:0] err_q;

  assign half = (format_i == FMT_BPSK) || (format_i == FMT_8QAM);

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

  // SUB-BLOCK SUMS
  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < SUBS; j++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        logic [SUM_W-1:0] sum;
        sum = '0;
        for (int unsigned k = j * SUB_LEN; k < (j + 1) * SUB_LEN; k++) begin
          sum = sum + SUM_W'(err_q[k][b].re * err_q[k][b].re) + SUM_W'(err_q[k][b].im * err_q[k][b].im);
        end
        sums_o[j][b] <= sum;
      end
    end
  end

  // FUNCTIONS
  // derot(z), or each part of it rounded from the negated sum
  function automatic cplx_t pf_derot(input cplx_t z, input phasor_t rotor, input logic negate);
    product_t re;
    product_t im;
    cplx_t result;
    if (negate) begin
      re = ROUND_HALF - PRODUCT_W'(z.re * rotor.cosine) - PRODUCT_W'(z.im * rotor.sine);
      im = ROUND_HALF - PRODUCT_W'(z.im * rotor.cosine) + PRODUCT_W'(z.re * rotor.sine);
    end else begin
      re = ROUND_HALF + PRODUCT_W'(z.re * rotor.cosine) + PRODUCT_W'(z.im * rotor.sine);
      im = ROUND_HALF + PRODUCT_W'(z.im * rotor.cosine) - PRODUCT_W'(z.re * rotor.sine);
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

  // CHECKS
  `PF_ASSERT_NEVER_AT(SumRange, !$isunknown(sums_o)
                      && (32'(sums_o[0][0]) > SUB_LEN * 2 * ERR_CAP * ERR_CAP), clk_i, 1'b0)

endmodule
