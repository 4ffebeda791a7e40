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
  localparam int unsigned DIFF_W = DEC_W + 1;
  localparam int unsigned ERR_CAP = BPS_DIST_CAP;
  localparam int unsigned CAPPED_W = $clog2(ERR_CAP + 1);
  localparam int unsigned STEP = 256 / PHASES;  // quarter-turn step in table units

  `PF_STATIC_ASSERT(SumWidth, 2 ** SUM_W > SUB_LEN * 2 * ERR_CAP * ERR_CAP,
                    "sub-block sum overflows")
  `PF_STATIC_ASSERT(QuarterPhases, PHASES % 4 == 0, "half-turn phases map onto quarter-turn ones")

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef struct packed {
    product_t im;
    product_t re;
  } cproduct_t;

  typedef logic [CAPPED_W-1:0] err_t;
  typedef struct packed {
    err_t im;
    err_t re;
  } cerr_t;

  // Source of each half-turn test value: the unrounded quarter-turn rotation of test
  // phase SOURCE, turned by a further quarter turn where the angle leaves its range.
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
  cproduct_t [P-1:0][PHASES-1:0] rotated;

  for (genvar b = 0; b < PHASES; b++) begin : g_rotor
    localparam logic [LUT_W-1:0] INDEX = LUT_W'((int'(b) - int'(PHASES / 2)) * int'(STEP) + 1024);
    localparam phasor_t PHASOR = phasor(INDEX);

    for (genvar k = 0; k < P; k++) begin : g_lane
      assign rotated[k][b] = pf_derot(z_i[k], PHASOR);
    end
  end

  // TEST VALUES
  logic half;
  cplx_t [P-1:0][PHASES-1:0] test_q;
  cerr_t [P-1:0][PHASES-1:0] err_q;
  pf_format_e format_q;
  logic [LEVEL_W-1:0] level_q;

  assign half = (format_i == FMT_BPSK) || (format_i == FMT_8QAM);

  for (genvar b = 0; b < PHASES; b++) begin : g_phase
    localparam int unsigned SOURCE = pf_half_source(b);
    localparam turn_e TURN = pf_half_turn(b);

    for (genvar k = 0; k < P; k++) begin : g_lane
      cproduct_t quarter;
      cproduct_t source;
      logic negate_re;
      logic negate_im;
      product_t pick_re;
      product_t pick_im;
      cdec_t decision;

      assign quarter = rotated[k][b];
      assign source = rotated[k][SOURCE];

      assign negate_re = half && (TURN == TURN_MINUS);
      assign negate_im = half && (TURN == TURN_PLUS);
      assign pick_re = !half ? quarter.re : (TURN == TURN_NONE) ? source.re : source.im;
      assign pick_im = !half ? quarter.im : (TURN == TURN_NONE) ? source.im : source.re;

      always_ff @(posedge clk_i) begin
        test_q[k][b].re <= pf_round_sat(pick_re, negate_re);
        test_q[k][b].im <= pf_round_sat(pick_im, negate_im);
      end

      pf_bps_decide u_decide (
          .value_i   (test_q[k][b]),
          .format_i  (format_q),
          .level_i   (level_q),
          .decision_o(decision)
      );

      always_ff @(posedge clk_i) begin
        err_q[k][b].re <= pf_error(test_q[k][b].re, decision.re);
        err_q[k][b].im <= pf_error(test_q[k][b].im, decision.im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    format_q <= format_i;
    level_q  <= level_i;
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
  function automatic cproduct_t pf_derot(input cplx_t z, input phasor_t rotor);
    cproduct_t result;
    result.re = PRODUCT_W'(z.re * rotor.cosine) + PRODUCT_W'(z.im * rotor.sine);
    result.im = PRODUCT_W'(z.im * rotor.cosine) - PRODUCT_W'(z.re * rotor.sine);
    return result;
  endfunction

  // rnd(value, 10) or rnd(-value, 10), saturated. The negation is folded into the rounding
  // add as ~value + 1, because rounding half up does not commute with negation.
  function automatic sym_t pf_round_sat(input product_t value, input logic negate);
    product_t rounded;
    if (negate) begin
      rounded = (~value + PRODUCT_W'(2 ** (TRIG_SHIFT - 1) + 1)) >>> TRIG_SHIFT;
    end else begin
      rounded = (value + PRODUCT_W'(2 ** (TRIG_SHIFT - 1))) >>> TRIG_SHIFT;
    end
    if (rounded > PRODUCT_W'(2 ** (SYM_W - 1) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (rounded < -PRODUCT_W'(2 ** (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return SYM_W'(rounded);
  endfunction

  // min(|value - decision| >> 3, 31)
  function automatic err_t pf_error(input sym_t value, input logic signed [DEC_W-1:0] decision);
    logic signed [DIFF_W-1:0] diff;
    logic [DIFF_W-1:0] magnitude;
    logic [DIFF_W-1:0] scaled;
    diff = DIFF_W'(value) - DIFF_W'(decision);
    magnitude = (diff < 0) ? DIFF_W'(-diff) : DIFF_W'(diff);
    scaled = magnitude >> BPS_DIST_SHIFT;
    return (scaled > DIFF_W'(ERR_CAP)) ? err_t'(ERR_CAP) : err_t'(scaled);
  endfunction

  // CHECKS
  `PF_ASSERT_NEVER_AT(SumRange, !$isunknown(sums_o)
                      && (32'(sums_o[0][0]) > SUB_LEN * 2 * ERR_CAP * ERR_CAP), clk_i, 1'b0)

endmodule
