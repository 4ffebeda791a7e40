// Nearest constellation point of a symbol, component by component.
module pf_bps_decide
  import pf_pkg::*;
(
    input cplx_t value_i,
    input pf_format_e format_i,
    input logic [LEVEL_W-1:0] level_i,
    output cdec_t decision_o
);

  `include "pf_assert.svh"

  typedef logic signed [DEC_W-1:0] dec_t;

  // LEVELS PER AXIS
  logic re_four;
  logic im_four;
  logic im_zero;

  assign re_four = (format_i == FMT_8QAM) || (format_i == FMT_16QAM);
  assign im_four = (format_i == FMT_16QAM);
  assign im_zero = (format_i == FMT_BPSK);

  // DECISIONS
  // The value is compared with +-2L and the four signed points are formed beside the
  // compare, so only a select follows it.
  dec_t level;
  dec_t level2;
  dec_t level3;

  assign level = DEC_W'(level_i);
  assign level2 = level <<< 1;
  assign level3 = level + level2;

  assign decision_o.re = pf_nearest(value_i.re, re_four, level, level2, level3);
  assign decision_o.im = im_zero ? '0 : pf_nearest(value_i.im, im_four, level, level2, level3);

  function automatic dec_t pf_nearest(input sym_t value, input logic four, input dec_t one,
                                      input dec_t two, input dec_t three);
    logic outer;
    outer = four && ((DEC_W'(value) > two) || (DEC_W'(value) < -two));
    if (value >= 0) begin
      return outer ? three : one;
    end
    return outer ? -three : -one;
  endfunction

  // CHECKS
  `PF_STATIC_ASSERT(DecisionWidth, DEC_W >= LEVEL_W + 3, "decision too narrow for 3L")

endmodule
