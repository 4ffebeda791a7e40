// Two-by-two fractionally spaced FFE, one lane per output symbol.

`include "pf_assert.svh"

module pf_ffe
  import pf_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  pf_desc_t   desc_i,  // AT_FFE
    input  ext_block_t ext_i,
    input  taps_t      taps_i,
    output pf_desc_t   desc_o,  // AT_FOE
    output sym_block_t y_o
);

  // INPUT REGISTER
  logic       valid_q;
  ext_block_t ext_q;
  taps_t      taps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= desc_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ext_q  <= ext_i;
    taps_q <= taps_i;
  end

  // LANES
  for (genvar k = 0; k < P; k++) begin : g_lane
    csample_t [POLS-1:0][TAPS-1:0] window;
    cplx_t    [POLS-1:0]           y;

    for (genvar i = 0; i < POLS; i++) begin : g_pol
      assign window[i] = ext_q[i][2*k+TAP_OFFSET+:TAPS];
    end

    pf_ffe_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid_q),
        .window_i(window),
        .taps_i  (taps_q),
        .y_o     (y)
    );

    for (genvar o = 0; o < POLS; o++) begin : g_out
      assign y_o[o][k] = y[o];
    end
  end

  // DESCRIPTOR
  pf_desc_t [LAT_FFE:0] desc_at;

  pf_desc_line #(
      .DEPTH(LAT_FFE)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(desc_at)
  );

  assign desc_o = desc_at[LAT_FFE];

  // CHECKS
  `PF_ASSERT_KNOWN(desc_valid_known_a, desc_i.valid)
  `PF_ASSERT(valid_latency_a, desc_i.valid |-> ##LAT_FFE desc_o.valid)
  `PF_ASSERT(bubble_latency_a, !desc_i.valid |-> ##LAT_FFE !desc_o.valid)

endmodule
