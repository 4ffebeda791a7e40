// Input registers of the frequency estimator and each context's last symbols.
module pf_foe_input
  import pf_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic                          restart_i,
    input  logic              [CTX_W-1:0] ctx_i,
    input  sym_block_t                    y_i,
    output foe_factor_block_t             y_o,        // one cycle after y_i
    output foe_factor_t       [ POLS-1:0] before_o    // the context's previous symbol, beside y_o
);

  `include "pf_assert.svh"

  // Each symbol is registered with the sum and difference of its components, which the
  // three-product form of y * conj(e) takes as factors. The last symbols are read and written
  // here, so the next block of the context sees them at once.
  foe_factor_block_t y_factor;
  foe_factor_block_t y_q;
  foe_factor_t [CONTEXTS-1:0][POLS-1:0] last_q;
  foe_factor_t [POLS-1:0] before_q;

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k < P; k++) begin
        y_factor[o][k].value = y_i[o][k];
        y_factor[o][k].sum   = foe_pair_t'(y_i[o][k].re) + foe_pair_t'(y_i[o][k].im);
        y_factor[o][k].diff  = foe_pair_t'(y_i[o][k].re) - foe_pair_t'(y_i[o][k].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    y_q <= y_factor;
    before_q <= restart_i ? '0 : last_q[ctx_i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (valid_i) begin
      for (int unsigned o = 0; o < POLS; o++) begin
        last_q[ctx_i][o] <= y_factor[o][P-1];
      end
    end
  end

  assign y_o = y_q;
  assign before_o = before_q;

  // CHECKS
  `PF_ASSERT_NEVER(ContextRange, valid_i && (32'(ctx_i) >= CONTEXTS))

endmodule
