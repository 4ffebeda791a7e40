// Input registers of the FFE, one copy of the Booth digits and taps per lane group.

`include "pf_assert.svh"

module pf_ffe_input
  import pf_pkg::*;
  import pf_ffe_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  ext_block_t                   ext_i,
    input  taps_t                        taps_i,
    output logic                         valid_o,
    output booth_span_t [FFE_GROUPS-1:0] span_o,   // x_i[2 * FFE_GROUP_LANES * g + off + s]
    output taps_t       [FFE_GROUPS-1:0] taps_o
);

  `PF_STATIC_ASSERT(g_groups, FFE_GROUPS * FFE_GROUP_LANES == P, "P must be a multiple of a group")

  // BOOTH DIGITS
  // One cycle ahead of the products, so that the digits leave a register
  booth_csample_t [POLS-1:0][SAMPLES+TAIL-1:0] digits;

  always_comb begin
    for (int i = 0; i < POLS; i++) begin
      for (int s = 0; s < SAMPLES + TAIL; s++) begin
        digits[i][s].re = booth_encode(ext_i[i][s].re);
        digits[i][s].im = booth_encode(ext_i[i][s].im);
      end
    end
  end

  // VALID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  // GROUP COPIES
  // Each group of lanes reads its own copy of the digits and taps, so that no
  // register drives more than one group. The copies are equal registers, and
  // synthesis would join them without the keep attribute.
  for (genvar g = 0; g < FFE_GROUPS; g++) begin : g_group
    localparam int unsigned First = 2 * FFE_GROUP_LANES * g + TAP_OFFSET;

    (* keep *)booth_span_t span_q;
    (* keep *)taps_t       taps_q;

    always_ff @(posedge clk_i) begin
      for (int i = 0; i < POLS; i++) begin
        span_q[i] <= digits[i][First+:FFE_GROUP_SPAN];
      end
      taps_q <= taps_i;
    end

    assign span_o[g] = span_q;
    assign taps_o[g] = taps_q;
  end

  // CHECKS
  `PF_ASSERT_KNOWN(valid_known_a, valid_i)

endmodule
