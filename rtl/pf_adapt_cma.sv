// Modulus error of one FFE output symbol against the nearest of a list of radii.

`include "pf_assert.svh"

module pf_adapt_cma
  import pf_pkg::*;
#(
    parameter int unsigned RINGS  = 3,
    parameter int unsigned RING_W = 19
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  cplx_t                         y_i,
    input  logic  [RINGS-1:0][RING_W-1:0] radius_i,  // two cycles after y_i, ascending
    output cerr_t                         err_o
);

  localparam int unsigned SQUARE_W = 2 * SYM_W;
  localparam int unsigned POWER_W = SQUARE_W + 1;
  localparam int unsigned MAG_W = POWER_W - CMA_MAG_SHIFT;
  localparam int unsigned GAIN_W = RING_W + 1;
  localparam int unsigned GAIN_PIECES = 4;
  localparam int unsigned PIECE_W = (GAIN_W + GAIN_PIECES - 1) / GAIN_PIECES;
  localparam int unsigned TOP_LSB = (GAIN_PIECES - 1) * PIECE_W;
  localparam int unsigned PIECE_PRODUCT_W = SYM_W + PIECE_W + 1;
  localparam int unsigned SPAN_W = RING_W + 2;
  localparam int unsigned PRODUCT_W = SYM_W + GAIN_W;
  localparam int unsigned ROUNDED_W = PRODUCT_W - CMA_ERR_SHIFT;
  localparam int unsigned GAIN_AT = 4;
  localparam int unsigned LATENCY = 6;

  localparam logic signed [PRODUCT_W-1:0] HALF = 1 << (CMA_ERR_SHIFT - 1);

  typedef logic signed [GAIN_W-1:0] gain_t;
  typedef logic [GAIN_PIECES-1:0][PIECE_PRODUCT_W-1:0] pieces_t;

  cplx_t [GAIN_AT:1] y_q;
  logic signed [SQUARE_W-1:0] square_re_q;
  logic signed [SQUARE_W-1:0] square_im_q;
  logic signed [POWER_W-1:0] power;
  logic signed [MAG_W-1:0] magnitude_q;
  gain_t [RINGS-1:0] ring_gain_q;
  logic [RINGS-2:0] nearer_q;  // ring k is at least as near as ring k+1
  gain_t gain_q;
  logic [GAIN_PIECES-1:0][PIECE_W:0] gain_piece;
  pieces_t pieces_re_q;
  pieces_t pieces_im_q;
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    y_q <= {y_q[GAIN_AT-1:1], y_i};
  end

  // SQUARES
  always_ff @(posedge clk_i) begin
    square_re_q <= y_i.re * y_i.re;
    square_im_q <= y_i.im * y_i.im;
  end

  // MAGNITUDE
  assign power = POWER_W'(square_re_q) + POWER_W'(square_im_q);

  always_ff @(posedge clk_i) begin
    magnitude_q <= MAG_W'(power >>> CMA_MAG_SHIFT);
  end

  // RING GAINS
  // Ring k is taken over ring k+1 when 2m <= rad(k) + rad(k+1), which keeps
  // the smaller ring on a tie. The radii ascend, so the first such k wins.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < RINGS; k++) begin
      ring_gain_q[k] <= $signed({1'b0, radius_i[k]}) - GAIN_W'(magnitude_q);
    end
    for (int k = 0; k < RINGS - 1; k++) begin
      logic signed [SPAN_W-1:0] span;
      span = $signed(SPAN_W'(radius_i[k])) + $signed(SPAN_W'(radius_i[k+1])) -
          (SPAN_W'(magnitude_q) <<< 1);
      nearer_q[k] <= span >= 0;
    end
  end

  // NEAREST RADIUS
  always_ff @(posedge clk_i) begin
    gain_q <= ring_gain_q[RINGS-1];
    for (int k = RINGS - 2; k >= 0; k--) begin
      if (nearer_q[k]) begin
        gain_q <= ring_gain_q[k];
      end
    end
  end

  // PRODUCTS
  // The gain is cut into four pieces, unsigned below the top one, and the
  // piece products are added in the rounding stage. Two 12 by 10-bit halves
  // behind the fanout of the gain missed the clock.
  always_comb begin
    for (int p = 0; p < GAIN_PIECES - 1; p++) begin
      gain_piece[p] = {1'b0, gain_q[p*PIECE_W+:PIECE_W]};
    end
    gain_piece[GAIN_PIECES-1] = (PIECE_W + 1)'($signed(gain_q[GAIN_W-1:TOP_LSB]));
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < GAIN_PIECES; p++) begin
      pieces_re_q[p] <= y_q[GAIN_AT].re * $signed(gain_piece[p]);
      pieces_im_q[p] <= y_q[GAIN_AT].im * $signed(gain_piece[p]);
    end
  end

  // ROUND AND SATURATE
  always_ff @(posedge clk_i) begin
    err_o.re <= round_sat(pieces_re_q);
    err_o.im <= round_sat(pieces_im_q);
  end

  // The range check looks at the bits above the result instead of comparing.
  function automatic logic signed [CMA_ERR_W-1:0] round_sat(input pieces_t pieces);
    logic signed [PRODUCT_W-1:0] sum;
    logic signed [ROUNDED_W-1:0] rounded;
    sum = HALF;
    for (int p = 0; p < GAIN_PIECES; p++) begin
      sum += PRODUCT_W'($signed(pieces[p])) <<< (p * PIECE_W);
    end
    rounded = ROUNDED_W'(sum >>> CMA_ERR_SHIFT);
    if (!rounded[ROUNDED_W-1] && (rounded[ROUNDED_W-2:CMA_ERR_W-1] != '0)) begin
      return {1'b0, {(CMA_ERR_W - 1) {1'b1}}};
    end else if (rounded[ROUNDED_W-1] && (rounded[ROUNDED_W-2:CMA_ERR_W-1] != '1)) begin
      return {1'b1, {(CMA_ERR_W - 1) {1'b0}}};
    end
    return CMA_ERR_W'(rounded);
  endfunction

  // CHECKS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  logic radii_ascending;

  always_comb begin
    radii_ascending = 1'b1;
    for (int k = 0; k < RINGS - 1; k++) begin
      radii_ascending &= radius_i[k] <= radius_i[k+1];
    end
  end

  `PF_STATIC_ASSERT(ErrWidth, ROUNDED_W > CMA_ERR_W, "no bits above the saturated error")
  `PF_STATIC_ASSERT(RingCount, RINGS >= 2, "at least two radii")
  `PF_STATIC_ASSERT(TopPiece, TOP_LSB < GAIN_W && GAIN_W - TOP_LSB <= PIECE_W,
                    "the top gain piece is empty or too wide")
  `PF_ASSERT_KNOWN_IF(InputKnown, y_i, valid_i)
  `PF_ASSERT_KNOWN_IF(RadiusKnown, radius_i, valid_q[1])
  `PF_ASSERT(RadiiAscend, valid_q[1] |-> radii_ascending)
  `PF_ASSERT_KNOWN_IF(ErrKnown, err_o, valid_q[LATENCY-1])

endmodule
