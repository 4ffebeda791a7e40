// DP-16-QAM inner or outer ring flag of every symbol of a block and of the one before it.
module pf_foe_rings
  import pf_pkg::*;
(
    input  logic                          clk_i,
    input  logic            [LEVEL_W-1:0] level_i,   // sym_level, beside y_i
    input  sym_block_t                    y_i,
    input  cplx_t           [   POLS-1:0] before_i,
    output foe_ring_block_t               ring_o     // three cycles after y_i
);

  `include "pf_assert.svh"

  localparam int unsigned MAGNITUDE_W = 2 * SYM_W;  // |y|^2, unsigned

  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic [FOE_BOUND_W-1:0] bound_t;
  typedef logic signed [MAGNITUDE_W-1:0] square_t;
  typedef struct packed {
    magnitude_t re_re;
    magnitude_t im_im;
  } magnitude_terms_t;

  // SQUARES
  // Entry 0 is the context's last symbol of the previous block, entry k + 1 lane k.
  cplx_t [POLS-1:0][P:0] symbol;
  magnitude_terms_t [POLS-1:0][P:0] magnitude_terms_q;
  logic [2*LEVEL_W-1:0] level_square_q;

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      symbol[o][0] = before_i[o];
      for (int unsigned k = 0; k < P; k++) begin
        symbol[o][k+1] = y_i[o][k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    level_square_q <= level_i * level_i;
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k <= P; k++) begin
        magnitude_terms_q[o][k].re_re <= magnitude_t'(pf_square(symbol[o][k].re));
        magnitude_terms_q[o][k].im_im <= magnitude_t'(pf_square(symbol[o][k].im));
      end
    end
  end

  // MAGNITUDES AND BOUNDS
  // A symbol is inner below 6 L^2 and outer from 14 L^2.
  magnitude_t [POLS-1:0][P:0] magnitude_q;
  bound_t inner_bound_q;
  bound_t outer_bound_q;

  always_ff @(posedge clk_i) begin
    inner_bound_q <= (bound_t'(level_square_q) << 2) + (bound_t'(level_square_q) << 1);
    outer_bound_q <= (bound_t'(level_square_q) << 4) - (bound_t'(level_square_q) << 1);
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k <= P; k++) begin
        magnitude_q[o][k] <= magnitude_terms_q[o][k].re_re + magnitude_terms_q[o][k].im_im;
      end
    end
  end

  // RINGS
  foe_ring_block_t ring_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k <= P; k++) begin
        ring_q[o][k] <= (bound_t'(magnitude_q[o][k]) < inner_bound_q)
            || (bound_t'(magnitude_q[o][k]) >= outer_bound_q);
      end
    end
  end

  assign ring_o = ring_q;

  function automatic square_t pf_square(input sym_t value);
    return square_t'(value) * square_t'(value);
  endfunction

  // CHECKS
  `PF_STATIC_ASSERT(BoundWidth, FOE_BOUND_W >= 2 * LEVEL_W + 4, "14 L^2 needs its own bits")
  `PF_STATIC_ASSERT(MagnitudeWidth, FOE_BOUND_W > MAGNITUDE_W, "the bounds compare |y|^2 whole")

endmodule
