// Power-law frequency estimate of every block, formed beside the tap-update loop.
module pf_foe_est
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pf_desc_t desc_i,
    input sym_block_t y_i,
    output logic valid_o,
    output logic [CTX_W-1:0] ctx_o,
    output phase_t freq_o
);

  `include "pf_assert.svh"

  // Stage of each step, counted in cycles from the input
  localparam int unsigned V_AT = 1;  // first products, from the input registers
  localparam int unsigned W_AT = V_AT + 3;  // w, pair rings
  localparam int unsigned PILOT_AT = W_AT - 3;  // pilot lanes, ready for the lanes at W_AT
  localparam int unsigned STAT_AT = V_AT + 6;  // q of every lane
  localparam int unsigned SHIFT_AT = STAT_AT + 1;  // block statistic summed, average read
  localparam int unsigned AVG_AT = SHIFT_AT + 1;  // per-context average loop
  localparam int unsigned MEAN_AT = AVG_AT + 1;
  localparam int unsigned CORDIC_LAT = CORDIC_ITERS + 1;
  localparam int unsigned ANGLE_AT = MEAN_AT + CORDIC_LAT;  // angle, frequency registered
  localparam int unsigned FREQ_AT = ANGLE_AT + 1;
  localparam int unsigned PAD = (LAT_FOE_EST > FREQ_AT) ? LAT_FOE_EST - FREQ_AT : 0;

  `PF_STATIC_ASSERT(Latency, FREQ_AT <= LAT_FOE_EST, "estimator stages do not fit in LAT_FOE_EST")

  // DESCRIPTOR LINE
  logic [LEVEL_W-1:0] v_level;
  pf_format_e v_next_format;
  pf_format_e w_format;
  pf_format_e mask_format;
  logic [PERIOD_W-1:0] pilot_qp;
  logic [PERIOD_W-1:0] pilot_pos;
  logic [PERIOD_W-1:0] pilot_period;
  logic pilot_locked;
  logic shift_restart;
  logic [CTX_W-1:0] shift_ctx;
  logic [ALPHA_W-1:0] shift_alpha;
  logic avg_valid;
  logic [CTX_W-1:0] avg_ctx;
  pf_format_e avg_format;
  logic mean_valid;
  pf_format_e angle_format;

  pf_foe_desc_line #(
      .DEPTH   (LAT_FOE_EST),
      .V_AT    (V_AT),
      .PILOT_AT(PILOT_AT),
      .W_AT    (W_AT),
      .SHIFT_AT(SHIFT_AT),
      .AVG_AT  (AVG_AT),
      .MEAN_AT (MEAN_AT),
      .ANGLE_AT(ANGLE_AT)
  ) u_desc_line (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .desc_i         (desc_i),
      .v_level_o      (v_level),
      .v_next_format_o(v_next_format),
      .w_format_o     (w_format),
      .mask_format_o  (mask_format),
      .pilot_qp_o     (pilot_qp),
      .pilot_pos_o    (pilot_pos),
      .pilot_period_o (pilot_period),
      .pilot_locked_o (pilot_locked),
      .shift_restart_o(shift_restart),
      .shift_ctx_o    (shift_ctx),
      .shift_alpha_o  (shift_alpha),
      .avg_valid_o    (avg_valid),
      .avg_ctx_o      (avg_ctx),
      .avg_format_o   (avg_format),
      .mean_valid_o   (mean_valid),
      .angle_format_o (angle_format),
      .valid_o        (valid_o),
      .ctx_o          (ctx_o)
  );

  // INPUT REGISTERS
  foe_factor_block_t y_q;
  foe_factor_t [POLS-1:0] before_q;
  cplx_t [POLS-1:0] before_value;
  sym_block_t y_reg;

  for (genvar o = 0; o < POLS; o++) begin : g_input_pol
    assign before_value[o] = before_q[o].value;
    for (genvar k = 0; k < P; k++) begin : g_input_lane
      assign y_reg[o][k] = y_q[o][k].value;
    end
  end

  pf_foe_input u_input (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (desc_i.valid),
      .restart_i(desc_i.restart),
      .ctx_i    (desc_i.ctx),
      .y_i      (y_i),
      .y_o      (y_q),
      .before_o (before_q)
  );

  // RINGS
  foe_ring_block_t ring;

  pf_foe_rings u_rings (
      .clk_i   (clk_i),
      .level_i (v_level),
      .y_i     (y_reg),
      .before_i(before_value),
      .ring_o  (ring)
  );

  // PILOT LANES
  logic [P-1:0] pilot;

  pf_foe_mask u_mask (
      .clk_i      (clk_i),
      .qp_i       (pilot_qp),
      .frame_pos_i(pilot_pos),
      .period_i   (pilot_period),
      .locked_i   (pilot_locked),
      .pilot_o    (pilot)
  );

  // STATISTIC TERMS
  // Lane k pairs its symbol with lane k - 1, and lane 0 with the context's last symbol.
  sym_block_t q;

  for (genvar k = 0; k < P; k++) begin : g_lane
    foe_factor_t [POLS-1:0] lane_y;
    foe_earlier_t [POLS-1:0] earlier;
    logic [POLS-1:0] lane_ring;
    logic [POLS-1:0] earlier_ring;
    cplx_t [POLS-1:0] lane_q;

    for (genvar o = 0; o < POLS; o++) begin : g_pol
      assign lane_y[o] = y_q[o][k];
      assign lane_ring[o] = ring[o][k+1];
      assign earlier_ring[o] = ring[o][k];
      assign q[o][k] = lane_q[o];

      if (k == 0) begin : g_first
        assign earlier[o].re   = before_q[o].value.re;
        assign earlier[o].sum  = before_q[o].sum;
        assign earlier[o].diff = before_q[o].diff;
      end else begin : g_rest
        assign earlier[o].re   = y_q[o][k-1].value.re;
        assign earlier[o].sum  = y_q[o][k-1].sum;
        assign earlier[o].diff = y_q[o][k-1].diff;
      end
    end

    pf_foe_lane u_lane (
        .clk_i         (clk_i),
        .input_format_i(desc_i.cfg.format),
        .v_format_i    (v_next_format),
        .w_format_i    (w_format),
        .mask_format_i (mask_format),
        .pilot_i       (pilot[k]),
        .y_i           (lane_y),
        .earlier_i     (earlier),
        .ring_i        (lane_ring),
        .earlier_ring_i(earlier_ring),
        .q_o           (lane_q)
    );
  end

  // AVERAGE
  cordic_t mean_x;
  cordic_t mean_y;
  logic mean_zero;
  logic mean_early;

  pf_foe_average u_average (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .q_i            (q),
      .shift_restart_i(shift_restart),
      .shift_ctx_i    (shift_ctx),
      .shift_alpha_i  (shift_alpha),
      .avg_valid_i    (avg_valid),
      .avg_ctx_i      (avg_ctx),
      .avg_format_i   (avg_format),
      .mean_valid_i   (mean_valid),
      .mean_x_o       (mean_x),
      .mean_y_o       (mean_y),
      .zero_o         (mean_zero),
      .early_o        (mean_early)
  );

  // ANGLE
  phase_t angle;

  pf_cordic u_cordic (
      .clk_i  (clk_i),
      .x_i    (mean_x),
      .y_i    (mean_y),
      .angle_o(angle)
  );

  // FREQUENCY
  // A zero mean gives frequency 0, where the CORDIC would return the sum of its table.
  // DP-8-QAM also gives 0 for its first 64 blocks, while its few inner pairs leave
  // the mean too small for a steady angle.
  phase_t freq;
  phase_t [PAD:0] freq_q;
  logic warming;

  assign warming = mean_early && (angle_format == FMT_8QAM);

  always_comb begin
    freq = '0;
    if (!mean_zero && !warming) begin
      freq = (angle_format == FMT_BPSK) ? phase_t'($signed(angle) >>> 1) :
          phase_t'($signed(angle) >>> 2);
    end
  end

  always_ff @(posedge clk_i) begin
    freq_q[0] <= freq;
    for (int unsigned s = 1; s <= PAD; s++) begin
      freq_q[s] <= freq_q[s-1];
    end
  end

  assign freq_o = freq_q[PAD];

  // CHECKS
  logic frame_outside;  // a pilot or frame position past the pilot period

  assign frame_outside = (desc_i.frame.qp >= desc_i.cfg.pilot_period) ||
      (desc_i.frame_pos >= desc_i.cfg.pilot_period);

  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, y_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_NEVER(FrameRange, desc_i.valid && desc_i.frame.locked && frame_outside)
  `PF_ASSERT_KNOWN(OutputValidKnown, valid_o)
  `PF_ASSERT_KNOWN_IF(OutputKnown, {ctx_o, freq_o}, valid_o)

endmodule
