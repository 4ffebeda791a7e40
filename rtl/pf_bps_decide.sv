// Nearest constellation point of a symbol, component by component.
module pf_bps_decide
  import pf_pkg::*;
(
    input cplx_t value_i,
    input logic [LEVEL_W-1:0] level_i,
    output cdec_t decision_o
);

  `include "pf_assert.svh"

  // Only the QPSK levels are built. A 4-level format adds its 3L choice here.
  assign decision_o.re = pf_nearest(value_i.re, level_i);
  assign decision_o.im = pf_nearest(value_i.im, level_i);

  function automatic logic signed [DEC_W-1:0] pf_nearest(input sym_t value,
                                                         input logic [LEVEL_W-1:0] level);
    logic signed [DEC_W-1:0] magnitude;
    magnitude = DEC_W'(level);
    return (value >= 0) ? magnitude : -magnitude;
  endfunction

  // CHECKS
  `PF_STATIC_ASSERT(DecisionWidth, DEC_W >= LEVEL_W + 1, "decision too narrow for the level")

endmodule
