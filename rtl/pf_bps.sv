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

  localparam int unsigned ERR_MAX = BPS_DIST_CAP * BPS_DIST_CAP;
  localparam int unsigned SUB_SUM_W = $clog2(SUB_LEN * 2 * ERR_MAX + 1);
  localparam int unsigned TEST_W = $clog2(PHASES);
  localparam int unsigned MU_SHIFT = LUT_W - UNWRAP_W;  // 256/PHASES table units per test phase
  localparam int unsigned THETA_SHIFT = PHASE_W - LUT_W;

  `PF_STATIC_ASSERT(Latency, DECIDE_AT + 1 == LAT_BPS, "BPS stages do not add up to LAT_BPS")
  `PF_STATIC_ASSERT(WindowWidth, 2 ** BPS_SUM_W > 2 * SUB_LEN * 2 * ERR_MAX, "window overflows")
  `PF_STATIC_ASSERT(UnwrapWidth, 2 ** UNWRAP_W == 4 * PHASES, "unwrap width")

  typedef logic [SUB_SUM_W-1:0] sub_sum_t;
  typedef logic [UNWRAP_W-1:0] unwrap_t;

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

  // INPUT REGISTER
  // For the symbol delay. The distance units register the symbols with their multiples.
  sym_block_t z_q;

  always_ff @(posedge clk_i) begin
    z_q <= z_i;
  end

  // SUB-BLOCK SUMS
  sub_sum_t [POLS-1:0][SUBS-1:0][PHASES-1:0] sums;

  for (genvar p = 0; p < POLS; p++) begin : g_dist
    pf_bps_dist #(
        .SUM_W(SUB_SUM_W)
    ) u_dist (
        .clk_i   (clk_i),
        .z_i     (z_i[p]),
        .format_i(desc_i.cfg.format),
        .level_i (desc_i.cfg.sym_level),
        .sums_o  (sums[p])
    );
  end

  // WINDOWS
  // The last sub-block sums of each block are kept for the first window of the next.
  logic window_valid;
  logic [CTX_W-1:0] window_ctx;
  sub_sum_t [CONTEXTS-1:0][POLS-1:0][PHASES-1:0] tail_q;
  sub_sum_t [POLS-1:0][PHASES-1:0] tail;
  logic [POLS-1:0][SUBS-1:0][PHASES-1:0][BPS_SUM_W-1:0] window_q;

  assign window_valid = stage_desc[WINDOW_AT].valid;
  assign window_ctx = stage_desc[WINDOW_AT].ctx;
  assign tail = stage_desc[WINDOW_AT].restart ? '0 : tail_q[window_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        tail_q[c] <= '0;
      end
    end else if (window_valid) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        tail_q[window_ctx][p] <= sums[p][SUBS-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned b = 0; b < PHASES; b++) begin
        window_q[p][0][b] <= BPS_SUM_W'(tail[p][b]) + BPS_SUM_W'(sums[p][0][b]);
        for (int unsigned j = 1; j < SUBS; j++) begin
          window_q[p][j][b] <= BPS_SUM_W'(sums[p][j-1][b]) + BPS_SUM_W'(sums[p][j][b]);
        end
      end
    end
  end

  // BEST TEST PHASE
  logic [POLS-1:0][SUBS-1:0][TEST_W-1:0] best;

  for (genvar p = 0; p < POLS; p++) begin : g_argmin_pol
    for (genvar j = 0; j < SUBS; j++) begin : g_argmin_sub
      pf_bps_argmin #(
          .VALUE_W(BPS_SUM_W),
          .LATENCY(ARGMIN_LAT)
      ) u_argmin (
          .clk_i   (clk_i),
          .values_i(window_q[p][j]),
          .index_o (best[p][j])
      );
    end
  end

  // STEPS
  // Unwrap runs on u - PHASES/2, which starts at zero and gives the table index by a shift.
  // Steps between sub-blocks of a block need no state, since u of sub-block j-1 is bh_(j-1)
  // modulo PHASES, so only the first sub-block's step is left for the loop.
  logic [POLS-1:0][TEST_W-1:0] first_q;
  unwrap_t [POLS-1:0][SUBS-1:0] climb_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t climb;
      first_q[p] <= best[p][0] - TEST_W'(PHASES / 2);
      climb = '0;
      climb_q[p][0] <= '0;
      for (int unsigned j = 1; j < SUBS; j++) begin
        climb = climb + pf_step(best[p][j] - best[p][j-1]);
        climb_q[p][j] <= climb;
      end
    end
  end

  // UNWRAP
  logic unwrap_valid;
  logic [CTX_W-1:0] unwrap_ctx;
  unwrap_t [CONTEXTS-1:0][POLS-1:0] unwrap_state_q;
  unwrap_t [POLS-1:0] unwrap_prev;
  unwrap_t [POLS-1:0][SUBS-1:0] unwrap;
  unwrap_t [POLS-1:0][SUBS-1:0] unwrap_q;

  assign unwrap_valid = stage_desc[UNWRAP_AT].valid;
  assign unwrap_ctx   = stage_desc[UNWRAP_AT].ctx;
  assign unwrap_prev  = stage_desc[UNWRAP_AT].restart ? '0 : unwrap_state_q[unwrap_ctx];

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      unwrap_t first_step;
      first_step = pf_step(first_q[p] - unwrap_prev[p][TEST_W-1:0]);
      for (int unsigned j = 0; j < SUBS; j++) begin
        unwrap[p][j] = unwrap_prev[p] + first_step + climb_q[p][j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unwrap_state_q <= '0;
    end else if (unwrap_valid) begin
      for (int unsigned p = 0; p < POLS; p++) begin
        unwrap_state_q[unwrap_ctx][p] <= unwrap[p][SUBS-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unwrap_q <= unwrap;
  end

  // PHASE INDEX
  phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_q;
  phase_t [ADAPT_SYMS-1:0] phi_line_q[INDEX_AT];

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < ADAPT_SYMS; s++) begin
      phi_line_q[0][s] <= phi_i[s*ADAPT_STRIDE];
    end
    for (int unsigned t = 1; t < INDEX_AT; t++) begin
      phi_line_q[t] <= phi_line_q[t-1];
    end
  end

  // A half-turn step is twice a quarter-turn one. The unwrapped phase keeps its 4*PHASES
  // range, and the dropped top bit is a whole turn.
  logic index_half;
  logic [LUT_W-1:0] mu[POLS][SUBS];

  assign index_half = pf_half_turn(stage_desc[INDEX_AT].cfg.format);

  always_comb begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned j = 0; j < SUBS; j++) begin
        mu[p][j] = index_half ? {unwrap_q[p][j][UNWRAP_W-2:0], MU_SHIFT'(0), 1'b0}
                              : {unwrap_q[p][j], MU_SHIFT'(0)};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < POLS; p++) begin
      for (int unsigned s = 0; s < ADAPT_SYMS; s++) begin
        theta_q[p][s] <= phi_line_q[INDEX_AT-1][s]
            + {mu[p][s*ADAPT_STRIDE/SUB_LEN], THETA_SHIFT'(0)};
      end
    end
  end

  // SYMBOL DELAY
  // One delay line per polarization and sub-block. Each is small enough to be built from
  // flops, so no RAM address net reaches every macro of the block.
  sym_block_t z_late;

  for (genvar p = 0; p < POLS; p++) begin : g_delay_pol
    for (genvar j = 0; j < SUBS; j++) begin : g_delay_sub
      pf_delay_ram #(
          .WIDTH($bits(cplx_t) * SUB_LEN),
          .LAG  (SYM_LAG)
      ) u_delay (
          .clk_i (clk_i),
          .rst_ni(rst_ni),
          .we_i  (stage_desc[IN_AT].valid),
          .data_i(z_q[p][j*SUB_LEN+:SUB_LEN]),
          .data_o(z_late[p][j*SUB_LEN+:SUB_LEN])
      );
    end
  end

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
          .index_i(mu[p][k/SUB_LEN]),
          .re_o   (s[p][k].re),
          .im_o   (s[p][k].im)
      );
    end
  end

  // DECISIONS
  localparam int unsigned THETA_DELAY = DECIDE_AT - INDEX_AT - 1;

  phase_t [POLS-1:0][ADAPT_SYMS-1:0] theta_line_q[THETA_DELAY];
  sym_block_t s_q;
  pf_dd_feed_t feed_q;

  always_ff @(posedge clk_i) begin
    theta_line_q[0] <= theta_q;
    for (int unsigned t = 1; t < THETA_DELAY; t++) begin
      theta_line_q[t] <= theta_line_q[t-1];
    end
  end

  for (genvar p = 0; p < POLS; p++) begin : g_feed_pol
    for (genvar a = 0; a < ADAPT_SYMS; a++) begin : g_feed_lane
      cdec_t decision;

      pf_bps_decide u_decide (
          .value_i   (s[p][a*ADAPT_STRIDE]),
          .format_i  (stage_desc[DECIDE_AT].cfg.format),
          .level_i   (stage_desc[DECIDE_AT].cfg.sym_level),
          .decision_o(decision)
      );

      always_ff @(posedge clk_i) begin
        feed_q.sym[p][a]   <= s[p][a*ADAPT_STRIDE];
        feed_q.dec[p][a]   <= decision;
        feed_q.theta[p][a] <= theta_line_q[THETA_DELAY-1][p][a];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s_q <= s;
  end

  assign s_o = s_q;
  assign feed_o = feed_q;

  // FUNCTIONS
  function automatic logic pf_half_turn(input pf_format_e format);
    return (format == FMT_BPSK) || (format == FMT_8QAM);
  endfunction

  // A difference of test phases modulo PHASES, read as signed
  function automatic unwrap_t pf_step(input logic [TEST_W-1:0] diff);
    return unwrap_t'($signed(diff));
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, z_i, phi_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_KNOWN_IF(OutputKnown, {s_o, feed_o}, desc_o.valid)

  // The first sub-block lands on its best test phase
  for (genvar p = 0; p < POLS; p++) begin : g_check_pol
    `PF_ASSERT(UnwrapOnBest, unwrap_valid |-> (unwrap[p][0][TEST_W-1:0] == first_q[p]))
  end

endmodule
