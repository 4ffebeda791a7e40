// Frequency from the estimate's angle, phase ramp and per-context phase accumulator.
module pf_foe_ramp
  import pf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  phase_t                  angle_i,          // the CORDIC's angle
    input  logic                    zero_i,           // mean of zero, beside angle_i
    input  logic                    ramp_foe_en_i,    // block beside angle_i
    input  pf_format_e              ramp_format_i,
    input  logic                    phase_valid_i,    // block one cycle after angle_i
    input  logic                    phase_restart_i,
    input  logic        [CTX_W-1:0] phase_ctx_i,
    output lane_phase_t             phi_o,            // two cycles after angle_i
    output lane_phase_t             phi_late_o        // ROTATE_LAT cycles after phi_o
);

  `include "pf_assert.svh"

  // PHASE RAMP
  // A zero mean gives angle 0, where the CORDIC would return the sum of its table.
  phase_t freq;
  lane_phase_t ramp_q;

  always_comb begin
    freq = '0;
    if (ramp_foe_en_i && !zero_i) begin
      freq = (ramp_format_i == FMT_BPSK) ? phase_t'($signed(angle_i) >>> 1) :
          phase_t'($signed(angle_i) >>> 2);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < P; k++) begin
      ramp_q[k] <= phase_t'(freq * PHASE_W'(k + 1));
    end
  end

  // PHASE ACCUMULATOR
  // The state holds the phase already advanced by the previous block, Phi_b rather than
  // Phi_(b-1). The advance P*f_(b-1) is the last lane of the previous block's ramp, which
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

  // Lane phases travel with the derotated block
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
