// One symbol of the FFE for both output polarizations.

`include "pf_assert.svh"

module pf_ffe_lane
  import pf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,   // checks only
    input  csample_t [POLS-1:0][TAPS-1:0] window_i,  // x_i[2k + off + t]
    input  taps_t                         taps_i,
    output cplx_t    [POLS-1:0]           y_o        // LAT_FFE - 1 cycles after window_i
);

  localparam int unsigned ProdW = TAP_W + SAMPLE_W;
  localparam int unsigned TermW = ProdW + 2;  // four products
  localparam int unsigned AccW = FFE_ACC_W;
  localparam int unsigned ShiftedW = AccW - FFE_SHIFT;
  localparam int unsigned PadStages = LAT_FFE - 4;  // after the input register of pf_ffe
  localparam sym_t SymMax = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam sym_t SymMin = {1'b1, {(SYM_W - 1) {1'b0}}};
  localparam logic signed [AccW-1:0] RoundHalf = AccW'(1) << (FFE_SHIFT - 1);

  `PF_STATIC_ASSERT(g_acc_fits, TermW + $clog2(TAPS + 1) < AccW, "FFE_ACC_W too narrow")
  `PF_STATIC_ASSERT(g_latency, LAT_FFE >= 5, "input register, three logic stages and a pad")

  typedef struct packed {
    logic signed [TermW-1:0] im;
    logic signed [TermW-1:0] re;
  } term_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  function automatic logic signed [ProdW-1:0] mul(input logic signed [TAP_W-1:0] tap,
                                                  input logic signed [SAMPLE_W-1:0] sample);
    return ProdW'(tap) * ProdW'(sample);
  endfunction

  function automatic sym_t sat_sym(input logic signed [AccW-1:0] acc);
    logic signed [ShiftedW-1:0] shifted;
    shifted = ShiftedW'(acc >>> FFE_SHIFT);
    if (shifted > ShiftedW'(SymMax)) begin
      return SymMax;
    end else if (shifted < ShiftedW'(SymMin)) begin
      return SymMin;
    end
    return shifted[SYM_W-1:0];
  endfunction

  // MULTIPLY
  // Both input polarizations of one tap are summed with the products.
  term_t [POLS-1:0][TAPS-1:0] term_d;
  term_t [POLS-1:0][TAPS-1:0] term_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      for (int t = 0; t < TAPS; t++) begin
        term_d[o][t] = '0;
        for (int i = 0; i < POLS; i++) begin
          term_d[o][t].re = term_d[o][t].re + TermW'(mul(taps_i[o][i][t].re, window_i[i][t].re)) -
              TermW'(mul(taps_i[o][i][t].im, window_i[i][t].im));
          term_d[o][t].im = term_d[o][t].im + TermW'(mul(taps_i[o][i][t].re, window_i[i][t].im)) +
              TermW'(mul(taps_i[o][i][t].im, window_i[i][t].re));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
  end

  // ACCUMULATE
  // The rounding half is added in the tree, which leaves a plain shift.
  acc_t [POLS-1:0] acc_d;
  acc_t [POLS-1:0] acc_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      acc_d[o].re = RoundHalf;
      acc_d[o].im = RoundHalf;
      for (int t = 0; t < TAPS; t++) begin
        acc_d[o].re = acc_d[o].re + AccW'(term_q[o][t].re);
        acc_d[o].im = acc_d[o].im + AccW'(term_q[o][t].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  // ROUND AND SATURATE
  cplx_t [POLS-1:0] y_d;
  cplx_t [PadStages:0][POLS-1:0] y_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      y_d[o].re = sat_sym(acc_q[o].re);
      y_d[o].im = sat_sym(acc_q[o].im);
    end
  end

  // Padding to LAT_FFE less the input register
  always_ff @(posedge clk_i) begin
    y_q[0] <= y_d;
    for (int s = 1; s <= PadStages; s++) begin
      y_q[s] <= y_q[s-1];
    end
  end

  assign y_o = y_q[PadStages];

  // CHECKS
  `PF_ASSERT_KNOWN_IF(window_known_a, window_i, valid_i)
  `PF_ASSERT_KNOWN_IF(taps_known_a, taps_i, valid_i)

endmodule
