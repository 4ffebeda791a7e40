// Ring radii of a block's format and symbol level, formed while the block is still in the FFE.

`include "pf_assert.svh"

module pf_adapt_radii
  import pf_pkg::*;
#(
    parameter int unsigned RINGS   = 3,
    parameter int unsigned RING_W  = 19,
    parameter int unsigned LATENCY = LAT_FFE
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,  // FFE input
    input pf_format_e format_i,
    input logic [LEVEL_W-1:0] level_i,
    output logic [RINGS-1:0][RING_W-1:0] radius_o  // LATENCY cycles after level_i, ascending
);

  localparam int unsigned FORMED_AT = 4;

  // Ring numbers in units of L^2. A format with fewer rings repeats its last.
  localparam int unsigned RING_NUMBER_W = 5;
  localparam logic [RING_NUMBER_W-1:0] RING_BPSK = 1;
  localparam logic [RING_NUMBER_W-1:0] RING_INNER = 2;
  localparam logic [RING_NUMBER_W-1:0] RING_MIDDLE = 10;
  localparam logic [RING_NUMBER_W-1:0] RING_OUTER = 18;
  localparam int unsigned LEVEL_SQ_W = 2 * LEVEL_W;
  localparam int unsigned RING_PRODUCT_W = LEVEL_SQ_W + RING_NUMBER_W;

  typedef logic [RING_W-1:0] ring_t;
  typedef logic [LEVEL_SQ_W-1:0] square_t;

  // LEVEL
  logic [LEVEL_W-1:0] level_q;
  pf_format_e [FORMED_AT-1:1] format_q;

  always_ff @(posedge clk_i) begin
    level_q     <= level_i;
    format_q[1] <= format_i;
    for (int unsigned st = 2; st < FORMED_AT; st++) begin
      format_q[st] <= format_q[st-1];
    end
  end

  // SQUARE
  square_t square_q;

  always_ff @(posedge clk_i) begin
    square_q <= LEVEL_SQ_W'(level_q) * LEVEL_SQ_W'(level_q);
  end

  // RINGS
  // The ring numbers are constants, so each radius is a shift and at most
  // one addition of the square.
  ring_t bpsk_q;
  ring_t inner_q;
  ring_t middle_q;
  ring_t outer_q;

  function automatic ring_t ring_radius(input square_t square,
                                        input logic [RING_NUMBER_W-1:0] number);
    logic [RING_PRODUCT_W-1:0] scaled;
    scaled = RING_PRODUCT_W'(number) * RING_PRODUCT_W'(square);
    return RING_W'(scaled >> CMA_MAG_SHIFT);
  endfunction

  always_ff @(posedge clk_i) begin
    bpsk_q   <= ring_radius(square_q, RING_BPSK);
    inner_q  <= ring_radius(square_q, RING_INNER);
    middle_q <= ring_radius(square_q, RING_MIDDLE);
    outer_q  <= ring_radius(square_q, RING_OUTER);
  end

  // FORMAT
  ring_t [LATENCY:FORMED_AT][RINGS-1:0] radius_q;

  always_ff @(posedge clk_i) begin
    unique case (format_q[FORMED_AT-1])
      FMT_BPSK: radius_q[FORMED_AT] <= {RINGS{bpsk_q}};
      FMT_QPSK: radius_q[FORMED_AT] <= {RINGS{inner_q}};
      FMT_8QAM: radius_q[FORMED_AT] <= {middle_q, middle_q, inner_q};
      default:  radius_q[FORMED_AT] <= {outer_q, middle_q, inner_q};
    endcase
    for (int unsigned st = FORMED_AT + 1; st <= LATENCY; st++) begin
      radius_q[st] <= radius_q[st-1];
    end
  end

  assign radius_o = radius_q[LATENCY];

  // CHECKS
  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], valid_i};
    end
  end

  `PF_STATIC_ASSERT(Stages, LATENCY >= FORMED_AT, "the radii need four stages")
  `PF_STATIC_ASSERT(ThreeRings, RINGS == 3, "the ring lists are written for three entries")
  `PF_STATIC_ASSERT(RingFits, RING_W == RING_PRODUCT_W - CMA_MAG_SHIFT && RING_W >= RADIUS_W,
                    "ring radius width does not match the product")

  `PF_ASSERT_KNOWN_IF(LevelKnown, {level_i, format_i}, valid_i)
  `PF_ASSERT_KNOWN_IF(RadiusKnown, radius_o, valid_q[LATENCY])

endmodule
