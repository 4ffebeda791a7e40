// Test-phase rotations, decision distances and sub-block sums of one polarization.
module pf_bps_dist
  import pf_pkg::*;
  import pf_trig_pkg::*;
#(
    parameter int unsigned SUM_W = 14
) (
    input logic clk_i,
    input pol_syms_t z_i,
    input logic [LEVEL_W-1:0] level_i,
    output logic [SUBS-1:0][PHASES-1:0][SUM_W-1:0] sums_o
);

  `include "pf_assert.svh"

  localparam int unsigned PRODUCT_W = SYM_W + TRIG_W + 1;
  localparam int unsigned DIFF_W = DEC_W + 1;
  localparam int unsigned ERR_CAP = BPS_DIST_CAP;
  localparam int unsigned CAPPED_W = $clog2(ERR_CAP + 1);
  localparam int unsigned STEP = 256 / PHASES;  // table units between test phases

  `PF_STATIC_ASSERT(SumWidth, 2 ** SUM_W > SUB_LEN * 2 * ERR_CAP * ERR_CAP,
                    "sub-block sum overflows")

  typedef logic [CAPPED_W-1:0] err_t;
  typedef struct packed {
    err_t im;
    err_t re;
  } cerr_t;

  cplx_t [P-1:0][PHASES-1:0] test_q;
  cerr_t [P-1:0][PHASES-1:0] err_q;
  logic [LEVEL_W-1:0] level_q;

  // TEST PHASES
  for (genvar b = 0; b < PHASES; b++) begin : g_phase
    localparam logic [LUT_W-1:0] INDEX = LUT_W'((int'(b) - int'(PHASES / 2)) * int'(STEP) + 1024);
    localparam phasor_t PHASOR = phasor(INDEX);

    for (genvar k = 0; k < P; k++) begin : g_lane
      cdec_t decision;

      always_ff @(posedge clk_i) begin
        test_q[k][b] <= pf_derot(z_i[k], PHASOR);
      end

      pf_bps_decide u_decide (
          .value_i   (test_q[k][b]),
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
    level_q <= level_i;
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
  function automatic cplx_t pf_derot(input cplx_t z, input phasor_t rotor);
    logic signed [PRODUCT_W-1:0] re;
    logic signed [PRODUCT_W-1:0] im;
    cplx_t result;
    re = PRODUCT_W'(z.re * rotor.cosine) + PRODUCT_W'(z.im * rotor.sine);
    im = PRODUCT_W'(z.im * rotor.cosine) - PRODUCT_W'(z.re * rotor.sine);
    result.re = pf_round_sat(re);
    result.im = pf_round_sat(im);
    return result;
  endfunction

  function automatic sym_t pf_round_sat(input logic signed [PRODUCT_W-1:0] value);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (value + PRODUCT_W'(2 ** (TRIG_SHIFT - 1))) >>> TRIG_SHIFT;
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
