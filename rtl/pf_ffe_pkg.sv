// Booth digits, lane groups and carry-save widths of the FFE.
package pf_ffe_pkg;

  import pf_pkg::*;

  // PRODUCTS
  localparam int unsigned FFE_DIGITS = SAMPLE_W / 2;  // radix-4 Booth digits of a sample
  localparam int unsigned FFE_PRODUCTS = 2 * POLS;  // real products summed into one term
  localparam int unsigned FFE_ROW_W = TAP_W + 1;  // the tap or twice the tap
  localparam int unsigned FFE_TERM_ROWS = FFE_PRODUCTS * (FFE_DIGITS + 1);
  localparam longint unsigned FFE_DIGIT_WEIGHTS = ((longint'(1) << (2 * FFE_DIGITS)) - 1) / 3;

  // The rows of a term are unsigned, with the sign of each row inverted. The
  // sign weights come back as one constant per term in the accumulator.
  localparam longint unsigned FFE_TERM_MAX =
      longint'(FFE_PRODUCTS) * (longint'(1) << FFE_ROW_W) * FFE_DIGIT_WEIGHTS;
  localparam longint unsigned FFE_TERM_BIAS =
      longint'(FFE_PRODUCTS) * (longint'(1) << (FFE_ROW_W - 1)) * FFE_DIGIT_WEIGHTS;
  localparam int unsigned FFE_TERM_W = $clog2(FFE_TERM_MAX + 1);

  // LANE GROUPS
  localparam int unsigned FFE_GROUP_LANES = 4;  // lanes fed by one copy of the input registers
  localparam int unsigned FFE_GROUPS = P / FFE_GROUP_LANES;
  localparam int unsigned FFE_GROUP_SPAN = 2 * (FFE_GROUP_LANES - 1) + TAPS;  // samples of a group

  // TYPES
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_digit_t;

  typedef booth_digit_t [FFE_DIGITS-1:0] booth_sample_t;

  typedef struct packed {
    booth_sample_t im;
    booth_sample_t re;
  } booth_csample_t;

  typedef booth_csample_t [POLS-1:0][TAPS-1:0] booth_window_t;  // one lane
  typedef booth_csample_t [POLS-1:0][FFE_GROUP_SPAN-1:0] booth_span_t;  // one group

  typedef struct packed {
    logic [FFE_TERM_W-1:0] carry;
    logic [FFE_TERM_W-1:0] sum;
  } term_cs_t;

  typedef struct packed {
    term_cs_t im;
    term_cs_t re;
  } cterm_cs_t;

  typedef struct packed {
    logic [FFE_ACC_W-1:0] carry;
    logic [FFE_ACC_W-1:0] sum;
  } acc_cs_t;

  typedef struct packed {
    acc_cs_t im;
    acc_cs_t re;
  } cacc_cs_t;

  // BOOTH DIGITS
  // A digit of 0 may carry neg, which the rows handle as -0.
  function automatic booth_sample_t booth_encode(input sample_t sample);
    booth_sample_t digits;
    logic [SAMPLE_W:0] bits;
    bits = {sample, 1'b0};
    for (int unsigned j = 0; j < FFE_DIGITS; j++) begin
      logic [2:0] triple;
      triple = bits[2*j+:3];
      digits[j].neg = triple[2];
      digits[j].two = (triple == 3'b011) || (triple == 3'b100);
      digits[j].one = triple[1] ^ triple[0];
    end
    return digits;
  endfunction

  function automatic booth_sample_t booth_negate(input booth_sample_t digits);
    booth_sample_t negated;
    negated = digits;
    for (int unsigned j = 0; j < FFE_DIGITS; j++) begin
      negated[j].neg = ~digits[j].neg;
    end
    return negated;
  endfunction

endpackage
