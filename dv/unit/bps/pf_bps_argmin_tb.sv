// Self-checking unit testbench of the phase search minimum and its tie flag.

module pf_bps_argmin_tb;
  import pf_pkg::*;
  import pf_unit_ref_pkg::*;

  localparam int unsigned ValueW = BPS_SUM_W;
  localparam int unsigned Latency = 3;
  localparam int unsigned IndexW = $clog2(PHASES);
  localparam int unsigned Half = PHASES / 2;
  localparam longint MaxValue = (longint'(1) << ValueW) - 1;
  localparam int TwinNear = 13 * PHASES / 64;
  localparam int DirectedTies = 4 * PHASES + 8;
  localparam int Directed = DirectedTies + 6 * PHASES;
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
  localparam int KindTwin = 8;
  localparam int Kinds = 9;

  typedef logic [PHASES-1:0][ValueW-1:0] values_t;
  typedef bps_pairs_t [PHASES-1:0] pairs_t;

  typedef struct packed {
    logic [IndexW-1:0] index;
    logic ambiguous;
    logic one_pair;
    logic pair_b;
    logic twin_far;
  } result_t;

  // CLOCK
  logic clk = 1'b0;

  always #5 clk = ~clk;

  // DUT
  values_t values;
  pairs_t pairs;
  logic [IndexW-1:0] index;
  logic ambiguous;
  logic one_pair;
  logic pair_b;
  logic twin_far;

  pf_bps_argmin #(
      .VALUE_W(ValueW),
      .LATENCY(Latency)
  ) u_dut (
      .clk_i      (clk),
      .values_i   (values),
      .pairs_i    (pairs),
      .index_o    (index),
      .ambiguous_o(ambiguous),
      .one_pair_o (one_pair),
      .pair_b_o   (pair_b),
      .twin_far_o (twin_far)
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

  // Twin test phases: below the minimum for pair B, above it otherwise
  function automatic int twin_phase(input int best, input bit below, input int distance);
    return below ? (best - distance + PHASES) % PHASES : (best + distance) % PHASES;
  endfunction

  function automatic result_t reference(input values_t v, input pairs_t flags);
    result_t result;
    longint best_value;
    longint partner_value;
    int best;
    best = lowest_minimum(v);
    best_value = longint'(v[best]);
    partner_value = longint'(v[(best+Half)%PHASES]);
    result.index = IndexW'(best);
    result.ambiguous = (partner_value - best_value) <= (best_value >> 1);
    result.one_pair = flags[best].pair_a != flags[best].pair_b;
    result.pair_b = flags[best].pair_b;
    result.twin_far = v[twin_phase(best, result.pair_b, TwinNear+1)] <
        v[twin_phase(best, result.pair_b, TwinNear)];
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

  function automatic pairs_t random_pairs();
    pairs_t flags;
    for (int p = 0; p < PHASES; p++) flags[p] = bps_pairs_t'(rand32() % 4);
    return flags;
  endfunction

  // Twin values: tied, or one apart either way, or apart by a random amount
  function automatic void set_twins(inout values_t v, input int best, input bit below,
                                    input longint floor_value);
    longint near_value;
    near_value = above(floor_value);
    v[twin_phase(best, below, TwinNear)] = ValueW'(near_value);
    case (rand32() % 4)
      0: v[twin_phase(best, below, TwinNear+1)] = ValueW'(near_value);
      1: v[twin_phase(best, below, TwinNear+1)] = ValueW'(near_value - 1);
      2: v[twin_phase(best, below, TwinNear+1)] = ValueW'(clamp(near_value + 1));
      default: v[twin_phase(best, below, TwinNear+1)] = ValueW'(above(floor_value));
    endcase
  endfunction

  function automatic values_t make_values(input int kind, inout pairs_t flags);
    values_t v;
    longint low;
    longint set[4];
    int b;
    int other;
    flags = random_pairs();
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

      KindMax: begin
        for (int p = 0; p < PHASES; p++) begin
          v[p] = (rand32() % 3 == 0) ? ValueW'(random_value()) : ValueW'(MaxValue);
        end
      end

      // One pair at a unique minimum and its twins close together
      default: begin  // KindTwin
        bit below;
        low = random_value() % (MaxValue - 2);
        b = int'(rand32() % PHASES);
        below = (rand32() % 2) == 1;
        for (int p = 0; p < PHASES; p++) v[p] = ValueW'(above(low));
        v[b] = ValueW'(low);
        set_twins(v, b, below, low + 1);
        flags[b].pair_b = below;
        flags[b].pair_a = !below;
        if ((rand32() % 4) == 0) flags[b] = bps_pairs_t'(rand32() % 4);
      end
    endcase
    return v;
  endfunction

  // Fixed vectors first: ties across every pair, the margin on both sides, zero and full scale,
  // then one pair of either kind at every test phase with its twins tied and one apart
  function automatic values_t directed_values(input int n, inout pairs_t flags);
    values_t v;
    int b;
    b = n % PHASES;
    flags = random_pairs();
    if (n >= DirectedTies) begin
      bit below;
      int variant;
      variant = (n - DirectedTies) / PHASES;
      below   = (variant % 2) == 1;
      for (int p = 0; p < PHASES; p++) v[p] = ValueW'(1000);
      v[b] = ValueW'(40);
      v[twin_phase(b, below, TwinNear)] = ValueW'(300);
      v[twin_phase(b, below, TwinNear+1)] = ValueW'(299 + variant / 2);
      flags[b].pair_b = below;
      flags[b].pair_a = !below;
      return v;
    end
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
  int pair_count[4];  // flags at the minimum
  int twin_far_count[2][2];  // [pair B][twin_far]
  int twin_ties[2];
  int twin_wraps[2];

  task automatic count(input values_t v, input pairs_t flags);
    int best;
    int partner;
    int below;
    int near_phase;
    int far_phase;
    longint best_value;
    longint gap;
    best = lowest_minimum(v);
    pair_count[int'(flags[best])]++;
    below = flags[best].pair_b ? 1 : 0;
    near_phase = twin_phase(best, below == 1, TwinNear);
    far_phase = twin_phase(best, below == 1, TwinNear + 1);
    twin_far_count[below][(v[far_phase]<v[near_phase])?1 : 0]++;
    if (v[far_phase] == v[near_phase]) twin_ties[below]++;
    if ((below == 1) ? far_phase > best : far_phase < best) twin_wraps[below]++;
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
  pairs_t pairs_q[$];
  int checks;

  task automatic compare();
    result_t e;
    values_t v;
    pairs_t  flags;
    e = expect_q.pop_front();
    v = vector_q.pop_front();
    flags = pairs_q.pop_front();
    if (index !== e.index || ambiguous !== e.ambiguous) begin
      for (int p = 0; p < PHASES; p++) $display("  values[%0d] = %0d", p, v[p]);
      $fatal(1, "vector %0d: index %0d ambiguous %0b, expected index %0d ambiguous %0b", checks,
             index, ambiguous, e.index, e.ambiguous);
    end
    if (one_pair !== e.one_pair || pair_b !== e.pair_b || twin_far !== e.twin_far) begin
      for (int p = 0; p < PHASES; p++) begin
        $display("  values[%0d] = %0d pairs (b %0b, a %0b)", p, v[p], flags[p].pair_b,
                 flags[p].pair_a);
      end
      $fatal(1,
             "vector %0d at index %0d: one_pair %0b pair_b %0b twin_far %0b, expected %0b %0b %0b",
             checks, e.index, one_pair, pair_b, twin_far, e.one_pair, e.pair_b, e.twin_far);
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
    for (int f = 0; f < 4; f++) pair_count[f] = 0;
    for (int below = 0; below < 2; below++) begin
      twin_far_count[below][0] = 0;
      twin_far_count[below][1] = 0;
      twin_ties[below] = 0;
      twin_wraps[below] = 0;
    end
    checks = 0;
    values = '0;
    pairs  = '0;

    for (int n = 0; n < Vectors + int'(Latency); n++) begin
      @(negedge clk);
      if (n >= int'(Latency)) compare();

      if (n < Directed) begin
        values = directed_values(n, pairs);
      end else if (n < Vectors) begin
        int kind;
        kind   = int'(rand32() % Kinds);
        values = make_values(kind, pairs);
        kind_vectors[kind]++;
      end else begin
        values = make_values(KindRandom, pairs);
        continue;
      end
      count(values, pairs);
      expect_q.push_back(reference(values, pairs));
      vector_q.push_back(values);
      pairs_q.push_back(pairs);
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
    for (int f = 0; f < 4; f++) begin
      if (pair_count[f] == 0) $fatal(1, "pair flags %0d never at the minimum", f);
    end
    for (int below = 0; below < 2; below++) begin
      if (twin_far_count[below][0] == 0 || twin_far_count[below][1] == 0)
        $fatal(1, "twin_far never both set and clear with the twins %s", below ? "below" : "above");
      if (twin_ties[below] == 0 || twin_wraps[below] == 0)
        $fatal(1, "twins %s never tied or never wrapped", below ? "below" : "above");
    end
    $display("PASS");
    $display("bps_argmin: %0d vectors checked at PHASES %0d, %0d ambiguous and %0d clear", checks,
             PHASES, ambiguous_count, clear_count);
    $display(
        "bps_argmin: %0d at the margin, %0d one beyond, %0d partner ties, %0d other ties, %0d across a pair",
        at_margin, beyond_margin, partner_ties, other_ties, span_ties);
    $display(
        "bps_argmin: twins above far %0d near %0d tied %0d wrapped %0d, below far %0d near %0d tied %0d wrapped %0d",
        twin_far_count[0][1], twin_far_count[0][0], twin_ties[0], twin_wraps[0],
        twin_far_count[1][1], twin_far_count[1][0], twin_ties[1], twin_wraps[1]);
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: argmin bench ran past %0d cycles", WatchdogCycles);
  end

endmodule
