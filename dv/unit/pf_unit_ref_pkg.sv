// Random numbers and reference arithmetic shared by the unit benches.
package pf_unit_ref_pkg;
  import pf_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  typedef struct {
    longint re;
    longint im;
  } value_t;

  // RANDOM NUMBERS
  logic [31:0] rng_state = 32'h5eed_0b95;

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic void seed_random(input logic [31:0] seed);
    rng_state = (seed == '0) ? 32'h1 : seed;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % 32'(high - low + 1));
  endfunction

  function automatic real uniform();
    return real'(rand32() % 32'd1000000) / 1000000.0;
  endfunction

  // PHASOR TABLE
  function automatic longint round_away(input real x);
    return (x >= 0.0) ? longint'($floor(x + 0.5)) : -longint'($floor(-x + 0.5));
  endfunction

  function automatic longint cos_t(input longint m);
    return round_away(1024.0 * $cos(2.0 * Pi * real'(m) / 1024.0));
  endfunction

  function automatic longint sin_t(input longint m);
    return round_away(1024.0 * $sin(2.0 * Pi * real'(m) / 1024.0));
  endfunction

  // ARITHMETIC
  function automatic longint sat12(input longint x);
    if (x > 2047) return 2047;
    if (x < -2048) return -2048;
    return x;
  endfunction

  function automatic longint modulo(input longint x, input longint m);
    longint r;
    r = x % m;
    return (r < 0) ? r + m : r;
  endfunction

  function automatic value_t derot(input value_t v, input longint m);
    value_t result;
    result.re = sat12((v.re * cos_t(m) + v.im * sin_t(m) + 512) >>> 10);
    result.im = sat12((v.im * cos_t(m) - v.re * sin_t(m) + 512) >>> 10);
    return result;
  endfunction

  function automatic longint point(input bit four, input int level);
    logic [31:0] bits;
    longint magnitude;
    bits = rand32();
    magnitude = (four && bits[0]) ? 3 * level : level;
    return bits[1] ? magnitude : -magnitude;
  endfunction

  function automatic bit half_turn(input pf_format_e format);
    return (format == FMT_BPSK) || (format == FMT_8QAM);
  endfunction

endpackage
