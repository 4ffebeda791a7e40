// Phase ramp of the applied frequency and the per-context phase accumulator.
module pf_foe_ramp
  import pf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  phase_t                  freq_i,           // applied frequency of the block
    input  logic                    foe_en_i,         // beside freq_i
    input  logic                    phase_valid_i,    // block one cycle after freq_i
    input  logic                    phase_restart_i,
    input  logic        [CTX_W-1:0] phase_ctx_i,
    output lane_phase_t             phi_o,            // two cycles after freq_i
    output lane_phase_t             phi_late_o        // ROTATE_LAT cycles after phi_o
);

  `include "pf_assert.svh"

  // PHASE RAMP
  phase_t freq;
  lane_phase_t ramp_q;

  assign freq = foe_en_i ? freq_i : '0;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      ramp_q[k] <= phase_t'(freq * PHASE_W'(k + 1));
    end
  end

  // PHASE ACCUMULATOR
  // The state holds the phase already advanced by the previous block, Phi_b rather than
  // Phi_(b-1). The advance P*g_(b-1) is the last lane of the previous block's ramp, which
  // that block adds in this same stage, so back-to-back blocks of one context need only the
  // single add below in the loop.
  phase_t [CONTEXTS-1:0] phase_state_q;
  phase_t phase_prev;
  lane_phase_t phi;
  lane_phase_t phi_q;

  assign phase_prev = phase_restart_i ? '0 : phase_state_q[phase_ctx_i];

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      phi[k] = phase_prev + ramp_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_state_q <= '0;
    end else if (phase_valid_i) begin
      phase_state_q[phase_ctx_i] <= phi[P-1];
    end
  end

  always_ff @(posedge clk_i) begin
    phi_q <= phi;
  end

  assign phi_o = phi_q;

  // LANE PHASE LINE
  lane_phase_t phi_line_q[ROTATE_LAT];

  always_ff @(posedge clk_i) begin
    phi_line_q[0] <= phi_q;
    for (int unsigned s = 1; s < ROTATE_LAT; s++) begin
      phi_line_q[s] <= phi_line_q[s-1];
    end
  end

  assign phi_late_o = phi_line_q[ROTATE_LAT-1];

  // CHECKS
  `PF_ASSERT_NEVER(ContextRange, phase_valid_i && (32'(phase_ctx_i) >= CONTEXTS))

endmodule
