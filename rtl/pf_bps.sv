// Blind phase search with per-context window tails and phase unwrap.
module pf_bps
  import pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input pf_desc_t desc_i,
    input sym_block_t z_i,
    input lane_phase_t phi_i,
    output pf_desc_t desc_o,
    output sym_block_t s_o,
    output pf_dd_feed_t feed_o
);

  `include "pf_assert.svh"

  // Stage of each step, counted in cycles from the input
  localparam int unsigned IN_AT = 1;  // input register
  localparam int unsigned DIST_LAT = 5;  // from the input port
  localparam int unsigned WINDOW_AT = DIST_LAT;  // per-context window tail
  localparam int unsigned ARGMIN_AT = WINDOW_AT + 1;
  localparam int unsigned ARGMIN_LAT = 3;
  localparam int unsigned STEP_AT = ARGMIN_AT + ARGMIN_LAT;
  localparam int unsigned UNWRAP_AT = STEP_AT + 1;  // per-context unwrap loop
  localparam int unsigned INDEX_AT = UNWRAP_AT + 1;
  localparam int unsigned ROTATE_AT = INDEX_AT;  // the rotator registers its table lookup
  localparam int unsigned DECIDE_AT = ROTATE_AT + ROTATE_LAT;
  localparam int unsigned SYM_LAG = ROTATE_AT - IN_AT - 1;  // write to read, the read adds one cycle
  localparam int unsigned THETA_LAG = DECIDE_AT - INDEX_AT - 1;

  localparam int unsigned ERR_MAX = BPS_DIST_CAP * BPS_DIST_CAP;
  localparam int unsigned SUB_SUM_W = $clog2(SUB_LEN * 2 * ERR_MAX + 1);
  localparam int unsigned TEST_W = $clog2(PHASES);

  `PF_STATIC_ASSERT(Latency, DECIDE_AT + 1 == LAT_BPS, "BPS stages do not add up to LAT_BPS")

  // DESCRIPTOR LINE
  pf_desc_t [LAT_BPS:0] stage_desc;

  pf_desc_line #(
      .DEPTH(LAT_BPS)
  ) u_desc_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .desc_i (desc_i),
      .stage_o(stage_desc)
  );

  assign desc_o = stage_desc[LAT_BPS];

  // SUB-BLOCK SUMS
  logic [POLS-1:0][SUBS-1:0][PHASES-1:0][SUB_SUM_W-1:0] sums;
  bps_pairs_t [POLS-1:0][SUBS-1:0][PHASES-1:0] pairs;
  logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_INNER_W-1:0] inner;

  for (genvar p = 0; p < POLS; p++) begin : g_dist
    pf_bps_dist #(
        .SUM_W(SUB_SUM_W)
    ) u_dist (
        .clk_i   (clk_i),
        .z_i     (z_i[p]),
        .format_i(desc_i.cfg.format),
        .level_i (desc_i.cfg.sym_level),
        .sums_o  (sums[p]),
        .pairs_o (pairs[p]),
        .inner_o (inner[p])
    );
  end

  // WINDOWS
  logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_SUM_W-1:0] window;
  bps_pairs_t [POLS-1:0][SUBS-1:0][PHASES-1:0] window_pairs;

  pf_bps_window #(
      .SUM_W(SUB_SUM_W)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (stage_desc[WINDOW_AT].valid),
      .ctx_i         (stage_desc[WINDOW_AT].ctx),
      .restart_i     (stage_desc[WINDOW_AT].restart),
      .sums_i        (sums),
      .pairs_i       (pairs),
      .inner_i       (inner),
      .window_o      (window),
      .window_pairs_o(window_pairs)
  );

  // BEST TEST PHASE
  logic [POLS-1:0][SUBS-1:0][TEST_W-1:0] best;
  logic [POLS-1:0][SUBS-1:0] ambiguous;
  logic [POLS-1:0][SUBS-1:0] one_pair;
  logic [POLS-1:0][SUBS-1:0] pair_b;
  logic [POLS-1:0][SUBS-1:0] twin_far;

  for (genvar p = 0; p < POLS; p++) begin : g_argmin_pol
    for (genvar j = 0; j < SUBS; j++) begin : g_argmin_sub
      pf_bps_argmin #(
          .VALUE_W(BPS_SUM_W),
          .LATENCY(ARGMIN_LAT)
      ) u_argmin (
          .clk_i      (clk_i),
          .values_i   (window[p][j]),
          .pairs_i    (window_pairs[p][j]),
          .index_o    (best[p][j]),
          .ambiguous_o(ambiguous[p][j]),
          .one_pair_o (one_pair[p][j]),
          .pair_b_o   (pair_b[p][j]),
          .twin_far_o (twin_far[p][j])
      );
    end
  end

  // UNWRAP AND PHASE INDEX
  logic [POLS-1:0][SUBS-1:0][LUT_W-1:0] index;

  pf_bps_unwrap u_unwrap (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .best_i     (best),
      .ambiguous_i(ambiguous),
      .one_pair_i (one_pair),
      .pair_b_i   (pair_b),
      .twin_far_i (twin_far),
      .valid_i    (stage_desc[UNWRAP_AT].valid),
      .ctx_i      (stage_desc[UNWRAP_AT].ctx),
      .restart_i  (stage_desc[UNWRAP_AT].restart),
      .format_i   (stage_desc[UNWRAP_AT].cfg.format),
      .index_o    (index)
  );

  // PHASE OF THE ADAPTED SYMBOLS
  phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta;

  pf_bps_theta #(
      .PHI_LAG  (INDEX_AT),
      .THETA_LAG(THETA_LAG)
  ) u_theta (
      .clk_i  (clk_i),
      .phi_i  (phi_i),
      .index_i(index),
      .theta_o(theta)
  );

  // SYMBOL DELAY
  sym_block_t z_late;

  pf_bps_delay #(
      .LAG(SYM_LAG)
  ) u_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .z_i   (z_i),
      .we_i  (stage_desc[IN_AT].valid),
      .z_o   (z_late)
  );

  // DEROTATION
  sym_block_t s;

  for (genvar p = 0; p < POLS; p++) begin : g_derot_pol
    for (genvar k = 0; k < P; k++) begin : g_derot_lane
      pf_rotate #(
          .IN_W   (SYM_W),
          .OUT_W  (SYM_W),
          .FORWARD(1'b0),
          .OFFSET (k % SUB_LEN)  // the lanes of a sub-block share an angle
      ) u_derot (
          .clk_i  (clk_i),
          .re_i   (z_late[p][k].re),
          .im_i   (z_late[p][k].im),
          .index_i(index[p][k/SUB_LEN]),
          .re_o   (s[p][k].re),
          .im_o   (s[p][k].im)
      );
    end
  end

  // DECISIONS
  pf_bps_feed u_feed (
      .clk_i   (clk_i),
      .s_i     (s),
      .format_i(stage_desc[DECIDE_AT].cfg.format),
      .level_i (stage_desc[DECIDE_AT].cfg.sym_level),
      .theta_i (theta),
      .s_o     (s_o),
      .feed_o  (feed_o)
  );

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, z_i, phi_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_KNOWN_IF(OutputKnown, {s_o, feed_o}, desc_o.valid)

endmodule
