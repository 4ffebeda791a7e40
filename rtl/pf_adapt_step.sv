// Scales the gradients by the step size into rounded, saturated tap updates.

`include "pf_assert.svh"

module pf_adapt_step
  import pf_pkg::*;
(
    input logic clk_i,
    input logic [POLS-1:0][POLS-1:0][TAPS-1:0][GRAD_W-1:0] sum_re_i,
    input logic [POLS-1:0][POLS-1:0][TAPS-1:0][GRAD_W-1:0] sum_im_i,
    input logic [MU_W-1:0] mu_i,  // with sum_re_i
    input logic mu_half_i,  // step 1.5 * 2**-mu_i, with sum_re_i
    input logic mirror_i,  // three cycles after sum_re_i
    input logic zero_i,  // zero update, with mirror_i
    output tap_store_t delta_o  // four cycles after sum_re_i
);

  localparam int unsigned SCALED_W = GRAD_W + 2;  // (2 + half) * G
  localparam int unsigned SHIFTED_W = SCALED_W - 1;
  localparam int unsigned ROUNDED_W = SHIFTED_W + 1;
  localparam int unsigned DELTA_W = TAP_STORE_W;

  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;

  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef grad_t [POLS-1:0][POLS-1:0][TAPS-1:0] grad_part_t;  // [output][input][tap]
  typedef scaled_t [POLS-1:0][POLS-1:0][TAPS-1:0] scaled_part_t;
  typedef shifted_t [POLS-1:0][POLS-1:0][TAPS-1:0] shifted_part_t;

  grad_part_t sum_re;
  grad_part_t sum_im;

  assign sum_re = sum_re_i;
  assign sum_im = sum_im_i;

  // STEP FACTOR
  // The factor has a stage of its own, because its adder and the shift
  // behind it missed the clock in one. Both 2*G and 3*G are registered and
  // the half step picks between them in the next stage. Picking ahead of
  // the register let synthesis move the choice in front of the carry chain,
  // behind the buffer tree of its 6,000 loads.
  grad_part_t single_re_q;
  grad_part_t single_im_q;
  scaled_part_t thrice_re_q;
  scaled_part_t thrice_im_q;
  logic [MU_W-1:0] mu_q;

  always_ff @(posedge clk_i) begin
    mu_q <= mu_i;
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          single_re_q[o][i][t] <= sum_re[o][i][t];
          single_im_q[o][i][t] <= sum_im[o][i][t];
          thrice_re_q[o][i][t] <= thrice(sum_re[o][i][t]);
          thrice_im_q[o][i][t] <= thrice(sum_im[o][i][t]);
        end
      end
    end
  end

  function automatic scaled_t thrice(input grad_t value);
    return (SCALED_W'(value) <<< 1) + SCALED_W'(value);
  endfunction

  // Half step select
  // One kept copy of the flag per tap, so that no buffer tree sits ahead
  // of the shift.
  scaled_part_t scaled_re;
  scaled_part_t scaled_im;

  for (genvar o = 0; o < POLS; o++) begin : g_half_out
    for (genvar i = 0; i < POLS; i++) begin : g_half_in
      for (genvar t = 0; t < TAPS; t++) begin : g_half_tap
        (* keep *) logic half_step_q;

        always_ff @(posedge clk_i) begin
          half_step_q <= mu_half_i;
        end

        assign scaled_re[o][i][t] = half_step_q ? thrice_re_q[o][i][t] :
            SCALED_W'(single_re_q[o][i][t]) <<< 1;
        assign scaled_im[o][i][t] = half_step_q ? thrice_im_q[o][i][t] :
            SCALED_W'(single_im_q[o][i][t]) <<< 1;
      end
    end
  end

  // STEP SIZE SHIFT
  // Rounding at mu + 1 adds the bit at mu, the last one shifted out.
  shifted_part_t shift_re_q;
  shifted_part_t shift_im_q;
  logic [POLS-1:0][POLS-1:0][TAPS-1:0] half_re_q;  // rounding bit below the shift
  logic [POLS-1:0][POLS-1:0][TAPS-1:0] half_im_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          shift_re_q[o][i][t] <= shift_down(scaled_re[o][i][t], mu_q);
          shift_im_q[o][i][t] <= shift_down(scaled_im[o][i][t], mu_q);
          half_re_q[o][i][t]  <= half_bit(scaled_re[o][i][t], mu_q);
          half_im_q[o][i][t]  <= half_bit(scaled_im[o][i][t], mu_q);
        end
      end
    end
  end

  function automatic shifted_t shift_down(input scaled_t value, input logic [MU_W-1:0] amount);
    shifted_t halved;
    halved = SHIFTED_W'(value >>> 1);
    return halved >>> amount;
  endfunction

  function automatic logic half_bit(input scaled_t value, input logic [MU_W-1:0] amount);
    return value[$clog2(SCALED_W)'(amount)];
  endfunction

  // ROUND AND SATURATE
  tap_store_t delta_q;

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < POLS; o++) begin
      for (int i = 0; i < POLS; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          delta_q[o][i][t].re <= round_sat(shift_re_q[o][i][t], half_re_q[o][i][t]);
          delta_q[o][i][t].im <= round_sat(shift_im_q[o][i][t], half_im_q[o][i][t]);
        end
      end
    end
  end

  function automatic delta_t round_sat(input shifted_t value, input logic half);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'(value) + ROUNDED_W'({1'b0, half});
    if (rounded > $signed(ROUNDED_W'((1 << (DELTA_W - 1)) - 1))) begin
      return {1'b0, {(DELTA_W - 1) {1'b1}}};
    end else if (rounded < -$signed(ROUNDED_W'(1 << (DELTA_W - 1)))) begin
      return {1'b1, {(DELTA_W - 1) {1'b0}}};
    end
    return DELTA_W'(rounded);
  endfunction

  function automatic delta_t negate_sat(input delta_t value);
    if (value == {1'b1, {(DELTA_W - 1) {1'b0}}}) begin
      return {1'b0, {(DELTA_W - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // ORTHOGONALITY CONSTRAINT
  tap_store_t delta_out;
  tap_store_t delta_out_q;

  always_comb begin
    delta_out = delta_q;
    if (mirror_i) begin
      for (int t = 0; t < TAPS; t++) begin
        delta_out[Y][Y][t].re = delta_q[X][X][TAPS-1-t].re;
        delta_out[Y][Y][t].im = negate_sat(delta_q[X][X][TAPS-1-t].im);
        delta_out[Y][X][t].re = negate_sat(delta_q[X][Y][TAPS-1-t].re);
        delta_out[Y][X][t].im = delta_q[X][Y][TAPS-1-t].im;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    delta_out_q <= zero_i ? '0 : delta_out;
  end

  assign delta_o = delta_out_q;

  // CHECKS
  `PF_STATIC_ASSERT(ShiftFits, (1 << MU_W) - 1 < SCALED_W, "rounding bit past the scaled gradient")
  `PF_STATIC_ASSERT(RoundFits, DELTA_W < ROUNDED_W, "no bits above the saturated update")

endmodule
