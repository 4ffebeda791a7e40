// Two-by-two fractionally spaced FFE, one lane per output symbol.

`include "pf_assert.svh"

module pf_ffe
  import pf_pkg::*;
  import pf_ffe_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  pf_desc_t   desc_i,  // AT_FFE
    input  ext_block_t ext_i,
    input  taps_t      taps_i,
    output pf_desc_t   desc_o,  // AT_FOE
    output sym_block_t y_o
);

  // INPUT REGISTERS
  logic                         valid;
  booth_span_t [FFE_GROUPS-1:0] span;
  taps_t       [FFE_GROUPS-1:0] group_taps;

  pf_ffe_input u_input (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(desc_i.valid),
      .ext_i  (ext_i),
      .taps_i (taps_i),
      .valid_o(valid),
      .span_o (span),
      .taps_o (group_taps)
  );

  // LANES
  for (genvar k = 0; k < P; k++) begin : g_lane
    localparam int unsigned Group = k / FFE_GROUP_LANES;
    localparam int unsigned First = 2 * (k % FFE_GROUP_LANES);

    booth_window_t            window;
    cplx_t         [POLS-1:0] y;

    for (genvar i = 0; i < POLS; i++) begin : g_pol
      assign window[i] = span[Group][i][First+:TAPS];
    end

    pf_ffe_lane u_lane (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .valid_i (valid),
        .window_i(window),
        .taps_i  (group_taps[Group]),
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
