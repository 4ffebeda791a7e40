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
  localparam int unsigned SHIFT_AT = 6;  // block statistic summed and shifted
  localparam int unsigned AVG_AT = 7;  // per-context average loop
  localparam int unsigned CORDIC_LAT = CORDIC_ITERS / 2;
  localparam int unsigned RAMP_AT = AVG_AT + 1 + CORDIC_LAT;
  localparam int unsigned PHASE_AT = RAMP_AT + 1;  // per-context phase loop
  localparam int unsigned ROTATE_AT = PHASE_AT + 1;
  localparam int unsigned SYM_LAG = ROTATE_AT - 1;  // write to read, the read adds one cycle

  localparam int unsigned PRODUCT_W = 2 * SYM_W + 1;
  localparam int unsigned FOE_V_WIDE_SHIFT = 8;  // DP-8-QAM and DP-16-QAM
  localparam int unsigned FOE_SQ_WIDE_SHIFT = 11;  // DP-16-QAM
  localparam int unsigned PART_LANES = SUB_SYMS;
  localparam int unsigned PARTS = P / PART_LANES;

  `PF_STATIC_ASSERT(Latency, ROTATE_AT + ROTATE_LAT == LAT_FOE,
                    "FOE stages do not add up to LAT_FOE")
  `PF_STATIC_ASSERT(Parts, P % PART_LANES == 0, "partial sums need whole groups of lanes")

  typedef logic signed [FOE_STAT_W-1:0] stat_t;
  typedef struct packed {
    stat_t im;
    stat_t re;
  } cstat_t;

  typedef logic signed [FOE_AVG_W-1:0] avg_t;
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

  // LAST SYMBOLS
  // Read and written in the input stage, so the next block of the context sees them at once.
  cplx_t [CONTEXTS-1:0][POLS-1:0] last_q;
  cplx_t [POLS-1:0] last;

  assign last = stage_desc[0].restart ? '0 : last_q[stage_desc[0].ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (stage_desc[0].valid) begin
      for (int unsigned o = 0; o < POLS; o++) begin
        last_q[stage_desc[0].ctx][o] <= y_i[o][P-1];
      end
    end
  end

  // POWERS
  // The squares are rounded a stage after their products. The half-turn formats sum w,
  // which enters the last rounding stage shifted up so that it comes out unchanged.
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef struct packed {
    product_t im;
    product_t re;
  } cproduct_t;
  typedef cproduct_t [POLS-1:0][P-1:0] product_block_t;

  logic v_wide;
  logic w_wide;
  logic q_half;
  logic q_wide;
  sym_block_t v_q;
  product_block_t w_raw_q;
  sym_block_t w_q;
  product_block_t q_raw_q;
  sym_block_t q_q;

  assign v_wide = pf_wide_v(stage_desc[0].cfg.format);
  assign w_wide = stage_desc[2].cfg.format == FMT_16QAM;
  assign q_half = pf_half_turn(stage_desc[3].cfg.format);
  assign q_wide = stage_desc[4].cfg.format == FMT_16QAM;

  for (genvar o = 0; o < POLS; o++) begin : g_pol
    for (genvar k = 0; k < P; k++) begin : g_lane
      cplx_t earlier;

      if (k == 0) begin : g_first
        assign earlier = last[o];
      end else begin : g_rest
        assign earlier = y_i[o][k-1];
      end

      always_ff @(posedge clk_i) begin
        v_q[o][k] <= pf_round_cplx(
            pf_product(y_i[o][k], earlier, 1'b1), v_wide, FOE_V_SHIFT, FOE_V_WIDE_SHIFT
        );
        w_raw_q[o][k] <= pf_product(v_q[o][k], v_q[o][k], 1'b0);
        w_q[o][k] <= pf_round_cplx(w_raw_q[o][k], w_wide, FOE_SQ_SHIFT, FOE_SQ_WIDE_SHIFT);
        if (q_half) begin
          q_raw_q[o][k].re <= PRODUCT_W'(w_q[o][k].re) <<< FOE_SQ_SHIFT;
          q_raw_q[o][k].im <= PRODUCT_W'(w_q[o][k].im) <<< FOE_SQ_SHIFT;
        end else begin
          q_raw_q[o][k] <= pf_product(w_q[o][k], w_q[o][k], 1'b0);
        end
        q_q[o][k] <= pf_round_cplx(q_raw_q[o][k], q_wide, FOE_SQ_SHIFT, FOE_SQ_WIDE_SHIFT);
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

  // The loop below gets its context select and alpha from registers, so it holds the
  // variable shift and one three-input add.
  logic [ALPHA_W-1:0] shift_alpha;
  cstat_t stat;
  cavg_t stat_q;
  logic [CONTEXTS-1:0] avg_select_q;
  logic [ALPHA_W-1:0] avg_alpha_q;

  assign shift_alpha = stage_desc[SHIFT_AT].cfg.foe_alpha;

  always_comb begin
    stat = '0;
    for (int unsigned g = 0; g < PARTS; g++) begin
      stat.re = stat.re + part_q[g].re;
      stat.im = stat.im + part_q[g].im;
    end
  end

  always_ff @(posedge clk_i) begin
    stat_q.re   <= FOE_AVG_W'(stat.re);
    stat_q.im   <= FOE_AVG_W'(stat.im);
    avg_alpha_q <= shift_alpha;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      avg_select_q[c] <= !stage_desc[SHIFT_AT].restart && (32'(stage_desc[SHIFT_AT].ctx) == c);
    end
  end

  // AVERAGE
  // The state keeps alpha fraction bits, A - (A >>> alpha) + S, so a statistic below
  // 2**alpha still moves it.
  logic avg_valid;
  logic [CTX_W-1:0] avg_ctx;
  cavg_t [CONTEXTS-1:0] avg_state_q;
  cavg_t avg_prev;
  cavg_t avg_next;
  cavg_t avg_q;
  logic [ALPHA_W-1:0] mean_alpha_q;

  assign avg_valid = stage_desc[AVG_AT].valid;
  assign avg_ctx   = stage_desc[AVG_AT].ctx;

  always_comb begin
    avg_prev = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      avg_prev = avg_prev | (avg_state_q[c] & {$bits(cavg_t) {avg_select_q[c]}});
    end
    avg_next.re = avg_prev.re - (avg_prev.re >>> avg_alpha_q) + stat_q.re;
    avg_next.im = avg_prev.im - (avg_prev.im >>> avg_alpha_q) + stat_q.im;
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
  end

  // ANGLE
  // The mean A >>> alpha stays below 2**18, so it fits the CORDIC. A zero mean gives
  // angle 0, where the CORDIC would return the sum of its table.
  cavg_t mean;
  logic mean_zero;
  logic [CORDIC_LAT-1:0] zero_line_q;
  phase_t cordic_angle;
  phase_t angle;

  assign mean.re = avg_q.re >>> mean_alpha_q;
  assign mean.im = avg_q.im >>> mean_alpha_q;
  assign mean_zero = (mean.re == '0) && (mean.im == '0);

  always_ff @(posedge clk_i) begin
    zero_line_q <= {zero_line_q[CORDIC_LAT-2:0], mean_zero};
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
      freq = pf_half_turn(stage_desc[RAMP_AT].cfg.format) ? phase_t'($signed(angle) >>> 1) :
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
      .we_i  (stage_desc[0].valid),
      .data_i(y_i),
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
  function automatic logic pf_half_turn(input pf_format_e format);
    return (format == FMT_BPSK) || (format == FMT_8QAM);
  endfunction

  function automatic logic pf_wide_v(input pf_format_e format);
    return (format == FMT_8QAM) || (format == FMT_16QAM);
  endfunction

  // a * b, or a * conj(b), exact
  function automatic cproduct_t pf_product(input cplx_t a, input cplx_t b, input logic conjugate);
    cproduct_t result;
    if (conjugate) begin
      result.re = PRODUCT_W'(a.re * b.re) + PRODUCT_W'(a.im * b.im);
      result.im = PRODUCT_W'(a.im * b.re) - PRODUCT_W'(a.re * b.im);
    end else begin
      result.re = PRODUCT_W'(a.re * b.re) - PRODUCT_W'(a.im * b.im);
      result.im = PRODUCT_W'(a.im * b.re) + PRODUCT_W'(a.re * b.im);
    end
    return result;
  endfunction

  function automatic cplx_t pf_round_cplx(input cproduct_t value, input logic wide,
                                          input int unsigned narrow_shift,
                                          input int unsigned wide_shift);
    cplx_t result;
    result.re = pf_round_sat(value.re, wide, narrow_shift, wide_shift);
    result.im = pf_round_sat(value.im, wide, narrow_shift, wide_shift);
    return result;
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

  assign wide_re = (FOE_AVG_W + 1)'(avg_prev.re) - (FOE_AVG_W + 1)'(avg_prev.re >>> avg_alpha_q)
      + (FOE_AVG_W + 1)'(stat_q.re);
  assign wide_im = (FOE_AVG_W + 1)'(avg_prev.im) - (FOE_AVG_W + 1)'(avg_prev.im >>> avg_alpha_q)
      + (FOE_AVG_W + 1)'(stat_q.im);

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
