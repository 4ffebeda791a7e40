// Descriptor delay line with a reset valid bit and unreset payload.
module pf_desc_line
  import pf_pkg::*;
#(
    parameter int unsigned DEPTH = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input pf_desc_t desc_i,
    output pf_desc_t [DEPTH:0] stage_o  // stage_o[0] is desc_i
);

  `include "pf_assert.svh"

  `PF_STATIC_ASSERT(Depth, DEPTH >= 1, "a descriptor line needs at least one stage")

  pf_desc_t [DEPTH:1] desc_q;
  logic [DEPTH:1] valid_q;

  assign stage_o[0] = desc_i;

  // PAYLOAD
  always_ff @(posedge clk_i) begin
    desc_q[1] <= desc_i;
    for (int unsigned s = 2; s <= DEPTH; s++) begin
      desc_q[s] <= desc_q[s-1];
    end
  end

  // VALID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[1] <= desc_i.valid;
      for (int unsigned s = 2; s <= DEPTH; s++) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  for (genvar s = 1; s <= DEPTH; s++) begin : g_stage
    always_comb begin
      stage_o[s] = desc_q[s];
      stage_o[s].valid = valid_q[s];
    end
  end

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, valid_q)

endmodule
