// Self-checking unit testbench of the phase search minimum and its tie flag.

module pf_bps_argmin_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int unsigned ValueW = BPS_SUM_W;
  localparam int unsigned Latency = 3;
  localparam int unsigned IndexW = $clog2(PHASES);
  localparam int unsigned Half = PHASES / 2;
  localparam longint MaxValue = (longint'(1) << ValueW) - 1;
  localparam int Directed = 4 * PHASES + 8;
  localparam int RandomVectors = 24000;
  localparam int Vectors = Directed + RandomVectors;
  localparam int WatchdogCycles = Vectors + 100;

  // Stimulus kinds
  localparam int KindRandom = 0;
  localparam int KindNarrow = 1;
  localparam int KindSmallSet = 2;
  localparam int KindEqual = 3;
  localparam int KindSpan = 4;
  localparam int KindMargin = 5;
  localparam int KindZero = 6;
  localparam int KindMax = 7;
  localparam int Kinds = 8;

  typedef logic [PHASES-1:0][ValueW-1:0] values_t;

  typedef struct packed {
    logic [IndexW-1:0] index;
    logic ambiguous;
  } result_t;

  // CLOCK
  logic clk = 1'b0;

  always #5 clk = ~clk;

  // DUT
  values_t values;
  logic [IndexW-1:0] index;
  logic ambiguous;

  pf_bps_argmin #(
      .VALUE_W(ValueW),
      .LATENCY(Latency)
  ) u_dut (
      .clk_i      (clk),
      .values_i   (values),
      .index_o    (index),
      .ambiguous_o(ambiguous)
  );

  // REFERENCE
  function automatic int lowest_minimum(input values_t v);
    int best;
    best = 0;
    for (int b = 1; b < PHASES; b++) begin
      if (v[b] < v[best]) best = b;
    end
    return best;
  endfunction

  function automatic result_t reference(input values_t v);
    result_t result;
    longint best_value;
    longint partner_value;
    int best;
    best = lowest_minimum(v);
    best_value = longint'(v[best]);
    partner_value = longint'(v[(best+Half)%PHASES]);
    result.index = IndexW'(best);
    result.ambiguous = (partner_value - best_value) <= (best_value >> 1);
    return result;
  endfunction

  // STIMULUS
  function automatic longint random_value();
    return longint'(rand32()) & MaxValue;
  endfunction

  function automatic longint clamp(input longint x);
    return (x > MaxValue) ? MaxValue : x;
  endfunction

  // A minimum, often 0 or near the top of the range
  function automatic longint pick_minimum();
    case (rand32() % 8)
      0: return 0;
      1: return 1;
      2: return MaxValue - longint'(rand32() % 4);
      3: return longint'(rand32() % 64);
      default: return random_value();
    endcase
  endfunction

  function automatic longint above(input longint floor_value);
    if (floor_value >= MaxValue) return MaxValue;
    return floor_value + 1 + (random_value() % (MaxValue - floor_value));
  endfunction

  // Partner value at the margin, one beyond it, or a tie
  function automatic longint near_partner(input longint best_value);
    case (rand32() % 3)
      0: return clamp(best_value + (best_value >> 1));
      1: return clamp(best_value + (best_value >> 1) + 1);
      default: return best_value;
    endcase
  endfunction

  function automatic values_t make_values(input int kind);
    values_t v;
    longint low;
    longint set[4];
    int b;
    int other;
    case (kind)
      KindRandom: begin
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(random_value());
      end

      KindNarrow: begin
        int width;
        width = 1 + int'(rand32() % ValueW);
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(random_value() >> (ValueW - width));
      end

      KindSmallSet: begin
        low = pick_minimum();
        set[0] = low;
        set[1] = clamp(low + (low >> 1));
        set[2] = clamp(low + (low >> 1) + 1);
        set[3] = clamp(low + 1);
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(set[rand32()%4]);
      end

      KindEqual: begin
        low = pick_minimum();
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(low);
      end

      // Equal minima at b + Half and at an index between b and b + Half, which must win
      KindSpan: begin
        low = (rand32() % 2) ? longint'(rand32() % 64) : random_value() % MaxValue;
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(above(low));
        b = int'(rand32() % Half);
        other = b + 1 + int'(rand32() % (Half - 1));
        v[b+Half] = ValueW'(low);
        v[other] = ValueW'(low);
        if (rand32() % 2) v[(other+Half)%PHASES] = ValueW'(near_partner(low));
        if ((rand32() % 4) == 0) v[rand32()%PHASES] = ValueW'(low);
      end

      KindMargin: begin
        low = pick_minimum();
        if (low == MaxValue) low = random_value() % MaxValue;
        b = int'(rand32() % PHASES);
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(above(low));
        v[b] = ValueW'(low);
        v[(b+Half)%PHASES] = ValueW'(near_partner(low));
        if ((rand32() % 4) == 0) v[rand32()%PHASES] = ValueW'(low);
      end

      KindZero: begin
        for (int p = 0; p < PHASES; p++) v[p] = (rand32() % 3 == 0) ? '0 : ValueW'(random_value());
      end

      default: begin  // KindMax
        for (int p = 0; p < PHASES; p++) begin
          v[p] = (rand32() % 3 == 0) ? ValueW'(random_value()) : ValueW'(MaxValue);
        end
      end
    endcase
    return v;
  endfunction

  // Fixed vectors first: ties across every pair, the margin on both sides, zero and full scale
  function automatic values_t directed_values(input int n);
    values_t v;
    int b;
    b = n % PHASES;
    case (n / PHASES)
      0: begin
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
        v[b] = ValueW'(40);
        v[(b+Half)%PHASES] = ValueW'(40);
      end
      1: begin
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(1000);
        v[b] = ValueW'(41);
        v[(b+Half)%PHASES] = ValueW'(61);
      end
      2: begin
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(1000);
        v[b] = ValueW'(41);
        v[(b+Half)%PHASES] = ValueW'(62);
      end
      3: begin
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
        v[b] = ValueW'(0);
        v[(b+Half)%PHASES] = ValueW'(n % 2);
      end
      default: begin
        case (n % 8)
          0: v = '0;
          1: for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
          2: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
            v[PHASES-1] = ValueW'(MaxValue - 1);
          end
          3: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
            v[Half-1]   = ValueW'(MaxValue / 2 + 1);
            v[PHASES-1] = ValueW'(MaxValue / 2 + 1);
          end
          4: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(p + 1);
          end
          5: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(PHASES - p);
          end
          6: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
            v[Half] = ValueW'(7);
            v[1] = ValueW'(7);
          end
          default: begin
            for (int p = 0; p < PHASES; p++) v[p] = ValueW'(MaxValue);
            v[0] = ValueW'((2 * MaxValue) / 3);  // partner at the margin is full scale
            v[Half] = ValueW'(MaxValue);
          end
        endcase
      end
    endcase
    return v;
  endfunction

  // COVERAGE
  int kind_vectors[Kinds];
  int won[PHASES];
  int ambiguous_count;
  int clear_count;
  int at_margin;
  int beyond_margin;
  int partner_ties;
  int other_ties;
  int span_ties;
  int wrapped_pairs;
  int zero_minima;
  int all_max;

  task automatic count(input values_t v);
    int best;
    int partner;
    longint best_value;
    longint gap;
    best = lowest_minimum(v);
    partner = (best + Half) % PHASES;
    best_value = longint'(v[best]);
    gap = longint'(v[partner]) - best_value;
    won[best]++;
    if (gap <= (best_value >> 1)) ambiguous_count++;
    else clear_count++;
    if (gap > 0 && gap == (best_value >> 1)) at_margin++;
    if (gap == (best_value >> 1) + 1) beyond_margin++;
    if (gap == 0) partner_ties++;
    if (best >= Half && gap <= (best_value >> 1)) wrapped_pairs++;
    if (best_value == 0) zero_minima++;
    if (v == {PHASES{ValueW'(MaxValue)}}) all_max++;
    for (int p = best + 1; p < PHASES; p++) begin
      if (longint'(v[p]) == best_value && p != partner) other_ties++;
      if (longint'(v[p]) == best_value && p >= Half && p - int'(Half) < best &&
          longint'(v[p-Half]) > best_value)
        span_ties++;
    end
  endtask

  // CHECK
  result_t expect_q[$];
  values_t vector_q[$];
  int checks;

  task automatic compare();
    result_t e;
    values_t v;
    e = expect_q.pop_front();
    v = vector_q.pop_front();
    if (index !== e.index || ambiguous !== e.ambiguous) begin
      for (int p = 0; p < PHASES; p++) $display("  values[%0d] = %0d", p, v[p]);
      $fatal(1, "vector %0d: index %0d ambiguous %0b, expected index %0d ambiguous %0b", checks,
             index, ambiguous, e.index, e.ambiguous);
    end
    checks++;
  endtask

  initial begin
    int seed;
    seed_random(32'h5eed_0a12);
    if ($value$plusargs("seed=%d", seed)) seed_random(32'h5eed_0a12 ^ (32'(seed) * 32'h9E37_79B9));

    for (int k = 0; k < Kinds; k++) kind_vectors[k] = 0;
    for (int p = 0; p < PHASES; p++) won[p] = 0;
    ambiguous_count = 0;
    clear_count = 0;
    at_margin = 0;
    beyond_margin = 0;
    partner_ties = 0;
    other_ties = 0;
    span_ties = 0;
    wrapped_pairs = 0;
    zero_minima = 0;
    all_max = 0;
    checks = 0;
    values = '0;

    for (int n = 0; n < Vectors + int'(Latency); n++) begin
      @(negedge clk);
      if (n >= int'(Latency)) compare();

      if (n < Directed) begin
        values = directed_values(n);
      end else if (n < Vectors) begin
        int kind;
        kind   = int'(rand32() % Kinds);
        values = make_values(kind);
        kind_vectors[kind]++;
      end else begin
        values = make_values(KindRandom);
        continue;
      end
      count(values);
      expect_q.push_back(reference(values));
      vector_q.push_back(values);
    end

    if (checks != Vectors) $fatal(1, "%0d of %0d vectors checked", checks, Vectors);
    for (int k = 0; k < Kinds; k++) begin
      if (kind_vectors[k] == 0) $fatal(1, "stimulus kind %0d never ran", k);
    end
    for (int p = 0; p < PHASES; p++) begin
      if (won[p] == 0) $fatal(1, "test phase %0d never won", p);
    end
    if (ambiguous_count == 0 || clear_count == 0)
      $fatal(1, "ambiguous flag never set or never clear");
    if (at_margin == 0 || beyond_margin == 0)
      $fatal(1, "partner never at or one beyond the margin");
    if (partner_ties == 0 || other_ties == 0 || span_ties == 0)
      $fatal(1, "no tie with the partner, with another phase or across a pair");
    if (wrapped_pairs == 0) $fatal(1, "no ambiguous window won past the middle");
    if (zero_minima == 0 || all_max == 0) $fatal(1, "no zero minimum or no full-scale vector");
    $display("PASS");
    $display("bps_argmin: %0d vectors checked at PHASES %0d, %0d ambiguous and %0d clear", checks,
             PHASES, ambiguous_count, clear_count);
    $display(
        "bps_argmin: %0d at the margin, %0d one beyond, %0d partner ties, %0d other ties, %0d across a pair",
        at_margin, beyond_margin, partner_ties, other_ties, span_ties);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: argmin bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
