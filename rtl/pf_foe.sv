// Power-law frequency estimate and per-context phase ramp.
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
  localparam int unsigned V_AT = 1;  // first products, from the input registers
  localparam int unsigned SHIFT_AT = 8;  // block statistic summed, average read
  localparam int unsigned AVG_AT = 9;  // per-context average loop
  localparam int unsigned MEAN_AT = AVG_AT + 1;
  localparam int unsigned CORDIC_LAT = CORDIC_ITERS + 1;
  localparam int unsigned RAMP_AT = MEAN_AT + CORDIC_LAT;
  localparam int unsigned PHASE_AT = RAMP_AT + 1;  // per-context phase loop
  localparam int unsigned ROTATE_AT = PHASE_AT + 1;
  localparam int unsigned SYM_LAG = ROTATE_AT - V_AT - 1;  // write to read, the read adds one

  localparam int unsigned MUL_W = 2 * SYM_W;
  localparam int unsigned PIECE_W = 4;  // unsigned low pieces of a split factor
  localparam int unsigned LOOP_LOW_W = FOE_AVG_W / 2;  // low part of the average's add
  localparam int unsigned PRODUCT_W = 2 * SYM_W + 1;
  localparam int unsigned FOE_V_WIDE_SHIFT = 8;  // DP-16-QAM
  localparam int unsigned FOE_INNER_PAIR_LOG2 = 19;  // twice |v|^2 of two inner points at level 128
  localparam int unsigned MAGNITUDE_W = MUL_W;  // |y|^2, unsigned
  localparam int unsigned BOUND_W = 2 * LEVEL_W + 4;  // 14 L^2, unsigned
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned RING_AT = V_AT + 2;  // ring class of every symbol
  localparam int unsigned W_AT = V_AT + 3;
  localparam int unsigned PART_LANES = SUB_SYMS;
  localparam int unsigned PARTS = P / PART_LANES;

  `PF_STATIC_ASSERT(Latency, ROTATE_AT + ROTATE_LAT == LAT_FOE,
                    "FOE stages do not add up to LAT_FOE")
  `PF_STATIC_ASSERT(Parts, P % PART_LANES == 0, "partial sums need whole groups of lanes")
  `PF_STATIC_ASSERT(ShiftSelects, ALPHA_W == 4, "the one-hot shift selects cover four alpha bits")

  typedef logic signed [FOE_STAT_W-1:0] stat_t;
  typedef struct packed {
    stat_t im;
    stat_t re;
  } cstat_t;

  typedef logic signed [FOE_AVG_W-1:0] avg_t;
  typedef logic [2**ALPHA_W-2:0] round_select_t;
  typedef struct packed {
    avg_t im;
    avg_t re;
  } cavg_t;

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

  // INPUT REGISTERS
  // Each symbol is registered with the sum and difference of its components, which the
  // three-product form of y * conj(e) below takes as factors. The last symbols are read and
  // written at the input, so the next block of the context sees them at once.
  typedef logic signed [SYM_W:0] pair_t;
  typedef struct packed {
    cplx_t value;
    pair_t sum;    // re + im
    pair_t diff;   // re - im
  } factor_t;
  typedef struct packed {
    sym_t  re;
    sym_t  im;
    pair_t sum;
    pair_t diff;
  } earlier_t;

  factor_t [POLS-1:0][P-1:0] y_factor;
  factor_t [POLS-1:0][P-1:0] y_q;
  earlier_t [CONTEXTS-1:0][POLS-1:0] last_q;
  earlier_t [POLS-1:0] before_q;

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k < P; k++) begin
        y_factor[o][k].value = y_i[o][k];
        y_factor[o][k].sum   = pair_t'(y_i[o][k].re) + pair_t'(y_i[o][k].im);
        y_factor[o][k].diff  = pair_t'(y_i[o][k].re) - pair_t'(y_i[o][k].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    y_q <= y_factor;
    before_q <= desc_i.restart ? '0 : last_q[desc_i.ctx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (desc_i.valid) begin
      for (int unsigned o = 0; o < POLS; o++) begin
        last_q[desc_i.ctx][o] <= pf_earlier(y_factor[o][P-1]);
      end
    end
  end

  sym_block_t y_reg;

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k < P; k++) begin
        y_reg[o][k] = y_q[o][k].value;
      end
    end
  end

  // RING CLASS
  // DP-16-QAM keeps a pair only when both points sit on the inner or the outer ring, whose
  // phases are odd multiples of 45 degrees. Each symbol's |y|^2 is compared with 6 L^2 and
  // 14 L^2. Entry 0 is the context's last symbol of the previous block, entry k + 1 lane k.
  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef struct packed {
    magnitude_t re_re;
    magnitude_t im_im;
  } magnitude_terms_t;
  typedef struct packed {
    logic kept;   // inner or outer ring
    logic outer;
  } ring_t;
  typedef struct packed {
    logic kept;
    logic [1:0] outer_count;
  } pair_ring_t;

  cplx_t [POLS-1:0][P:0] ring_symbol;
  magnitude_terms_t [POLS-1:0][P:0] magnitude_terms_q;
  logic [2*LEVEL_W-1:0] level_square_q;
  magnitude_t [POLS-1:0][P:0] magnitude_q;
  bound_t inner_bound_q;
  bound_t outer_bound_q;
  ring_t [POLS-1:0][P:0] ring_q;
  pair_ring_t [POLS-1:0][P-1:0] pair_ring;
  pair_ring_t [POLS-1:0][P-1:0] pair_ring_q;
  pair_ring_t [POLS-1:0][P-1:0] pair_ring_late_q;

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      ring_symbol[o][0].re = before_q[o].re;
      ring_symbol[o][0].im = before_q[o].im;
      for (int unsigned k = 0; k < P; k++) begin
        ring_symbol[o][k+1] = y_q[o][k].value;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    level_square_q <= stage_desc[V_AT].cfg.sym_level * stage_desc[V_AT].cfg.sym_level;
    inner_bound_q  <= (bound_t'(level_square_q) << 2) + (bound_t'(level_square_q) << 1);
    outer_bound_q  <= (bound_t'(level_square_q) << 4) - (bound_t'(level_square_q) << 1);
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k <= P; k++) begin
        magnitude_terms_q[o][k].re_re <= magnitude_t'(ring_symbol[o][k].re * ring_symbol[o][k].re);
        magnitude_terms_q[o][k].im_im <= magnitude_t'(ring_symbol[o][k].im * ring_symbol[o][k].im);
        magnitude_q[o][k] <= magnitude_terms_q[o][k].re_re + magnitude_terms_q[o][k].im_im;
        ring_q[o][k].outer <= BOUND_W'(magnitude_q[o][k]) >= outer_bound_q;
        ring_q[o][k].kept <= (BOUND_W'(magnitude_q[o][k]) < inner_bound_q)
            || (BOUND_W'(magnitude_q[o][k]) >= outer_bound_q);
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < POLS; o++) begin
      for (int unsigned k = 0; k < P; k++) begin
        pair_ring[o][k].kept = ring_q[o][k].kept && ring_q[o][k+1].kept;
        pair_ring[o][k].outer_count = 2'(ring_q[o][k].outer) + 2'(ring_q[o][k+1].outer);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_ring_q <= pair_ring;
    pair_ring_late_q <= pair_ring_q;
  end

  // POWERS
  // Every product is registered alone, and the next stage adds the products of a component
  // with the rounding constant, then shifts and saturates. The first product takes three
  // multiplies, each cut into three at its sum or difference factor, because four whole
  // multiplies from the input registers missed the clock. DP-8-QAM keeps q only where |v|^2
  // shows two inner points, because the outer ring has no common fourth power.
  typedef logic signed [MUL_W-1:0] mul_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef struct packed {
    product_t im;
    product_t re;
  } cproduct_t;
  typedef struct packed {
    logic signed [SYM_W+SYM_W-2*PIECE_W:0] high;
    logic signed [SYM_W+PIECE_W:0] middle;
    logic signed [SYM_W+PIECE_W:0] low;
  } split_t;
  typedef struct packed {
    split_t e_re_y_sum;   // e.re * (y.re + y.im)
    split_t y_re_e_sum;   // y.re * (e.re + e.im)
    split_t y_im_e_diff;  // y.im * (e.re - e.im)
  } conj_terms_t;
  typedef struct packed {
    mul_t re_re;
    mul_t im_im;
    mul_t re_im;
  } square_terms_t;

  logic v_wide;
  logic w_rings;
  logic w_pair;
  logic q_inner_only;
  logic q_rings_only;
  logic q_rings;
  conj_terms_t [POLS-1:0][P-1:0] v_terms_q;
  sym_block_t v_q;
  square_terms_t [POLS-1:0][P-1:0] w_terms_q;
  sym_block_t v_late_q;
  sym_block_t w_next;
  sym_block_t w_q;
  logic [POLS-1:0][P-1:0] outer_q;  // |v|^2 at or above the inner-pair bound
  square_terms_t [POLS-1:0][P-1:0] q_terms_q;
  sym_block_t q_q;

  assign v_wide = pf_wide_v(stage_desc[V_AT+1].cfg.format);
  assign w_rings = stage_desc[W_AT].cfg.format == FMT_16QAM;
  assign w_pair = stage_desc[W_AT].cfg.format == FMT_BPSK;
  assign q_inner_only = stage_desc[W_AT+1].cfg.format == FMT_8QAM;
  assign q_rings_only = stage_desc[W_AT+1].cfg.format == FMT_16QAM;
  assign q_rings = stage_desc[W_AT+2].cfg.format == FMT_16QAM;

  for (genvar o = 0; o < POLS; o++) begin : g_pol
    for (genvar k = 0; k < P; k++) begin : g_lane
      earlier_t earlier;

      if (k == 0) begin : g_first
        assign earlier = before_q[o];
      end else begin : g_rest
        assign earlier = pf_earlier(y_q[o][k-1]);
      end

      always_ff @(posedge clk_i) begin
        v_terms_q[o][k] <= pf_conj_terms(y_q[o][k].value, y_q[o][k].sum, earlier);
        v_q[o][k] <= pf_round_cplx(
            pf_conj_sum(v_terms_q[o][k]), v_wide, FOE_V_SHIFT, FOE_V_WIDE_SHIFT
        );
        w_terms_q[o][k] <= pf_square_terms(v_q[o][k]);
        v_late_q[o][k] <= v_q[o][k];
        w_q[o][k] <= w_next[o][k];
        outer_q[o][k] <= pf_outer_pair(w_terms_q[o][k].re_re, w_terms_q[o][k].im_im);
        if ((q_inner_only && outer_q[o][k]) || (q_rings_only && !pair_ring_q[o][k].kept)) begin
          q_terms_q[o][k] <= '0;
        end else begin
          q_terms_q[o][k] <= pf_square_terms(w_q[o][k]);
        end
        q_q[o][k] <= pf_round_shift(
            pf_square_sum(
                q_terms_q[o][k]
            ),
            q_rings ? pf_q_shift(
                pair_ring_late_q[o][k]) : SHIFT_W'(FOE_SQ_SHIFT)
        );
      end
    end
  end

  // DP-BPSK squares the sum of both polarizations' v in the last product stage, because that
  // sum does not change when a unitary filter mixes the two streams. A CMA output that
  // mixes them has no second-power tone of its own.
  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      for (int unsigned o = 0; o < POLS; o++) begin
        w_next[o][k] = pf_round_shift(
          pf_square_sum(
            w_terms_q[o][k]
          ),
          w_rings ? pf_w_shift(
            pair_ring[o][k]) : SHIFT_W'(FOE_SQ_SHIFT)
        );
      end
      if (w_pair) begin
        w_next[0][k].re = pf_sat_sum(v_late_q[0][k].re, v_late_q[1][k].re);
        w_next[0][k].im = pf_sat_sum(v_late_q[0][k].im, v_late_q[1][k].im);
        w_next[1][k] = '0;
      end
    end
  end

  // BLOCK STATISTIC
  cstat_t [PARTS-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < PARTS; g++) begin
      cstat_t sum;
      sum = '0;
      for (int unsigned o = 0; o < POLS; o++) begin
        for (int unsigned k = g * PART_LANES; k < (g + 1) * PART_LANES; k++) begin
          sum.re = sum.re + FOE_STAT_W'(q_q[o][k].re);
          sum.im = sum.im + FOE_STAT_W'(q_q[o][k].im);
        end
      end
      part_q[g] <= sum;
    end
  end

  // The loop below gets the context's average and alpha from registers, so it holds the
  // variable shift and one three-input add. The average is read a stage ahead of the loop,
  // where the block one cycle ahead has not yet written it back, so the read register takes
  // that block's result instead when the context is the same.
  logic [ALPHA_W-1:0] shift_alpha;
  cstat_t stat;
  cavg_t stat_q;
  cavg_t avg_read_q;
  logic avg_forward;
  cavg_t avg_next;
  logic [ALPHA_W-1:0] avg_alpha_q;
  logic [3:0] shift_fine_q;  // alpha % 4, one-hot
  logic [3:0] shift_coarse_q;  // alpha / 4, one-hot
  round_select_t round_select_q;  // bit alpha - 1, one-hot, none for alpha 0
  cavg_t [CONTEXTS-1:0] avg_state_q;

  assign shift_alpha = stage_desc[SHIFT_AT].cfg.foe_alpha;
  assign avg_forward = !stage_desc[SHIFT_AT].restart && stage_desc[AVG_AT].valid
      && (stage_desc[AVG_AT].ctx == stage_desc[SHIFT_AT].ctx);

  always_comb begin
    stat = '0;
    for (int unsigned g = 0; g < PARTS; g++) begin
      stat.re = stat.re + part_q[g].re;
      stat.im = stat.im + part_q[g].im;
    end
  end

  always_ff @(posedge clk_i) begin
    stat_q.re <= FOE_AVG_W'(stat.re);
    stat_q.im <= FOE_AVG_W'(stat.im);
    avg_alpha_q <= shift_alpha;
    shift_fine_q <= 4'b0001 << shift_alpha[1:0];
    shift_coarse_q <= 4'b0001 << shift_alpha[3:2];
    round_select_q <= pf_round_select_of(shift_alpha);
    if (avg_forward) begin
      avg_read_q <= avg_next;
    end else begin
      avg_read_q <= stage_desc[SHIFT_AT].restart ? '0 : avg_state_q[stage_desc[SHIFT_AT].ctx];
    end
  end

  // AVERAGE
  // The state keeps alpha fraction bits, A - rnd(A, alpha) + S, so a statistic below
  // 2**alpha still moves it. The shift is rounded, A >>> alpha plus bit alpha - 1, so neither
  // the state nor the mean carries the half step of a floor.
  logic avg_valid;
  logic [CTX_W-1:0] avg_ctx;
  cavg_t avg_q;
  logic [ALPHA_W-1:0] mean_alpha_q;
  round_select_t mean_round_select_q;

  assign avg_valid = stage_desc[AVG_AT].valid;
  assign avg_ctx   = stage_desc[AVG_AT].ctx;

  always_comb begin
    avg_next.re = pf_loop_add(avg_read_q.re, pf_shift(avg_read_q.re),
                              pf_round_bit(avg_read_q.re, round_select_q), stat_q.re);
    avg_next.im = pf_loop_add(avg_read_q.im, pf_shift(avg_read_q.im),
                              pf_round_bit(avg_read_q.im, round_select_q), stat_q.im);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_state_q <= '0;
    end else if (avg_valid) begin
      avg_state_q[avg_ctx] <= avg_next;
    end
  end

  always_ff @(posedge clk_i) begin
    avg_q <= avg_next;
    mean_alpha_q <= avg_alpha_q;
    mean_round_select_q <= round_select_q;
  end

  // ANGLE
  // The mean rnd(A, alpha) stays below 2**18, so it fits the CORDIC. A zero mean gives
  // angle 0, where the CORDIC would return the sum of its table.
  cavg_t mean;
  logic [CORDIC_LAT-1:0] zero_line_q;
  phase_t cordic_angle;
  phase_t angle;

  assign mean.re = (avg_q.re >>> mean_alpha_q) + avg_t'(pf_round_bit(
      avg_q.re, mean_round_select_q
  ));
  assign mean.im = (avg_q.im >>> mean_alpha_q) + avg_t'(pf_round_bit(
      avg_q.im, mean_round_select_q
  ));

  always_ff @(posedge clk_i) begin
    zero_line_q <= {zero_line_q[CORDIC_LAT-2:0], (mean.re == '0) && (mean.im == '0)};
  end

  pf_cordic u_cordic (
      .clk_i  (clk_i),
      .x_i    (CORDIC_W'(mean.re)),
      .y_i    (CORDIC_W'(mean.im)),
      .angle_o(cordic_angle)
  );

  assign angle = zero_line_q[CORDIC_LAT-1] ? '0 : cordic_angle;

  // PHASE RAMP
  phase_t freq;
  lane_phase_t ramp_q;

  always_comb begin
    freq = '0;
    if (stage_desc[RAMP_AT].cfg.foe_en) begin
      freq = (stage_desc[RAMP_AT].cfg.format == FMT_BPSK) ? phase_t'($signed(angle) >>> 1) :
          phase_t'($signed(angle) >>> 2);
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
  logic phase_valid;
  logic [CTX_W-1:0] phase_ctx;
  phase_t [CONTEXTS-1:0] phase_state_q;
  phase_t phase_prev;
  lane_phase_t phi;
  lane_phase_t phi_q;

  assign phase_valid = stage_desc[PHASE_AT].valid;
  assign phase_ctx   = stage_desc[PHASE_AT].ctx;
  assign phase_prev  = stage_desc[PHASE_AT].restart ? '0 : phase_state_q[phase_ctx];

  always_comb begin
    for (int unsigned k = 0; k < P; k++) begin
      phi[k] = phase_prev + ramp_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_state_q <= '0;
    end else if (phase_valid) begin
      phase_state_q[phase_ctx] <= phi[P-1];
    end
  end

  always_ff @(posedge clk_i) begin
    phi_q <= phi;
  end

  // SYMBOL DELAY
  sym_block_t y_late;

  pf_delay_ram #(
      .WIDTH($bits(sym_block_t)),
      .LAG  (SYM_LAG)
  ) u_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (stage_desc[V_AT].valid),
      .data_i(y_reg),
      .data_o(y_late)
  );

  // DEROTATION
  for (genvar o = 0; o < POLS; o++) begin : g_derot_pol
    for (genvar k = 0; k < P; k++) begin : g_derot_lane
      pf_rotate #(
          .IN_W   (SYM_W),
          .OUT_W  (SYM_W),
          .FORWARD(1'b0)
      ) u_derot (
          .clk_i  (clk_i),
          .re_i   (y_late[o][k].re),
          .im_i   (y_late[o][k].im),
          .index_i(phi_q[k][PHASE_W-1-:LUT_W]),
          .re_o   (z_o[o][k].re),
          .im_o   (z_o[o][k].im)
      );
    end
  end

  // Lane phases travel with the derotated block
  lane_phase_t phi_line_q[ROTATE_LAT];

  always_ff @(posedge clk_i) begin
    phi_line_q[0] <= phi_q;
    for (int unsigned s = 1; s < ROTATE_LAT; s++) begin
      phi_line_q[s] <= phi_line_q[s-1];
    end
  end

  assign phi_o = phi_line_q[ROTATE_LAT-1];

  // FUNCTIONS
  function automatic logic pf_wide_v(input pf_format_e format);
    return format == FMT_16QAM;
  endfunction

  // |v|^2 from the square terms, one add and a test of its high bits
  function automatic logic pf_outer_pair(input mul_t re_re, input mul_t im_im);
    logic [MUL_W:0] magnitude;
    magnitude = (MUL_W + 1)'(re_re) + (MUL_W + 1)'(im_im);
    return magnitude >= (MUL_W + 1)'(2 ** FOE_INNER_PAIR_LOG2);
  endfunction

  // a * b as the products of a with three pieces of b
  function automatic split_t pf_split_mul(input sym_t a, input pair_t b);
    split_t result;
    result.high   = a * $signed(b[SYM_W:2*PIECE_W]);
    result.middle = a * $signed({1'b0, b[2*PIECE_W-1:PIECE_W]});
    result.low    = a * $signed({1'b0, b[PIECE_W-1:0]});
    return result;
  endfunction

  function automatic product_t pf_join(input split_t value);
    return (PRODUCT_W'(value.high) <<< (2 * PIECE_W)) + (PRODUCT_W'(value.middle) <<< PIECE_W)
        + PRODUCT_W'(value.low);
  endfunction

  // Products of y * conj(e) in three multiplies, and their sums:
  // re = e.re*(y.re + y.im) - y.im*(e.re - e.im), im = e.re*(y.re + y.im) - y.re*(e.re + e.im)
  function automatic conj_terms_t pf_conj_terms(input cplx_t y, input pair_t y_sum,
                                                input earlier_t e);
    conj_terms_t result;
    result.e_re_y_sum  = pf_split_mul(e.re, y_sum);
    result.y_re_e_sum  = pf_split_mul(y.re, e.sum);
    result.y_im_e_diff = pf_split_mul(y.im, e.diff);
    return result;
  endfunction

  function automatic earlier_t pf_earlier(input factor_t value);
    earlier_t result;
    result.re   = value.value.re;
    result.im   = value.value.im;
    result.sum  = value.sum;
    result.diff = value.diff;
    return result;
  endfunction

  function automatic cproduct_t pf_conj_sum(input conj_terms_t terms);
    cproduct_t result;
    result.re = pf_join(terms.e_re_y_sum) - pf_join(terms.y_im_e_diff);
    result.im = pf_join(terms.e_re_y_sum) - pf_join(terms.y_re_e_sum);
    return result;
  endfunction

  // Products of a * a, and their sums
  function automatic square_terms_t pf_square_terms(input cplx_t a);
    square_terms_t result;
    result.re_re = a.re * a.re;
    result.im_im = a.im * a.im;
    result.re_im = a.re * a.im;
    return result;
  endfunction

  function automatic cproduct_t pf_square_sum(input square_terms_t terms);
    cproduct_t result;
    result.re = PRODUCT_W'(terms.re_re) - PRODUCT_W'(terms.im_im);
    result.im = PRODUCT_W'(terms.re_im) <<< 1;
    return result;
  endfunction

  // A >>> alpha in two levels of one-hot selects. They come from their own registers rather
  // than from the descriptor's alpha, because four alpha bits driving a four-level shifter
  // made the loop miss the clock.
  function automatic avg_t pf_shift(input avg_t value);
    avg_t fine;
    avg_t coarse;
    avg_t shifted;
    fine = '0;
    for (int unsigned f = 0; f < 4; f++) begin
      shifted = value >>> f;
      fine = fine | (shifted & {FOE_AVG_W{shift_fine_q[f]}});
    end
    coarse = '0;
    for (int unsigned c = 0; c < 4; c++) begin
      shifted = fine >>> (4 * c);
      coarse  = coarse | (shifted & {FOE_AVG_W{shift_coarse_q[c]}});
    end
    return coarse;
  endfunction

  // a - (shifted + round) + sum, the loop's add. One carry-save row takes the three operands,
  // with the +1 of the negation, less the rounding bit, in the free low bit of the carry row. The carry-propagate add then
  // selects its upper half by the carry of the lower half, because a single 34-bit carry
  // chain after the variable shift missed the clock.
  typedef logic [FOE_AVG_W-LOOP_LOW_W-1:0] high_t;

  function automatic round_select_t pf_round_select_of(input logic [ALPHA_W-1:0] alpha);
    return (alpha == '0) ? '0 : round_select_t'(1) << (alpha - ALPHA_W'(1));
  endfunction

  // Bit alpha - 1 of the average, the rounding of its shift
  function automatic logic pf_round_bit(input avg_t value, input round_select_t select);
    return |(value[2**ALPHA_W-2:0] & select);
  endfunction

  function automatic avg_t pf_loop_add(input avg_t a, input avg_t shifted, input logic round,
                                       input avg_t sum);
    avg_t inverted;
    avg_t sum_row;
    logic [FOE_AVG_W-2:0] majority;
    avg_t carry_row;
    logic [LOOP_LOW_W:0] low;
    high_t high_sum;
    high_t high_carry;
    high_t high_carry0;
    high_t high_carry1;
    inverted = ~shifted;
    sum_row = a ^ inverted ^ sum;
    majority = (FOE_AVG_W - 1)'((a & inverted) | (a & sum) | (inverted & sum));
    carry_row = {majority, !round};
    low = {1'b0, sum_row[LOOP_LOW_W-1:0]} + {1'b0, carry_row[LOOP_LOW_W-1:0]};
    high_sum = sum_row[FOE_AVG_W-1:LOOP_LOW_W];
    high_carry = carry_row[FOE_AVG_W-1:LOOP_LOW_W];
    high_carry0 = high_sum + high_carry;
    // The carry-in case gets its own carry-save row, so that synthesis builds two adders
    // and does not derive it from the first by an increment.
    high_carry1 = (high_sum ^ high_carry ^ high_t'(1))
        + ((high_sum & high_carry | (high_sum | high_carry) & high_t'(1)) << 1);
    return {low[LOOP_LOW_W] ? high_carry1 : high_carry0, low[LOOP_LOW_W-1:0]};
  endfunction

  function automatic sym_t pf_sat_sum(input sym_t a, input sym_t b);
    logic signed [SYM_W:0] sum;
    sum = (SYM_W + 1)'(a) + (SYM_W + 1)'(b);
    if (sum[SYM_W] != sum[SYM_W-1]) begin
      return {sum[SYM_W], {(SYM_W - 1) {!sum[SYM_W]}}};
    end
    return SYM_W'(sum);
  endfunction

  function automatic cplx_t pf_round_cplx(input cproduct_t value, input logic wide,
                                          input int unsigned narrow_shift,
                                          input int unsigned wide_shift);
    cplx_t result;
    result.re = pf_round_sat(value.re, wide, narrow_shift, wide_shift);
    result.im = pf_round_sat(value.im, wide, narrow_shift, wide_shift);
    return result;
  endfunction

  // DP-16-QAM shifts of w and q by the number of outer points in the pair
  function automatic logic [SHIFT_W-1:0] pf_w_shift(input pair_ring_t pair);
    case (pair.outer_count)
      2'd0: return SHIFT_W'(5);
      2'd1: return SHIFT_W'(7);
      default: return SHIFT_W'(11);
    endcase
  endfunction

  function automatic logic [SHIFT_W-1:0] pf_q_shift(input pair_ring_t pair);
    case (pair.outer_count)
      2'd0: return SHIFT_W'(9);
      2'd1: return SHIFT_W'(11);
      default: return SHIFT_W'(10);
    endcase
  endfunction

  // Rounded by a shift of 5 to 11 and saturated to a symbol, as the value shifted by one less,
  // plus one, shifted by one
  function automatic cplx_t pf_round_shift(input cproduct_t value, input logic [SHIFT_W-1:0] shift);
    cplx_t result;
    result.re = pf_round_select(value.re, shift);
    result.im = pf_round_select(value.im, shift);
    return result;
  endfunction

  function automatic sym_t pf_round_select(input product_t value, input logic [SHIFT_W-1:0] shift);
    product_t early;
    logic signed [PRODUCT_W:0] rounded;
    case (shift)
      SHIFT_W'(5): early = value >>> 4;
      SHIFT_W'(7): early = value >>> 6;
      SHIFT_W'(10): early = value >>> 9;
      SHIFT_W'(11): early = value >>> 10;
      default: early = value >>> 8;
    endcase
    rounded = ((PRODUCT_W + 1)'(early) + (PRODUCT_W + 1)'(1)) >>> 1;
    if (rounded > (PRODUCT_W + 1)'(2 ** (SYM_W - 1) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (rounded < -(PRODUCT_W + 1)'(2 ** (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return SYM_W'(rounded);
  endfunction

  // Rounded by one of two shifts and saturated to a symbol
  function automatic sym_t pf_round_sat(input product_t value, input logic wide,
                                        input int unsigned narrow_shift,
                                        input int unsigned wide_shift);
    logic signed [PRODUCT_W:0] half;
    logic signed [PRODUCT_W:0] sum;
    logic signed [PRODUCT_W:0] rounded;
    half = (PRODUCT_W + 1)'(1) <<< ((wide ? wide_shift : narrow_shift) - 1);
    sum = (PRODUCT_W + 1)'(value) + half;
    rounded = wide ? sum >>> wide_shift : sum >>> narrow_shift;
    if (rounded > (PRODUCT_W + 1)'(2 ** (SYM_W - 1) - 1)) begin
      return {1'b0, {(SYM_W - 1) {1'b1}}};
    end else if (rounded < -(PRODUCT_W + 1)'(2 ** (SYM_W - 1))) begin
      return {1'b1, {(SYM_W - 1) {1'b0}}};
    end
    return SYM_W'(rounded);
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, y_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_KNOWN_IF(OutputKnown, {z_o, phi_o}, desc_o.valid)

  // The average never leaves its width
  logic signed [FOE_AVG_W:0] wide_re;
  logic signed [FOE_AVG_W:0] wide_im;

  assign wide_re = (FOE_AVG_W + 1)'(avg_read_q.re) - (FOE_AVG_W + 1)'(avg_read_q.re >>> avg_alpha_q)
      - (FOE_AVG_W + 1)'(pf_round_bit(
      avg_read_q.re, round_select_q
  )) + (FOE_AVG_W + 1)'(stat_q.re);
  assign wide_im = (FOE_AVG_W + 1)'(avg_read_q.im) - (FOE_AVG_W + 1)'(avg_read_q.im >>> avg_alpha_q)
      - (FOE_AVG_W + 1)'(pf_round_bit(
      avg_read_q.im, round_select_q
  )) + (FOE_AVG_W + 1)'(stat_q.im);

  // A forwarded average is the one its block one cycle ahead wrote back
  `PF_ASSERT(ForwardedAverage, $past(avg_forward) |-> avg_read_q == avg_state_q[avg_ctx])
  `PF_ASSERT(AverageFitsRe, avg_valid |-> (wide_re == (FOE_AVG_W + 1)'(avg_next.re)))
  `PF_ASSERT(AverageFitsIm, avg_valid |-> (wide_im == (FOE_AVG_W + 1)'(avg_next.im)))
  // The mean's bits above the CORDIC width are copies of its sign
  logic mean_valid;

  assign mean_valid = stage_desc[AVG_AT+1].valid;

  `PF_ASSERT(MeanFitsRe, mean_valid |-> pf_fits(mean.re[FOE_AVG_W-1:CORDIC_W-1]))
  `PF_ASSERT(MeanFitsIm, mean_valid |-> pf_fits(mean.im[FOE_AVG_W-1:CORDIC_W-1]))

  function automatic logic pf_fits(input logic [FOE_AVG_W-1:CORDIC_W-1] high);
    return (high == '0) || (high == '1);
  endfunction
  `PF_STATIC_ASSERT(ZeroLine, CORDIC_LAT >= 2, "zero flag line needs two stages")

endmodule
