// Reset synchronizer with asynchronous assertion and synchronous release.

`include "pf_assert.svh"

module pf_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,  // asynchronous, active low
    output logic rst_no   // active low, deasserted synchronously to clk_i
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `PF_STATIC_ASSERT(g_stages_ok, STAGES >= 2, "pf_reset_sync: STAGES must be at least 2")

  // CHECKS
  `PF_ASSERT_AT(rst_follows_a, !rst_ni |=> !rst_no, clk_i, 1'b0)

endmodule
