// Derotation of a block by its context's applied frequency.
module pf_foe
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pf_desc_t desc_i,
    input sym_block_t y_i,
    output pf_desc_t desc_o,
    output sym_block_t z_o,
    output lane_phase_t phi_o
);

  `include "pf_assert.svh"

  // Stage of each step, counted in cycles from the input
  localparam int unsigned PHASE_AT = 1;  // ramp registered, per-context phase loop
  localparam int unsigned ROTATE_AT = PHASE_AT + 1;

  `PF_STATIC_ASSERT(Latency, ROTATE_AT + ROTATE_LAT == LAT_FOE,
                    "FOE stages do not add up to LAT_FOE")

  // DESCRIPTOR LINE
  pf_desc_t [LAT_FOE:0] stage_desc;

  pf_desc_line #(
      .DEPTH(LAT_FOE)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(stage_desc)
  );

  assign desc_o = stage_desc[LAT_FOE];

  // PHASE RAMP
  lane_phase_t phi;

  pf_foe_ramp u_ramp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .freq_i         (desc_i.freq),
      .foe_en_i       (desc_i.cfg.foe_en),
      .phase_valid_i  (stage_desc[PHASE_AT].valid),
      .phase_restart_i(stage_desc[PHASE_AT].restart),
      .phase_ctx_i    (stage_desc[PHASE_AT].ctx),
      .phi_o          (phi),
      .phi_late_o     (phi_o)
  );

  // SYMBOL LINE
  sym_block_t [ROTATE_AT:1] y_q;

  always_ff @(posedge clk_i) begin
    y_q[1] <= y_i;
    for (int unsigned s = 2; s <= ROTATE_AT; s++) begin
      y_q[s] <= y_q[s-1];
    end
  end

  // DEROTATION
  // The two polarizations of a lane share its phase, so the Y rotator stores
  // its phasor with an offset of one. Synthesis then keeps the two tables
  // apart instead of driving both polarizations' products from one.
  for (genvar o = 0; o < POLS; o++) begin : g_derot_pol
    for (genvar k = 0; k < P; k++) begin : g_derot_lane
      pf_rotate #(
          .IN_W   (SYM_W),
          .OUT_W  (SYM_W),
          .FORWARD(1'b0),
          .OFFSET (o)
      ) u_derot (
          .clk_i  (clk_i),
          .re_i   (y_q[ROTATE_AT][o][k].re),
          .im_i   (y_q[ROTATE_AT][o][k].im),
          .index_i(phi[k][PHASE_W-1-:LUT_W]),
          .re_o   (z_o[o][k].re),
          .im_o   (z_o[o][k].im)
      );
    end
  end

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, y_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_KNOWN_IF(OutputKnown, {z_o, phi_o}, desc_o.valid)

endmodule
