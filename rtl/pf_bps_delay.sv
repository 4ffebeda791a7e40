// Symbol delay of the phase search, one flop line per polarization and sub-block.
module pf_bps_delay
  import pf_pkg::*;
#(
    parameter int unsigned LAG = 9  // write to read, the read adds one cycle
) (
    input logic clk_i,
    input logic rst_ni,
    input sym_block_t z_i,
    input logic we_i,  // one cycle after z_i
    output sym_block_t z_o  // LAG + 2 cycles after z_i
);

  `include "pf_assert.svh"

  // INPUT REGISTER
  // The distance units register the symbols with their multiples, so this one serves the delay.
  sym_block_t z_q;

  always_ff @(posedge clk_i) begin
    z_q <= z_i;
  end

  // DELAY LINES
  // Each line is small enough to be built from flops, so no RAM address net reaches every
  // macro of the block.
  for (genvar p = 0; p < POLS; p++) begin : g_delay_pol
    for (genvar j = 0; j < SUBS; j++) begin : g_delay_sub
      pf_delay_ram #(
          .WIDTH($bits(cplx_t) * SUB_LEN),
          .LAG  (LAG)
      ) u_delay (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .we_i  (we_i),
          .data_i(z_q[p][j*SUB_LEN+:SUB_LEN]),
          .data_o(z_o[p][j*SUB_LEN+:SUB_LEN])
      );
    end
  end

  // CHECKS
  `PF_ASSERT_KNOWN(WriteKnown, we_i)

endmodule
