// Block statistic, per-context frequency average and its rounded mean.
module pf_foe_average
  import pf_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  sym_block_t               q_i,              // statistic terms of every lane
    input  logic                     shift_restart_i,  // block one cycle after q_i
    input  logic       [  CTX_W-1:0] shift_ctx_i,
    input  logic       [ALPHA_W-1:0] shift_alpha_i,
    input  logic                     avg_valid_i,      // block two cycles after q_i
    input  logic       [  CTX_W-1:0] avg_ctx_i,
    input  pf_format_e               avg_format_i,
    input  logic                     mean_valid_i,     // checks only
    output cordic_t                  mean_x_o,         // three cycles after q_i
    output cordic_t                  mean_y_o,
    output logic                     zero_o,           // mean of zero, beside the CORDIC's angle
    output logic                     early_o           // count of 64 or less, beside zero_o
);

  `include "pf_assert.svh"

  localparam int unsigned CORDIC_LAT = CORDIC_ITERS + 1;
  localparam int unsigned LOOP_LOW_W = FOE_AVG_W / 2;  // low part of the average's add
  localparam int unsigned ROUND_W = 2 ** ALPHA_W - 1;  // bits that can round the shift
  localparam int unsigned BLOCKS_W = 2 ** ALPHA_W;  // blocks averaged, up to 2^15
  localparam int unsigned PART_LANES = SUB_SYMS;
  localparam int unsigned PARTS = P / PART_LANES;
  localparam int unsigned WARM_BLOCKS = 64;  // DP-8-QAM frequency held at 0 up to this count

  `PF_STATIC_ASSERT(Parts, P % PART_LANES == 0, "partial sums need whole groups of lanes")
  `PF_STATIC_ASSERT(ShiftSelects, ALPHA_W == 4, "the one-hot shift selects cover four alpha bits")
  `PF_STATIC_ASSERT(ZeroLine, CORDIC_LAT >= 2, "zero flag line needs two stages")
  `PF_STATIC_ASSERT(WarmCount, WARM_BLOCKS < 2 ** (BLOCKS_W - 1),
                    "warm-up count past the saturated count")

  typedef logic signed [FOE_STAT_W-1:0] stat_t;
  typedef struct packed {
    stat_t im;
    stat_t re;
  } cstat_t;

  typedef logic signed [FOE_AVG_W-1:0] avg_t;
  typedef logic [ROUND_W-1:0] round_select_t;
  typedef logic [BLOCKS_W-1:0] count_t;
  typedef struct packed {
    avg_t im;
    avg_t re;
  } cavg_t;

  // BLOCK STATISTIC
  cstat_t [PARTS-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < PARTS; g++) begin
      cstat_t sum;
      sum = '0;
      for (int unsigned o = 0; o < POLS; o++) begin
        for (int unsigned k = g * PART_LANES; k < (g + 1) * PART_LANES; k++) begin
          sum.re = sum.re + FOE_STAT_W'(q_i[o][k].re);
          sum.im = sum.im + FOE_STAT_W'(q_i[o][k].im);
        end
      end
      part_q[g] <= sum;
    end
  end

  // The loop below gets the context's average and alpha from registers, so it holds the
  // variable shift and one three-input add. The average is read a stage ahead of the loop,
  // where the block one cycle ahead has not yet written it back, so the read register takes
  // that block's result instead when the context is the same.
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
  count_t count_read_q;
  count_t count_next;
  count_t [CONTEXTS-1:0] count_state_q;

  assign avg_forward = !shift_restart_i && avg_valid_i && (avg_ctx_i == shift_ctx_i);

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
    avg_alpha_q <= shift_alpha_i;
    shift_fine_q <= 4'b0001 << shift_alpha_i[1:0];
    shift_coarse_q <= 4'b0001 << shift_alpha_i[3:2];
    round_select_q <= pf_round_select_of(shift_alpha_i);
    if (avg_forward) begin
      avg_read_q   <= avg_next;
      count_read_q <= count_next;
    end else begin
      avg_read_q   <= shift_restart_i ? '0 : avg_state_q[shift_ctx_i];
      count_read_q <= shift_restart_i ? '0 : count_state_q[shift_ctx_i];
    end
  end

  // AVERAGE
  // The state keeps alpha fraction bits, A - rnd(A, alpha) + S, so a statistic below
  // 2**alpha still moves it. The shift is rounded, A >>> alpha plus bit alpha - 1, so neither
  // the state nor the mean carries the half step of a floor.
  cavg_t avg_q;
  logic [ALPHA_W-1:0] mean_alpha_q;
  round_select_t mean_round_select_q;

  always_comb begin
    avg_next.re = pf_loop_add(
      avg_read_q.re,
      pf_shift(
        avg_read_q.re
      ),
      pf_round_bit(
        avg_read_q.re[ROUND_W-1:0], round_select_q
      ),
      stat_q.re
    );
    avg_next.im = pf_loop_add(
      avg_read_q.im,
      pf_shift(
        avg_read_q.im
      ),
      pf_round_bit(
        avg_read_q.im[ROUND_W-1:0], round_select_q
      ),
      stat_q.im
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avg_state_q   <= '0;
      count_state_q <= '0;
    end else if (avg_valid_i) begin
      avg_state_q[avg_ctx_i]   <= avg_next;
      count_state_q[avg_ctx_i] <= count_next;
    end
  end

  // MEAN SHIFT
  // Until 2^alpha blocks are in a DP-16-QAM average, the mean is shifted by floor(log2(blocks))
  // only, because A >>> alpha would be a small vector whose angle moves in coarse steps.
  logic [ALPHA_W-1:0] mean_shift;

  assign count_next = count_read_q[BLOCKS_W-1] ? count_read_q : count_read_q + count_t'(1);
  assign mean_shift = (avg_format_i == FMT_16QAM) ? pf_min_shift(
      avg_alpha_q, pf_log2(count_next)
  ) : avg_alpha_q;

  // WARM-UP FLAG
  // The flag compares the registered count, which is below WARM_BLOCKS exactly when count_next
  // is at most WARM_BLOCKS, so the increment stays off its path.
  logic early;
  logic early_q;

  assign early = count_read_q < count_t'(WARM_BLOCKS);

  always_ff @(posedge clk_i) begin
    avg_q <= avg_next;
    mean_alpha_q <= mean_shift;
    mean_round_select_q <= pf_round_select_of(mean_shift);
    early_q <= early;
  end

  // MEAN
  // The mean rnd(A, shift) stays below 2**18, so it fits the CORDIC. A zero mean gives
  // angle 0, where the CORDIC would return the sum of its table, so its flag travels beside
  // the CORDIC's stages.
  cavg_t mean;
  cavg_t mean_shifted;
  logic round_re;
  logic round_im;
  logic mean_zero;
  logic [CORDIC_LAT-1:0] zero_line_q;
  logic [CORDIC_LAT-1:0] early_line_q;

  assign mean_shifted.re = avg_q.re >>> mean_alpha_q;
  assign mean_shifted.im = avg_q.im >>> mean_alpha_q;
  assign round_re = pf_round_bit(avg_q.re[ROUND_W-1:0], mean_round_select_q);
  assign round_im = pf_round_bit(avg_q.im[ROUND_W-1:0], mean_round_select_q);
  assign mean.re = mean_shifted.re + avg_t'(round_re);
  assign mean.im = mean_shifted.im + avg_t'(round_im);

  // The zero test reads the shifted value and the rounding bit, not the sum, so the
  // increment's carry chain stays off the flag.
  assign mean_zero = (round_re ? (mean_shifted.re == '1) : (mean_shifted.re == '0)) &&
      (round_im ? (mean_shifted.im == '1) : (mean_shifted.im == '0));

  always_ff @(posedge clk_i) begin
    zero_line_q  <= {zero_line_q[CORDIC_LAT-2:0], mean_zero};
    early_line_q <= {early_line_q[CORDIC_LAT-2:0], early_q};
  end

  assign mean_x_o = CORDIC_W'(mean.re);
  assign mean_y_o = CORDIC_W'(mean.im);
  assign zero_o   = zero_line_q[CORDIC_LAT-1];
  assign early_o  = early_line_q[CORDIC_LAT-1];

  // FUNCTIONS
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

  // floor(log2(count)), 0 for a count of 0 or 1
  function automatic logic [ALPHA_W-1:0] pf_log2(input count_t count);
    logic [ALPHA_W-1:0] level;
    level = '0;
    for (int unsigned b = 1; b < BLOCKS_W; b++) begin
      if (count[b]) level = ALPHA_W'(b);
    end
    return level;
  endfunction

  function automatic logic [ALPHA_W-1:0] pf_min_shift(input logic [ALPHA_W-1:0] alpha,
                                                      input logic [ALPHA_W-1:0] level);
    return (level < alpha) ? level : alpha;
  endfunction

  function automatic round_select_t pf_round_select_of(input logic [ALPHA_W-1:0] alpha);
    return (alpha == '0) ? '0 : round_select_t'(1) << (alpha - ALPHA_W'(1));
  endfunction

  // Bit alpha - 1 of the average, the rounding of its shift
  function automatic logic pf_round_bit(input round_select_t value, input round_select_t select);
    return |(value & select);
  endfunction

  // a - (shifted + round) + sum, the loop's add. One carry-save row takes the three operands,
  // with the +1 of the negation, less the rounding bit, in the free low bit of the carry row.
  // The carry-propagate add then selects its upper half by the carry of the lower half,
  // because a single 34-bit carry chain after the variable shift missed the clock.
  typedef logic [FOE_AVG_W-LOOP_LOW_W-1:0] high_t;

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

  // CHECKS
  `PF_ASSERT_NEVER(ContextRange, avg_valid_i && (32'(avg_ctx_i) >= CONTEXTS))

  // The average never leaves its width
  logic signed [FOE_AVG_W:0] wide_re;
  logic signed [FOE_AVG_W:0] wide_im;

  assign wide_re = (FOE_AVG_W + 1)'(avg_read_q.re) - (FOE_AVG_W + 1)'(avg_read_q.re >>> avg_alpha_q)
      - (FOE_AVG_W + 1)'(pf_round_bit(
      avg_read_q.re[ROUND_W-1:0], round_select_q
  )) + (FOE_AVG_W + 1)'(stat_q.re);
  assign wide_im = (FOE_AVG_W + 1)'(avg_read_q.im) - (FOE_AVG_W + 1)'(avg_read_q.im >>> avg_alpha_q)
      - (FOE_AVG_W + 1)'(pf_round_bit(
      avg_read_q.im[ROUND_W-1:0], round_select_q
  )) + (FOE_AVG_W + 1)'(stat_q.im);

  // A forwarded average is the one its block one cycle ahead wrote back
  `PF_ASSERT(ForwardedAverage, $past(avg_forward) |-> avg_read_q == avg_state_q[avg_ctx_i])
  `PF_ASSERT(ForwardedCount, $past(avg_forward) |-> count_read_q == count_state_q[avg_ctx_i])
  `PF_ASSERT(CountSaturates, avg_valid_i |-> count_next <= count_t'(2 ** (BLOCKS_W - 1)))
  `PF_ASSERT(EarlyCount, avg_valid_i |-> early == (count_next <= count_t'(WARM_BLOCKS)))
  `PF_ASSERT(AverageFitsRe, avg_valid_i |-> (wide_re == (FOE_AVG_W + 1)'(avg_next.re)))
  `PF_ASSERT(AverageFitsIm, avg_valid_i |-> (wide_im == (FOE_AVG_W + 1)'(avg_next.im)))

  // The mean's bits above the CORDIC width are copies of its sign
  `PF_ASSERT(MeanFitsRe, mean_valid_i |-> pf_fits(mean.re[FOE_AVG_W-1:CORDIC_W-1]))
  `PF_ASSERT(MeanFitsIm, mean_valid_i |-> pf_fits(mean.im[FOE_AVG_W-1:CORDIC_W-1]))

  function automatic logic pf_fits(input logic [FOE_AVG_W-1:CORDIC_W-1] high);
    return (high == '0) || (high == '1);
  endfunction

endmodule
