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

void check_point(const Cplx& seen, const Cplx& expected, const char* what) {
  if (seen == expected) return;
  ++g_failures;
  std::printf("FAIL %s: expected (%lld, %lld), seen (%lld, %lld)\n", what,
              static_cast<long long>(expected.re), static_cast<long long>(expected.im),
              static_cast<long long>(seen.re), static_cast<long long>(seen.im));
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

// DECISIONS PER FORMAT
void test_decisions() {
  const int64_t level = 100;
  check_point(Demap::decide(FMT_BPSK, level, {50, -70}), {100, 0}, "BPSK decision");
  check_point(Demap::decide(FMT_BPSK, level, {-1, 30}), {-100, 0}, "BPSK negative decision");
  check_point(Demap::decide(FMT_BPSK, level, {0, -5}), {100, 0}, "BPSK zero is positive");
  check_point(Demap::decide(FMT_QPSK, level, {-3, 0}), {-100, 100}, "QPSK decision");
  check_point(Demap::decide(FMT_QPSK, level, {250, -250}), {100, -100}, "QPSK has no outer level");
  check_point(Demap::decide(FMT_8QAM, level, {201, -5}), {300, -100}, "8-QAM outer level");
  check_point(Demap::decide(FMT_8QAM, level, {200, 5}), {100, 100}, "8-QAM at 2L stays inner");
  check_point(Demap::decide(FMT_8QAM, level, {-201, 0}), {-300, 100}, "8-QAM negative outer");
  check_point(Demap::decide(FMT_8QAM, level, {-200, -250}), {-100, -100}, "8-QAM two-level y");
  check_point(Demap::decide(FMT_16QAM, level, {-250, 201}), {-300, 300}, "16-QAM outer");
  check_point(Demap::decide(FMT_16QAM, level, {0, -200}), {100, -100}, "16-QAM inner");
}

// METRICS AND CODES PER FORMAT
void check_codes(int format, const Cplx& s, const std::vector<int64_t>& expected, bool width4,
                 const char* what) {
  const std::vector<int64_t> lam = Demap::metrics(format, 128, s);
  check(lam.size() == expected.size(), what, expected.size(), lam.size());
  check(Demap::bits_per_symbol(format) == static_cast<int>(expected.size()), what, expected.size(),
        Demap::bits_per_symbol(format));
  for (size_t b = 0; b < lam.size() && b < expected.size(); ++b) {
    const int64_t c = Demap::code(lam[b], 16, width4);
    check(c == expected[b], what, expected[b], c);
  }
}

void test_format_codes() {
  // L = 128 and llr_scale 16, so a code is floor(lam / 16)
  check_codes(FMT_BPSK, {100, 77}, {6}, false, "BPSK code ignores y");
  check_codes(FMT_QPSK, {-50, 20}, {-4, 1}, false, "QPSK codes");
  check_codes(FMT_16QAM, {300, -100}, {15, -3, -7, 9}, false, "16-QAM codes");
  check_codes(FMT_16QAM, {300, -100}, {7, -3, -7, 7}, true, "16-QAM 4-bit codes");
  check_codes(FMT_8QAM, {-300, 50}, {-16, -3, 3}, false, "8-QAM noisy codes");

  // Every DP-8-QAM point: its decision, its codes and its label (b0 b1 b2)
  struct Point {
    int64_t x, y;
    const char* label;
    int64_t codes[3];
  };
  const Point points[8] = {
      {-384, 128, "110", {-16, -8, 8}}, {-128, 128, "100", {-8, 8, 8}},
      {128, 128, "000", {8, 8, 8}},     {384, 128, "010", {15, -8, 8}},
      {-384, -128, "111", {-16, -8, -8}}, {-128, -128, "101", {-8, 8, -8}},
      {128, -128, "001", {8, 8, -8}},   {384, -128, "011", {15, -8, -8}},
  };
  for (const Point& p : points) {
    const Cplx z{p.x, p.y};
    check_point(Demap::decide(FMT_8QAM, 128, z), z, "8-QAM point decides to itself");
    const std::vector<int64_t> lam = Demap::metrics(FMT_8QAM, 128, z);
    for (int b = 0; b < 3; ++b) {
      const int64_t c = Demap::code(lam[b], 16, false);
      check(c == p.codes[b], "8-QAM point code", p.codes[b], c);
      check((c < 0) == (p.label[b] == '1'), "8-QAM label bit", p.label[b] == '1', c < 0);
    }
  }
}

// SECTORS AND CORNER POINTS
void test_sectors() {
  check(sector(FMT_QPSK, {0, 0}) == 0, "QPSK sector 0", 0, sector(FMT_QPSK, {0, 0}));
  check(sector(FMT_QPSK, {-1, 0}) == 1, "QPSK sector 1", 1, sector(FMT_QPSK, {-1, 0}));
  check(sector(FMT_16QAM, {-1, -1}) == 2, "16-QAM sector 2", 2, sector(FMT_16QAM, {-1, -1}));
  check(sector(FMT_16QAM, {0, -1}) == 3, "16-QAM sector 3", 3, sector(FMT_16QAM, {0, -1}));
  check(sector(FMT_BPSK, {0, -5}) == 0, "BPSK sector at re 0", 0, sector(FMT_BPSK, {0, -5}));
  check(sector(FMT_BPSK, {-1, 5}) == 2, "BPSK left half plane", 2, sector(FMT_BPSK, {-1, 5}));
  check(sector(FMT_8QAM, {3, -100}) == 0, "8-QAM right half plane", 0, sector(FMT_8QAM, {3, -100}));
  check(sector(FMT_8QAM, {-300, -100}) == 2, "8-QAM left half plane", 2,
        sector(FMT_8QAM, {-300, -100}));

  check_point(Demap::corner(FMT_BPSK, 100), {100, 0}, "BPSK corner");
  check_point(Demap::corner(FMT_QPSK, 100), {100, 100}, "QPSK corner");
  check_point(Demap::corner(FMT_8QAM, 100), {300, 100}, "8-QAM corner");
  check_point(Demap::corner(FMT_16QAM, 100), {300, 300}, "16-QAM corner");
}

// FREQUENCY STATISTIC PER FORMAT
void test_foe() {
  const Cplx y{100, 50}, prev{60, -80};  // y * conj(prev) = 2000 + j11000
  check_point(Foe::term(FMT_BPSK, 128, y, prev), {-56, 21}, "BPSK term is w");
  check_point(Foe::term(FMT_QPSK, 128, y, prev), {5, -5}, "QPSK term is q");
  check_point(Foe::term(FMT_8QAM, 128, y, prev), {5, -5}, "8-QAM term is q of an inner pair");
  check_point(Foe::term(FMT_16QAM, 128, y, prev), {0, 0}, "16-QAM inner pair rounds to zero");

  // 98304 + j196608 clips v at sv 6 but not at sv 8
  const Cplx outer{384, 384}, outer_prev{384, -128};
  check_point(Foe::term(FMT_BPSK, 128, outer, outer_prev), {-2048, 2047}, "BPSK clipped w");
  check_point(Foe::term(FMT_QPSK, 128, outer, outer_prev), {8, -2048}, "QPSK clipped q");
  check_point(Foe::term(FMT_8QAM, 128, outer, outer_prev), {0, 0}, "8-QAM outer pair left out");

  // Two inner points at level 128 give |v|^2 = 2**18, half the bound
  const Cplx inner{128, 128}, inner_prev{128, -128};
  check_point(Foe::term(FMT_8QAM, 128, inner, inner_prev), {512, 0}, "8-QAM inner pair q");
  check_point(Foe::term(FMT_16QAM, 128, outer, outer_prev), {0, 0}, "16-QAM middle ring left out");

  // DP-16-QAM rings at level 128: |y|^2 below 6*128^2 inner, from 14*128^2 outer
  check(Foe::ring(128, {200, 220}) == 0, "16-QAM ring below 6L^2", 0, Foe::ring(128, {200, 220}));
  check(Foe::ring(128, {256, 192}) == 1, "16-QAM ring at 6L^2", 1, Foe::ring(128, {256, 192}));
  check(Foe::ring(128, {384, 286}) == 1, "16-QAM ring below 14L^2", 1, Foe::ring(128, {384, 286}));
  check(Foe::ring(128, {-384, -288}) == 2, "16-QAM ring from 14L^2", 2, Foe::ring(128, {-384, -288}));
  check(Foe::ring(64, {120, 120}) == 1, "16-QAM ring follows the level", 1, Foe::ring(64, {120, 120}));
  // Inner, mixed and outer pairs keep the shifts sv 8, sw 11, so q grows with the rings
  const Cplx corner{128, 128}, corner_prev{128, -128}, far{384, -384};
  check_point(Foe::term(FMT_16QAM, 128, corner, corner_prev), {0, 0}, "16-QAM inner pair q");
  check_point(Foe::term(FMT_16QAM, 128, corner, far), {3, 0}, "16-QAM mixed pair q");
  check_point(Foe::term(FMT_16QAM, 128, outer, far), {205, 0}, "16-QAM outer pair q");

  // DP-BPSK squares the sum of both polarizations' v. Sent as x = a + jb, y = ja + b, the
  // pair a = b = 1 after a = b = 1 gives v = 313 + 313 and w = 765, and a = 1, b = -1 after
  // it gives v = -312j + 313j and w = 0.
  const Cplx same[2] = {{100, 100}, {100, 100}};
  const Cplx turned[2] = {{100, -100}, {-100, 100}};
  check_point(Foe::term(FMT_BPSK, 128, same, same), {765, 0}, "BPSK w of the summed v");
  check_point(Foe::term(FMT_BPSK, 128, turned, same), {0, 0}, "BPSK v that cancel");
  check_point(Foe::term(FMT_QPSK, 128, same, same), {142, 0}, "QPSK sums q per polarization");

  check(Foe::frequency_of(FMT_BPSK, -1001) == -501, "BPSK f = a >>> 1", -501,
        Foe::frequency_of(FMT_BPSK, -1001));
  check(Foe::frequency_of(FMT_8QAM, 1001) == 250, "8-QAM f = a >>> 2", 250,
        Foe::frequency_of(FMT_8QAM, 1001));
  check(Foe::frequency_of(FMT_QPSK, -1001) == -251, "QPSK f = a >>> 2", -251,
        Foe::frequency_of(FMT_QPSK, -1001));
  check(Foe::frequency_of(FMT_16QAM, 1001) == 250, "16-QAM f = a >>> 2", 250,
        Foe::frequency_of(FMT_16QAM, 1001));

  // Whole restart block with foe_alpha 0, so the average is the block statistic
  Params params;
  params.syms = 8;
  const Cplx pattern[4][2] = {{{60, -80}, {100, 50}},
                              {{60, -80}, {100, 50}},
                              {{60, -80}, {100, 50}},
                              {{384, -384}, {128, 128}}};
  const Cplx expected[4] = {{-392, 21}, {35, -5}, {35, -5}, {21, 0}};
  for (int format = 0; format < 4; ++format) {
    Config cfg;
    cfg.format = format;
    cfg.foe_alpha = 0;
    SymBlock y(2, std::vector<Cplx>(8));
    for (int k = 0; k < 8; ++k) y[0][k] = pattern[format][k % 2];
    Foe foe(params);
    std::vector<int64_t> phi;
    foe.process(cfg, y, phi);
    check_point(foe.average(), expected[format], "block statistic per format");
  }

  // The average keeps foe_alpha fraction bits and subtracts its rounded shift:
  // 35 - rnd(35, 3) = 31, -5 - rnd(-5, 3) = -4, then 31 - 4 = 27 and -4 - 0 = -4
  {
    Config cfg;
    cfg.format = FMT_QPSK;
    cfg.foe_alpha = 3;
    cfg.foe_en = true;
    SymBlock y(2, std::vector<Cplx>(8));
    for (int k = 0; k < 8; ++k) y[0][k] = pattern[FMT_QPSK][k % 2];
    Foe foe(params);
    std::vector<int64_t> phi;
    foe.process(cfg, y, phi);
    check_point(foe.average(), {35, -5}, "average after the restart block");
    SymBlock silent(2, std::vector<Cplx>(8));
    foe.process(cfg, silent, phi);
    check_point(foe.average(), {31, -4}, "average decays by its own shift");
    foe.process(cfg, silent, phi);
    check_point(foe.average(), {27, -4}, "average decays by its rounded shift");
    check(Foe::mean_of(-12, 3) == -1 && Foe::mean_of(-13, 3) == -2 && Foe::mean_of(7, 0) == 7,
          "mean rounds half up", -1, Foe::mean_of(-12, 3));
    // The mean's shift follows floor(log2(blocks)) until it reaches foe_alpha
    check(Foe::mean_shift(10, 1) == 0, "mean shift after one block", 0, Foe::mean_shift(10, 1));
    check(Foe::mean_shift(10, 3) == 1, "mean shift after three blocks", 1, Foe::mean_shift(10, 3));
    check(Foe::mean_shift(10, 4) == 2, "mean shift after four blocks", 2, Foe::mean_shift(10, 4));
    check(Foe::mean_shift(10, 32768) == 10, "mean shift at foe_alpha", 10, Foe::mean_shift(10, 32768));
    check(Foe::mean_shift(15, 32767) == 14, "mean shift below 2^15 blocks", 14,
          Foe::mean_shift(15, 32767));
    check(Foe::mean_shift(15, 32768) == 15, "mean shift at 2^15 blocks", 15,
          Foe::mean_shift(15, 32768));
  }

  // A zero mean gives angle 0, not the CORDIC's answer for (0, 0)
  {
    Config cfg;
    cfg.format = FMT_16QAM;
    cfg.foe_alpha = 4;
    cfg.foe_en = true;
    SymBlock silent(2, std::vector<Cplx>(8));
    Foe foe(params);
    std::vector<int64_t> phi;
    foe.process(cfg, silent, phi);
    check(foe.frequency() == 0, "zero mean gives zero frequency", 0, foe.frequency());
  }
}

// RADIUS-DIRECTED RINGS AND ERROR
void test_rings() {
  // L = 128 puts the rings at 128, 640 and 1152
  check(Adapt::ring(FMT_16QAM, 128, 384) == 2, "tie between rings 2 and 10", 2,
        Adapt::ring(FMT_16QAM, 128, 384));
  check(Adapt::ring(FMT_16QAM, 128, 385) == 10, "past the 2/10 tie", 10,
        Adapt::ring(FMT_16QAM, 128, 385));
  check(Adapt::ring(FMT_16QAM, 128, 896) == 10, "tie between rings 10 and 18", 10,
        Adapt::ring(FMT_16QAM, 128, 896));
  check(Adapt::ring(FMT_16QAM, 128, 897) == 18, "past the 10/18 tie", 18,
        Adapt::ring(FMT_16QAM, 128, 897));
  check(Adapt::ring(FMT_8QAM, 128, 5000) == 10, "8-QAM has no ring 18", 10,
        Adapt::ring(FMT_8QAM, 128, 5000));
  check(Adapt::ring(FMT_QPSK, 128, 5000) == 2, "QPSK ring", 2, Adapt::ring(FMT_QPSK, 128, 5000));
  check(Adapt::ring(FMT_BPSK, 128, 0) == 1, "BPSK ring", 1, Adapt::ring(FMT_BPSK, 128, 0));

  // L = 100 puts the rings at 78, 390 and 703
  check(Adapt::ring(FMT_16QAM, 100, 234) == 2, "L 100 tie at 234", 2,
        Adapt::ring(FMT_16QAM, 100, 234));
  check(Adapt::ring(FMT_16QAM, 100, 546) == 10, "L 100 at 546", 10,
        Adapt::ring(FMT_16QAM, 100, 546));
  check(Adapt::ring(FMT_16QAM, 100, 547) == 18, "L 100 at 547", 18,
        Adapt::ring(FMT_16QAM, 100, 547));

  check_point(Adapt::radius_error(FMT_16QAM, 128, {300, -100}), {1172, -391},
              "16-QAM error, m 390");
  check_point(Adapt::radius_error(FMT_BPSK, 128, {100, 10}), {39, 4}, "BPSK error, m 39");
  check_point(Adapt::radius_error(FMT_QPSK, 128, {100, -120}), {52, -62}, "QPSK error, m 95");
  check_point(Adapt::radius_error(FMT_8QAM, 100, {-250, 90}), {-449, 162}, "8-QAM error, m 275");
  check_point(Adapt::radius_error(FMT_16QAM, 128, {2000, 0}), {-2048, 0},
              "radius error saturates");
}

// UPDATE DELAY AND PERIOD
void test_update_delay() {
  Config cfg;
  const int smallest[9] = {0, 1, 2, 3, 3, 3, 4, 4, 4};  // shortest legal period per share, log2
  for (int groups = 1; groups <= 8; ++groups) {
    cfg.groups = groups;
    check(cfg.delay() == 12 * groups, "D = 12 blocks per group", 12 * groups, cfg.delay());
    cfg.upd_log2 = smallest[groups];
    check(cfg.update_legal(), "shortest legal period accepted", smallest[groups], cfg.upd_log2);
    cfg.upd_log2 = smallest[groups] - 1;
    check(!cfg.update_legal(), "period below it refused", smallest[groups] - 1, cfg.upd_log2);
  }
  cfg.groups = 8;
  cfg.upd_log2 = 4;
  check(cfg.update_legal(), "reset period legal at eight groups", 128, kPending << cfg.upd_log2);
}

// ADAPTATION MODES
struct AdaptCase {
  Params params;
  Block ext;
  SymBlock y, s, d;
  std::vector<std::vector<int64_t>> theta;

  AdaptCase() {
    params.syms = 8;
    params.taps = 7;
    params.phases = 8;
    // The only nonzero input sample, seen by tap 3 of adapted symbol 0 (off is 1)
    ext.assign(2, std::vector<Cplx>(2 * 8 + 6));
    ext[0][4] = {2, 1};
    y.assign(2, std::vector<Cplx>(8));
    s.assign(2, std::vector<Cplx>(8, Cplx{100, 30}));
    d.assign(2, std::vector<Cplx>(8, Cplx{128, 0}));
    theta.assign(2, std::vector<int64_t>(8, 0));
  }

  TapSet run(const Config& cfg, bool* formed, Adapt::Mode* mode) {
    Adapt adapt(params);
    *mode = adapt.mode(cfg);
    TapSet delta(params.taps);
    *formed = adapt.process(cfg, 0, ext, y, s, d, theta, delta);
    return delta;
  }
};

void test_modes() {
  Config cfg;
  cfg.upd_log2 = 0;
  cfg.cma_periods = 0;
  cfg.mu_cma = 0;
  cfg.mu_dd = 0;
  bool formed = false;
  Adapt::Mode mode = Adapt::CMA;

  // Decision-directed, eps = 28 - j30 on adapted symbol 0, so G = eps * conj(2 + j) = 26 - j88
  AdaptCase dd;
  cfg.format = FMT_QPSK;
  TapSet delta = dd.run(cfg, &formed, &mode);
  check(formed && mode == Adapt::DECISION, "rde clear gives decision-directed", Adapt::DECISION,
        mode);
  check_point(delta.at(0, 0, 3), {26, -88}, "QPSK X update");
  check_point(delta.at(1, 0, 3), {26, -88}, "QPSK Y output adapts on its own");
  check_point(delta.at(1, 1, 3), {0, 0}, "QPSK Y from Y untouched");

  cfg.format = FMT_BPSK;
  delta = dd.run(cfg, &formed, &mode);
  check_point(delta.at(0, 0, 3), {26, -88}, "BPSK X update");
  check_point(delta.at(1, 1, 3), {26, 88}, "BPSK Y follows X by orthogonality");
  check_point(delta.at(1, 0, 3), {0, 0}, "BPSK Y error is zero");

  // Radius-directed on 16-QAM, error 1172 - j391 on both outputs, with the CMA step of 1
  AdaptCase radius;
  radius.y[0][0] = radius.y[1][0] = {300, -100};
  cfg.format = FMT_16QAM;
  cfg.rde = 1;
  cfg.mu_cma = 1;
  cfg.mu_dd = 0;
  delta = radius.run(cfg, &formed, &mode);
  check(mode == Adapt::RADIUS, "rde set gives radius-directed", Adapt::RADIUS, mode);
  check_point(delta.at(0, 0, 3), {977, -977}, "radius update with mu_cma");
  check_point(delta.at(1, 0, 3), {977, -977}, "radius update of output Y");

  cfg.cma_periods = 1;
  check(radius.run(cfg, &formed, &mode).at(1, 0, 3) == Cplx{0, 0} && mode == Adapt::CMA,
        "CMA before cma_periods", Adapt::CMA, mode);

  // LIVE bit 3 follows the last block
  Adapt adapt(radius.params);
  TapSet unused(radius.params.taps);
  cfg.cma_periods = 1;
  adapt.process(cfg, 0, radius.ext, radius.y, radius.s, radius.d, radius.theta, unused);
  check(!adapt.last_past_cma(), "first block in CMA", 0, adapt.last_past_cma());
  adapt.process(cfg, 1, radius.ext, radius.y, radius.s, radius.d, radius.theta, unused);
  check(adapt.last_past_cma(), "second block past CMA", 1, adapt.last_past_cma());

  check(Config::decode(0, 1u << 28, 0, 0).rde == 1, "CFG1 bit 28 is rde", 1,
        Config::decode(0, 1u << 28, 0, 0).rde);
  check(Config::decode(0, 0x0FFFFFFF, 0, 0).rde == 0, "rde clear below bit 28", 0,
        Config::decode(0, 0x0FFFFFFF, 0, 0).rde);
}

// PHASE SEARCH STEP
void test_bps() {
  check(Bps::step(FMT_QPSK, 16) == 16 && Bps::step(FMT_16QAM, 16) == 16, "quarter-turn step, 16",
        16, Bps::step(FMT_QPSK, 16));
  check(Bps::step(FMT_BPSK, 16) == 32 && Bps::step(FMT_8QAM, 16) == 32, "half-turn step, 16", 32,
        Bps::step(FMT_BPSK, 16));
  check(Bps::step(FMT_QPSK, 8) == 32 && Bps::step(FMT_8QAM, 8) == 64, "steps, 8", 64,
        Bps::step(FMT_8QAM, 8));
  check(Bps::step(FMT_16QAM, 32) == 8 && Bps::step(FMT_BPSK, 32) == 16, "steps, 32", 16,
        Bps::step(FMT_BPSK, 32));

  // Eight symbols at +90 degrees, PHASES 8. BPSK finds b 0 (-90 degrees, st 64) with distance 0,
  // QPSK and 16-QAM b 0 (-45 degrees, st 32), and 8-QAM ties b 2 and b 6 (-45 and +45 degrees).
  Params params;
  params.syms = 8;
  params.phases = 8;
  const Cplx expected_s[4] = {{-128, 0}, {-90, 91}, {-90, 91}, {-90, 91}};
  const int64_t expected_u[4] = {0, 0, 2, 0};
  const int64_t expected_theta[4] = {768 * 64, 896 * 64, 896 * 64, 896 * 64};
  for (int format = 0; format < 4; ++format) {
    Config cfg;
    cfg.format = format;
    Bps bps(params);
    const SymBlock z(2, std::vector<Cplx>(8, Cplx{0, 128}));
    const std::vector<int64_t> phi(8, 0);
    SymBlock s, d;
    std::vector<std::vector<int64_t>> theta;
    bps.process(cfg, z, phi, s, d, theta);
    check_point(s[0][3], expected_s[format], "phase search output");
    check_point(s[1][7], expected_s[format], "phase search output, Y");
    check(bps.unwrapped(0) == expected_u[format], "unwrap", expected_u[format], bps.unwrapped(0));
    check(theta[0][0] == expected_theta[format], "total phase", expected_theta[format],
          theta[0][0]);
  }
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
  int format = FMT_QPSK;
  int pilot_period = 0;
  bool swap = false;
  int quarter_turns = 0;
};

// Component level from two Gray bits (sign, outer), in units of the input amplitude
int64_t level_of(int sign, int outer) { return (sign ? -1 : 1) * (outer ? 3 : 1); }

// Sent point and its bits in output order, for the format's labels
Cplx data_symbol(int format, unsigned v, int64_t amplitude, std::vector<int>& bits) {
  const int n = Demap::bits_per_symbol(format);
  bits.clear();
  for (int b = 0; b < n; ++b) bits.push_back((v >> (n - 1 - b)) & 1);
  switch (format) {
    case FMT_BPSK: return {amplitude * level_of(bits[0], 0), 0};
    case FMT_QPSK: return {amplitude * level_of(bits[0], 0), amplitude * level_of(bits[1], 0)};
    case FMT_8QAM:
      return {amplitude * level_of(bits[0], bits[1]), amplitude * level_of(bits[2], 0)};
    default:
      return {amplitude * level_of(bits[0], bits[1]), amplitude * level_of(bits[2], bits[3])};
  }
}

// X sends (C, C) and Y sends (C, -C)
Cplx pilot_symbol(int format, int pol, int pos, int64_t amplitude) {
  const Cplx c = Demap::corner(format, amplitude);
  if (pol == 0 || pos == 0) return c;
  return {-c.re, -c.im};
}

int chain(const Channel& ch, int blocks, int64_t* lock_symbol) {
  const Params params;  // defaults
  const int syms = params.syms;
  const int lag = ((params.taps - 1) / 2) / 2;  // output lane k carries symbol k - lag
  const int64_t amplitude = 32;  // centre tap gain 4 puts it on L = 128
  const int64_t radius[4] = {64, 128, 555, 845};
  const int bits_per_symbol = Demap::bits_per_symbol(ch.format);
  Config cfg;
  cfg.format = ch.format;
  cfg.cma_radius = radius[ch.format];
  cfg.groups = 1;
  cfg.foe_en = 0;
  cfg.pilot_period = ch.pilot_period;

  std::mt19937 rng(7);
  std::vector<std::vector<int>> bits[2];
  std::vector<Cplx> points[2];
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
        std::vector<int> sent;
        if (pos == 0 || pos == 1) {
          sym[p] = pilot_symbol(ch.format, p, pos, amplitude);
        } else {
          sym[p] = data_symbol(ch.format, rng(), amplitude, sent);
        }
        bits[p].push_back(sent);
        points[p].push_back({4 * sym[p].re, 4 * sym[p].im});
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
    SymBlock demapped;
    std::vector<bool> removed;
    ctx.demapper_input(demapped, removed);
    int field = 0;
    for (int k = 0; k < syms; ++k) {
      const int m = b * syms + k - lag;
      if (m < 0) {
        field += 2 * bits_per_symbol;
        continue;
      }
      const bool pilot_lane = ch.pilot_period && is_pilot[m];
      check(removed[k] == pilot_lane, "pilot flag of the demapper input", pilot_lane, removed[k]);
      if (pilot_lane) continue;
      for (int p = 0; p < 2; ++p) {
        const Cplx d = Demap::decide(ch.format, cfg.sym_level, demapped[p][k]);
        check_point(d, points[p][m], "demapper input decides to the sent point");
        bool wrong = false;
        for (int bit = 0; bit < bits_per_symbol; ++bit)
          wrong |= (ctx.demap().fields()[field++] < 0) != (bits[p][m][bit] == 1);
        if (wrong) ++errors;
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

  // Every format, swapped and turned by its symmetry angle
  const char* names[4] = {"BPSK", "QPSK", "8-QAM", "16-QAM"};
  char what[80];
  for (int format = 0; format < 4; ++format) {
    Channel turned;
    turned.format = format;
    std::snprintf(what, sizeof what, "%s symbols in error without pilots", names[format]);
    int errors = chain(turned, 40, &lock);
    check(errors == 0, what, 0, errors);

    turned.pilot_period = 40;
    turned.swap = true;
    turned.quarter_turns = half_turn(format) ? 2 : 1;
    std::snprintf(what, sizeof what, "%s symbols in error after lock, swapped and turned",
                  names[format]);
    errors = chain(turned, 60, &lock);
    check(errors == 0, what, 0, errors);
    std::snprintf(what, sizeof what, "%s locks within 11 frames", names[format]);
    check(lock > 0 && lock <= 11 * 40, what, 11 * 40, lock);
  }
}

}  // namespace

int main() {
  test_trig();
  test_codes();
  test_decisions();
  test_format_codes();
  test_sectors();
  test_foe();
  test_rings();
  test_update_delay();
  test_modes();
  test_bps();
  test_cordic();
  test_chain();
  if (g_failures) {
    std::printf("pf_model_selftest: %d failures\n", g_failures);
    return 1;
  }
  std::printf("PASS pf_model_selftest\n");
  return 0;
}
