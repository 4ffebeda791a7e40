// One symbol of the FFE for both output polarizations.

`include "pf_assert.svh"

module pf_ffe_lane
  import pf_pkg::*;
  import pf_ffe_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,   // checks only
    input  booth_window_t            window_i,  // digits of x_i[2k + off + t]
    input  taps_t                    taps_i,
    output cplx_t         [POLS-1:0] y_o        // LAT_FFE - 1 cycles after window_i
);

  localparam int unsigned AccW = FFE_ACC_W;
  localparam int unsigned ShiftedW = AccW - FFE_SHIFT;
  localparam int unsigned AccRows = 2 * TAPS + 1;
  localparam int unsigned AccQueue = 3 * AccRows - 4;
  localparam int unsigned TermQueue = 3 * FFE_TERM_ROWS - 4;
  localparam int unsigned PadStages = LAT_FFE - 5;  // after the input register of pf_ffe
  localparam sym_t SymMax = {1'b0, {(SYM_W - 1) {1'b1}}};
  localparam sym_t SymMin = {1'b1, {(SYM_W - 1) {1'b0}}};
  localparam longint unsigned RoundHalf = longint'(1) << (FFE_SHIFT - 1);
  localparam longint unsigned SumMax = longint'(TAPS) * FFE_PRODUCTS
      * (longint'(1) << (TAP_W + SAMPLE_W - 2)) + RoundHalf;

  // The rounding half and the sign weights of every term's rows
  localparam logic [AccW-1:0] Offset = AccW'(RoundHalf) - AccW'(longint'(TAPS) * FFE_TERM_BIAS);

  `PF_STATIC_ASSERT(g_acc_fits, SumMax < (longint'(1) << (AccW - 1)), "FFE_ACC_W too narrow")
  `PF_STATIC_ASSERT(g_term_fits, FFE_TERM_W < AccW, "carry-save terms wider than the accumulator")
  `PF_STATIC_ASSERT(g_latency, LAT_FFE >= 6, "input register, four logic stages and a pad")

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

  // Full adders in queue order: adder a takes words 3a to 3a+2 and appends
  // its sum and carry, which gives the levels of a Wallace tree. The last two
  // words are the result, and a carry out of the top column is dropped.
  function automatic term_cs_t term_sum(input logic [FFE_PRODUCTS-1:0][TAP_W-1:0] taps,
                                        input booth_sample_t [FFE_PRODUCTS-1:0] digits);
    logic [FFE_TERM_W-1:0] queue[TermQueue];
    for (int unsigned p = 0; p < FFE_PRODUCTS; p++) begin
      for (int unsigned j = 0; j < FFE_DIGITS; j++) begin
        logic [FFE_ROW_W-1:0] magnitude;
        logic [FFE_ROW_W-1:0] row;
        magnitude = ({FFE_ROW_W{digits[p][j].one}} & {taps[p][TAP_W-1], taps[p]})
            | ({FFE_ROW_W{digits[p][j].two}} & {taps[p], 1'b0});
        row = magnitude ^ {FFE_ROW_W{digits[p][j].neg}};
        queue[p*FFE_DIGITS+j] = FFE_TERM_W'({~row[FFE_ROW_W-1], row[FFE_ROW_W-2:0]}) << (2 * j);
        if (j > 0) begin
          queue[p*FFE_DIGITS+j][2*j-2] = digits[p][j-1].neg;
        end
      end
      queue[FFE_PRODUCTS*FFE_DIGITS+p] = FFE_TERM_W'(digits[p][FFE_DIGITS-1].neg)
          << (2 * FFE_DIGITS - 2);
    end
    for (int unsigned a = 0; a < FFE_TERM_ROWS - 2; a++) begin
      logic [FFE_TERM_W-1:0] x;
      logic [FFE_TERM_W-1:0] y;
      logic [FFE_TERM_W-1:0] z;
      x = queue[3*a];
      y = queue[3*a+1];
      z = queue[3*a+2];
      queue[FFE_TERM_ROWS+2*a] = x ^ y ^ z;
      queue[FFE_TERM_ROWS+2*a+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    return '{sum: queue[TermQueue-2], carry: queue[TermQueue-1]};
  endfunction

  function automatic acc_cs_t acc_sum(input logic [AccRows-1:0][AccW-1:0] rows);
    logic [AccW-1:0] queue[AccQueue];
    for (int unsigned r = 0; r < AccRows; r++) begin
      queue[r] = rows[r];
    end
    for (int unsigned a = 0; a < AccRows - 2; a++) begin
      logic [AccW-1:0] x;
      logic [AccW-1:0] y;
      logic [AccW-1:0] z;
      x = queue[3*a];
      y = queue[3*a+1];
      z = queue[3*a+2];
      queue[AccRows+2*a] = x ^ y ^ z;
      queue[AccRows+2*a+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end
    return '{sum: queue[AccQueue-2], carry: queue[AccQueue-1]};
  endfunction

  // PRODUCTS
  // Row j of a product is the tap times Booth digit j, shifted by 2j, with
  // its sign bit inverted. The +1 of a negated row goes into a free column of
  // the next row, and that of the last row into a word of its own. The real
  // part takes h.re * x.re and h.im * -x.im of both inputs, the imaginary
  // part h.re * x.im and h.im * x.re.
  cterm_cs_t [POLS-1:0][TAPS-1:0] term_d;
  cterm_cs_t [POLS-1:0][TAPS-1:0] term_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      for (int t = 0; t < TAPS; t++) begin
        logic          [FFE_PRODUCTS-1:0][TAP_W-1:0] re_taps;
        logic          [FFE_PRODUCTS-1:0][TAP_W-1:0] im_taps;
        booth_sample_t [FFE_PRODUCTS-1:0]            re_digits;
        booth_sample_t [FFE_PRODUCTS-1:0]            im_digits;
        for (int i = 0; i < POLS; i++) begin
          re_taps[2*i]     = taps_i[o][i][t].re;
          re_taps[2*i+1]   = taps_i[o][i][t].im;
          re_digits[2*i]   = window_i[i][t].re;
          re_digits[2*i+1] = booth_negate(window_i[i][t].im);
          im_taps[2*i]     = taps_i[o][i][t].re;
          im_taps[2*i+1]   = taps_i[o][i][t].im;
          im_digits[2*i]   = window_i[i][t].im;
          im_digits[2*i+1] = window_i[i][t].re;
        end
        term_d[o][t].re = term_sum(re_taps, re_digits);
        term_d[o][t].im = term_sum(im_taps, im_digits);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_q <= term_d;
  end

  // ACCUMULATE
  // The sum and carry words of every term and the offset, still in carry-save form
  cacc_cs_t [POLS-1:0] part_d;
  cacc_cs_t [POLS-1:0] part_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      logic [AccRows-1:0][AccW-1:0] re_rows;
      logic [AccRows-1:0][AccW-1:0] im_rows;
      for (int t = 0; t < TAPS; t++) begin
        re_rows[2*t]   = AccW'(term_q[o][t].re.sum);
        re_rows[2*t+1] = AccW'(term_q[o][t].re.carry);
        im_rows[2*t]   = AccW'(term_q[o][t].im.sum);
        im_rows[2*t+1] = AccW'(term_q[o][t].im.carry);
      end
      re_rows[2*TAPS] = Offset;
      im_rows[2*TAPS] = Offset;
      part_d[o].re = acc_sum(re_rows);
      part_d[o].im = acc_sum(im_rows);
    end
  end

  always_ff @(posedge clk_i) begin
    part_q <= part_d;
  end

  // FINAL ADD
  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  acc_t [POLS-1:0] acc_d;
  acc_t [POLS-1:0] acc_q;

  always_comb begin
    for (int o = 0; o < POLS; o++) begin
      acc_d[o].re = part_q[o].re.sum + part_q[o].re.carry;
      acc_d[o].im = part_q[o].im.sum + part_q[o].im.carry;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  // ROUND AND SATURATE
  // The rounding half is in the offset, which leaves a plain shift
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
