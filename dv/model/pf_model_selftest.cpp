#include <cmath>
#include <cstdio>
#include <random>

#include "pf_context.h"

using namespace pf;

namespace {

int g_failures = 0;

void check(bool ok, const char* what, long long expected, long long seen) {
  if (ok) return;
  ++g_failures;
  std::printf("FAIL %s: expected %lld, seen %lld\n", what, expected, seen);
}

// TABLE AND ROTATIONS
void test_trig() {
  const Trig& t = Trig::table();
  check(t.cos_t(0) == 1024, "cos_t[0]", 1024, t.cos_t(0));
  check(t.sin_t(256) == 1024, "sin_t[256]", 1024, t.sin_t(256));
  check(t.cos_t(128) == 724, "cos_t[128]", 724, t.cos_t(128));
  check(t.sin_t(512) == 0, "sin_t[512]", 0, t.sin_t(512));
  check(t.cos_t(512) == -1024, "cos_t[512]", -1024, t.cos_t(512));
  const Cplx z{300, -200};
  const Cplx r = derot(z, 256);  // minus a quarter turn
  check(r.re == -200 && r.im == -300, "derot quarter turn re", -200, r.re);
  const Cplx back = rot(r, 256, 12);
  check(back == z, "rot undoes derot", z.re, back.re);
  check(sat(5000, 12) == 2047 && sat(-5000, 12) == -2048, "sat", 2047, sat(5000, 12));
  check(rnd(-3, 1) == -1 && rnd(3, 1) == 2 && rnd(-5, 2) == -1, "rnd half up", -1, rnd(-3, 1));
  check(shr(-1, 4) == -1, "floor shift", -1, shr(-1, 4));
}

// LLR CODES
void test_codes() {
  check(Demap::code(100, 16, false) == 6, "code 100*16", 6, Demap::code(100, 16, false));
  check(Demap::code(-100, 16, false) == -7, "code -100*16", -7, Demap::code(-100, 16, false));
  check(Demap::code(300, 255, false) == 15, "code saturates at 15", 15, Demap::code(300, 255, false));
  check(Demap::code(-300, 255, false) == -16, "code saturates at -16", -16, Demap::code(-300, 255, false));
  check(Demap::code(300, 255, true) == 7, "4-bit code saturates at 7", 7, Demap::code(300, 255, true));
  check(Demap::code(-300, 255, true) == -8, "4-bit code saturates at -8", -8, Demap::code(-300, 255, true));
  check(Demap::code(0, 16, false) == 0, "code of zero", 0, Demap::code(0, 16, false));
  check(Demap::code(-1, 1, false) == -1, "code of -1", -1, Demap::code(-1, 1, false));
}

// CORDIC AGAINST ATAN2
void test_cordic() {
  const double pi = std::acos(-1.0);
  for (int step = 0; step < 64; ++step) {
    const double angle = -pi + (step + 0.37) * 2 * pi / 64;
    const int64_t x = std::llround(250000 * std::cos(angle));
    const int64_t y = std::llround(250000 * std::sin(angle));
    const double ideal = std::atan2(double(y), double(x)) * 65536 / (2 * pi);
    const int64_t a = Foe::cordic(x, y);
    double error = std::fabs(a - ideal);
    error = std::min(error, 65536 - error);
    check(error <= 4, "CORDIC angle within 4 LSB", std::llround(ideal), a);
  }
}

// CONSTELLATION INPUT THROUGH THE WHOLE CHAIN
struct Channel {
  int pilot_period = 0;
  bool swap = false;
  int quarter_turns = 0;
};

Cplx pilot_symbol(int pol, int pos, int64_t amplitude) {
  if (pol == 0 || pos == 0) return {amplitude, amplitude};
  return {-amplitude, -amplitude};
}

int chain(const Channel& ch, int blocks, int64_t* lock_symbol) {
  const Params params;  // defaults
  const int syms = params.syms;
  const int lag = ((params.taps - 1) / 2) / 2;  // output lane k carries symbol k - lag
  const int64_t amplitude = 32;  // centre tap gain 4 puts it on L = 128
  Config cfg;
  cfg.groups = 1;
  cfg.foe_en = 0;
  cfg.pilot_period = ch.pilot_period;

  std::mt19937 rng(7);
  std::vector<int> bits[2];
  std::vector<bool> is_pilot;
  Context ctx(params);
  ctx.restart(0);
  int errors = 0;
  *lock_symbol = -1;
  for (int b = 0; b < blocks; ++b) {
    Block in(2, std::vector<Cplx>(2 * syms));
    for (int k = 0; k < syms; ++k) {
      const int m = b * syms + k;
      const int pos = ch.pilot_period ? m % ch.pilot_period : -1;
      Cplx sym[2];
      for (int p = 0; p < 2; ++p) {
        if (pos == 0 || pos == 1) {
          sym[p] = pilot_symbol(p, pos, amplitude);
          bits[p].push_back(-1);
        } else {
          const int v = rng() & 3;
          bits[p].push_back(v);
          sym[p] = {(v & 2) ? -amplitude : amplitude, (v & 1) ? -amplitude : amplitude};
        }
      }
      is_pilot.push_back(pos == 0 || pos == 1);
      for (int p = 0; p < 2; ++p) {
        Cplx z = sym[ch.swap ? 1 - p : p];
        for (int q = 0; q < ch.quarter_turns; ++q) z = {-z.im, z.re};
        in[p][2 * k] = z;
      }
    }
    const bool was_locked = ctx.pilot().locked();
    ctx.process(cfg, b, in);
    if (ctx.pilot().locked() && *lock_symbol < 0) *lock_symbol = int64_t(b + 1) * syms;

    // Compare the sign bits of blocks that start locked, or of every block without pilots
    if (ch.pilot_period && !was_locked) continue;
    int field = 0;
    for (int k = 0; k < syms; ++k) {
      const int m = b * syms + k - lag;
      if (m < 0) {
        field += 4;
        continue;
      }
      if (ch.pilot_period && is_pilot[m]) continue;
      for (int p = 0; p < 2; ++p) {
        const int v = bits[p][m];
        const int b0 = ctx.demap().fields()[field++] < 0;
        const int b1 = ctx.demap().fields()[field++] < 0;
        if (b0 != ((v >> 1) & 1) || b1 != (v & 1)) ++errors;
      }
    }
    check(field == ctx.demap().count(), "fields used", ctx.demap().count(), field);
  }
  return errors;
}

void test_chain() {
  int64_t lock = 0;
  check(chain(Channel{}, 40, &lock) == 0, "spike taps give the sent decisions", 0, 1);

  Channel pilots;
  pilots.pilot_period = 40;
  check(chain(pilots, 60, &lock) == 0, "bits after lock", 0, 1);
  check(lock > 0 && lock <= 11 * 40, "lock within 11 frames", 11 * 40, lock);

  Channel swapped = pilots;
  swapped.swap = true;
  swapped.quarter_turns = 1;
  check(chain(swapped, 60, &lock) == 0, "swap and rotation corrected", 0, 1);
  check(lock > 0, "locks when swapped", 1, lock);
}

}  // namespace

int main() {
  test_trig();
  test_codes();
  test_cordic();
  test_chain();
  if (g_failures) {
    std::printf("pf_model_selftest: %d failures\n", g_failures);
    return 1;
  }
  std::printf("PASS pf_model_selftest\n");
  return 0;
}
