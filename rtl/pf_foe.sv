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
  cavg_t [PARTS-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < PARTS; g++) begin
      cavg_t sum;
      sum = '0;
      for (int unsigned o = 0; o < POLS; o++) begin
        for (int unsigned k = g * PART_LANES; k < (g + 1) * PART_LANES; k++) begin
          sum.re = sum.re + FOE_AVG_W'(q_q[o][k].re);
          sum.im = sum.im + FOE_AVG_W'(q_q[o][k].im);
        end
      end
      part_q[g] <= sum;
    end
  end

  // The statistic leaves this stage already split at alpha, and the loop below gets its
  // context select, alpha and mask from registers. The loop then holds one carry-propagate
  // add, with the borrow choosing between two sums at its end.
  logic [ALPHA_W-1:0] shift_alpha;
  cavg_t stat;
  cavg_t stat_high_q;
  cavg_t stat_low_q;
  logic [CONTEXTS-1:0] avg_select_q;
  logic [ALPHA_W-1:0] avg_alpha_q;
  avg_t avg_mask_q;

  assign shift_alpha = stage_desc[SHIFT_AT].cfg.foe_alpha;

  always_comb begin
    stat = '0;
    for (int unsigned g = 0; g < PARTS; g++) begin
      stat.re = stat.re + part_q[g].re;
      stat.im = stat.im + part_q[g].im;
    end
  end

  always_ff @(posedge clk_i) begin
    stat_high_q.re <= stat.re >>> shift_alpha;
    stat_high_q.im <= stat.im >>> shift_alpha;
    stat_low_q.re  <= stat.re & pf_low_mask(shift_alpha);
    stat_low_q.im  <= stat.im & pf_low_mask(shift_alpha);
    avg_alpha_q    <= shift_alpha;
    avg_mask_q     <= pf_low_mask(shift_alpha);
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      avg_select_q[c] <= !stage_desc[SHIFT_AT].restart && (32'(stage_desc[SHIFT_AT].ctx) == c);
    end
  end

  logic avg_valid;
  logic [CTX_W-1:0] avg_ctx;
  cavg_t [CONTEXTS-1:0] avg_state_q;
  cavg_t avg_prev;
  cavg_t avg_next;
  cavg_t avg_q;

  assign avg_valid = stage_desc[AVG_AT].valid;
  assign avg_ctx   = stage_desc[AVG_AT].ctx;

  always_comb begin
    avg_prev = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      avg_prev = avg_prev | (avg_state_q[c] & {$bits(cavg_t) {avg_select_q[c]}});
    end
    avg_next.re = pf_average(avg_prev.re, stat_high_q.re, stat_low_q.re, avg_alpha_q, avg_mask_q);
    avg_next.im = pf_average(avg_prev.im, stat_high_q.im, stat_low_q.im, avg_alpha_q, avg_mask_q);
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
  end

  // ANGLE
  phase_t angle;

  pf_cordic u_cordic (
      .clk_i  (clk_i),
      .x_i    (CORDIC_W'(avg_q.re)),
      .y_i    (CORDIC_W'(avg_q.im)),
      .angle_o(angle)
  );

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

  function automatic avg_t pf_low_mask(input logic [ALPHA_W-1:0] alpha);
    return avg_t'((FOE_AVG_W + 1)'(1) << alpha) - avg_t'(1);
  endfunction

  // A + ((S - A) >>> alpha) as A - (A >>> alpha) + (S >>> alpha) - borrow, where the
  // borrow comes from the low alpha bits of S - A. Both sums are formed and the borrow
  // picks one, so the compare runs beside the add rather than into its carry-in.
  function automatic avg_t pf_average(input avg_t avg, input avg_t stat_high, input avg_t stat_low,
                                      input logic [ALPHA_W-1:0] alpha, input avg_t mask);
    logic borrow;
    avg_t base;
    avg_t base_plus;
    borrow = stat_low < (avg & mask);
    base = avg + ~(avg >>> alpha) + stat_high;
    base_plus = avg + ~(avg >>> alpha) + stat_high + avg_t'(1);
    return borrow ? base : base_plus;
  endfunction

  // CHECKS
  `PF_ASSERT_KNOWN(ValidKnown, desc_i.valid)
  `PF_ASSERT_KNOWN_IF(InputKnown, {desc_i, y_i}, desc_i.valid)
  `PF_ASSERT_NEVER(ContextRange, desc_i.valid && (32'(desc_i.ctx) >= CONTEXTS))
  `PF_ASSERT_KNOWN_IF(OutputKnown, {z_o, phi_o}, desc_o.valid)

  // The average moves toward the statistic and never past it
  cavg_t stat_check;

  assign stat_check.re = (stat_high_q.re <<< avg_alpha_q) | stat_low_q.re;
  assign stat_check.im = (stat_high_q.im <<< avg_alpha_q) | stat_low_q.im;

  `PF_ASSERT(AverageBoundedRe, avg_valid |-> pf_between(avg_next.re, avg_prev.re, stat_check.re))
  `PF_ASSERT(AverageBoundedIm, avg_valid |-> pf_between(avg_next.im, avg_prev.im, stat_check.im))

  function automatic logic pf_between(input avg_t value, input avg_t from, input avg_t to);
    return (value >= from && value <= to) || (value <= from && value >= to);
  endfunction

endmodule
