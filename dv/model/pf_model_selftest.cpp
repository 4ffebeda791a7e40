#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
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
    foe.estimate(cfg, 0, FrameState(), y);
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
    foe.estimate(cfg, 0, FrameState(), y);
    check_point(foe.average(), {35, -5}, "average after the restart block");
    SymBlock silent(2, std::vector<Cplx>(8));
    foe.estimate(cfg, 0, FrameState(), silent);
    check_point(foe.average(), {31, -4}, "average decays by its own shift");
    foe.estimate(cfg, 0, FrameState(), silent);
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
    foe.estimate(cfg, 0, FrameState(), silent);
    check(foe.frequency() == 0, "zero mean gives zero frequency", 0, foe.frequency());
  }
}

// PILOT LANES OF THE FREQUENCY STATISTIC
// A pair that gives a nonzero term in the format, placed on lane j with zeros around it, so
// that lane j alone adds to the statistic. Lane 0 pairs with the last symbol of block n - 1.
Cplx marked_statistic(int format, int period, int64_t n, const FrameState& frame, int lane) {
  const Cplx now[4] = {{100, 100}, {100, 50}, {128, 128}, {384, 384}};
  const Cplx before[4] = {{100, 100}, {60, -80}, {128, -128}, {384, -384}};
  const int pols = format == FMT_BPSK ? 2 : 1;
  Params params;
  Config cfg;
  cfg.format = format;
  cfg.pilot_period = period;
  cfg.foe_alpha = 0;
  Foe foe(params);
  SymBlock y(2, std::vector<Cplx>(params.syms));
  if (lane == 0) {
    for (int p = 0; p < pols; ++p) y[p][params.syms - 1] = before[format];
    foe.estimate(cfg, n - 1, FrameState(), y);
    y.assign(2, std::vector<Cplx>(params.syms));
  } else {
    for (int p = 0; p < pols; ++p) y[p][lane - 1] = before[format];
  }
  for (int p = 0; p < pols; ++p) y[p][lane] = now[format];
  foe.estimate(cfg, n, frame, y);
  return foe.average();
}

// Lanes that add nothing to the statistic of block n, with the pilot at qp
std::vector<int> masked_lanes(int format, int period, int64_t n, bool locked, int qp) {
  const Cplx alone[4] = {{765, 0}, {5, -5}, {512, 0}, {205, 0}};
  std::vector<int> lanes;
  for (int k = 0; k < Params().syms; ++k) {
    const Cplx stat = marked_statistic(format, period, n, {locked, qp}, k);
    if (stat == Cplx{}) {
      lanes.push_back(k);
    } else {
      check_point(stat, alone[format], "statistic of a lane left in");
    }
  }
  return lanes;
}

void test_foe_pilot_lanes() {
  struct MaskCase {
    int period;
    int64_t n;
    int qp;
    std::vector<int> lanes;
    const char* what;
  };
  // P = 32. Lane k of block n sits at frame position (32n + k) mod N.
  const MaskCase cases[] = {
      {40, 0, 5, {5, 6, 7}, "qp 5: lanes at qp, qp + 1 and qp + 2"},
      {40, 0, 0, {0, 1, 2}, "qp 0 in the first block"},
      {40, 1, 39, {7, 8, 9}, "qp N - 1: positions 39, 0 and 1"},
      {40, 1, 38, {6, 7, 8}, "qp N - 2: positions 38, 39 and 0"},
      {40, 1, 0, {8, 9, 10}, "qp 0 after the frame boundary"},
      {40, 1, 25, {}, "qp 25: no pilot lane in block 1"},
      {40, 1, 22, {30, 31}, "qp 22: the third lane is in block 2"},
      {40, 0, 30, {30, 31}, "qp 30: two lanes at the end of block 0"},
      {40, 1, 30, {0}, "qp 30: the third lane starts block 1"},
      {40, 2, 30, {6, 7, 8}, "qp 30 in block 2, from position 24"},
      {64, 1, 63, {31}, "qp 63: the last lane of block 1"},
      {64, 2, 63, {0, 1}, "qp 63: the first two lanes of block 2"},
      {64, 2, 62, {0}, "qp 62: one lane of block 2"},
      {256, 7, 255, {31}, "N 256, qp 255 on the last lane"},
      {256, 8, 255, {0, 1}, "N 256, qp 255 wraps into block 8"},
      {256, 3, 100, {4, 5, 6}, "N 256, qp 100"},
      {256, 11, 100, {4, 5, 6}, "N 256, the same lanes a frame later"},
      {256, 4, 100, {}, "N 256, a block without pilots"},
      {40, 65536, 5, {13, 14, 15}, "block 2^16 keeps the frame position"},
  };
  const char* names[4] = {"BPSK", "QPSK", "8-QAM", "16-QAM"};
  char what[160];
  for (int format = 0; format < 4; ++format) {
    for (const MaskCase& c : cases) {
      const std::vector<int> lanes = masked_lanes(format, c.period, c.n, true, c.qp);
      std::snprintf(what, sizeof what, "%s %s", names[format], c.what);
      check(lanes == c.lanes, what, c.lanes.empty() ? -1 : c.lanes[0],
            lanes.empty() ? -1 : lanes[0]);
      check(lanes.size() == c.lanes.size(), what, c.lanes.size(), lanes.size());
    }
    std::snprintf(what, sizeof what, "%s keeps every lane while not locked", names[format]);
    check(masked_lanes(format, 40, 0, false, 5).empty(), what, 0, 1);
    std::snprintf(what, sizeof what, "%s keeps every lane without pilots", names[format]);
    check(masked_lanes(format, 0, 0, true, 5).empty(), what, 0, 1);
  }

  check(Foe::pilot_pair(40, 32, 7, 39) && Foe::pilot_pair(40, 32, 9, 39) &&
            !Foe::pilot_pair(40, 32, 10, 39) && !Foe::pilot_pair(40, 32, 6, 39),
        "pilot pairs of qp 39 at position 32", 1, 0);
}

// FRAME STATE AND FREQUENCY CARRIED BY THE RECORDS
void test_update_frame() {
  Params params;
  Ffe ffe(params);
  TapSet step(params.taps);
  step.at(0, 0, 2) = {3, -5};
  const TapSet zero(params.taps);
  ffe.schedule(20, {zero, 700, {true, 7}});
  ffe.schedule(36, {step, 700, {false, 3}});
  ffe.schedule(52, {zero, -1200, {true, 39}});
  for (int64_t n = 0; n < 60; ++n) {
    ffe.apply_due(n);
    const bool locked = (n >= 20 && n < 36) || n >= 52;
    const int position = n < 20 ? 0 : (n < 36 ? 7 : (n < 52 ? 3 : 39));
    const int64_t frequency = n < 20 ? 0 : (n < 52 ? 700 : -1200);
    check(ffe.frame().locked == locked, "frame state changes at the applying block", locked, n);
    check(ffe.frame().position == position, "pilot position of the applied record", position,
          ffe.frame().position);
    check(ffe.frequency() == frequency, "applied frequency changes at the applying block", frequency,
          ffe.frequency());
    check_point(ffe.taps().at(0, 0, 2), n < 36 ? Cplx{} : Cplx{3, -5}, "delta applied at its block");
  }
  check(ffe.records_applied() == 3, "records applied", 3, ffe.records_applied());
  check(ffe.zero_deltas_applied() == 2, "records applied with a zero delta", 2,
        ffe.zero_deltas_applied());
  check(ffe.frequency_changes() == 2, "records that changed the frequency", 2,
        ffe.frequency_changes());

  // A restart drops the records in flight and goes back to the reset state
  ffe.schedule(70, {step, 300, {true, 1}});
  ffe.restart();
  check(!ffe.frame().locked, "restart clears the frame state", 0, ffe.frame().locked);
  check(ffe.frequency() == 0, "restart clears the applied frequency", 0, ffe.frequency());
  check(ffe.taps().at(0, 0, ffe.center()).re == (1 << 20) && ffe.taps().at(0, 0, 2) == Cplx{},
        "restart puts back the centre spike", 1 << 20, ffe.taps().at(0, 0, ffe.center()).re);
  for (int64_t n = 0; n < 80; ++n) ffe.apply_due(n);
  check(ffe.frequency() == 0 && ffe.records_applied() == 3, "record of the old generation dropped",
        3, ffe.records_applied());
}

// DP-16-QAM AVERAGE ACROSS THE FIRST PILOT-MASKED BLOCK
void test_foe_average_runs_on() {
  // Outer pair (384, -384), (500, 100) on lane 20, never a pilot lane with qp 200 of N 256:
  // v = (600, 900), w = (-220, 527), q = (-112, -113) every block. With foe_alpha 3 the
  // average runs (-112, -113), (-210, -212), ... (-437, -441) by block 4. Block 5 is the first
  // pilot-masked one and takes off rnd(-437, 3) = rnd(-441, 3) = -55 and adds q as any other,
  // which gives (-494, -499).
  Params params;
  const int lane = 20;
  SymBlock y(2, std::vector<Cplx>(params.syms));
  y[0][lane - 1] = {384, -384};
  y[0][lane] = {500, 100};
  struct Step {
    bool locked;
    Cplx average;
    int64_t count;
    Cplx mean;
  };
  const Step steps[] = {
      {false, {-112, -113}, 1, {-112, -113}},
      {false, {-210, -212}, 2, {-105, -106}},
      {false, {-296, -299}, 3, {-148, -149}},
      {false, {-371, -375}, 4, {-93, -94}},
      {false, {-437, -441}, 5, {-109, -110}},
      {true, {-494, -499}, 6, {-123, -125}},  // first pilot-masked block, no step
      {true, {-544, -550}, 7, {-136, -137}},
      {true, {-588, -594}, 8, {-73, -74}},  // shift 3 from eight blocks on
      {true, {-627, -633}, 9, {-78, -79}},
      {false, {-661, -667}, 10, {-83, -83}},
      {true, {-690, -697}, 11, {-86, -87}},  // locked again
      {true, {-716, -723}, 12, {-89, -90}},
  };
  Config cfg;
  cfg.format = FMT_16QAM;
  cfg.pilot_period = 256;
  cfg.foe_alpha = 3;
  Foe foe(params);
  char what[96];
  for (int n = 0; n < static_cast<int>(sizeof steps / sizeof steps[0]); ++n) {
    foe.estimate(cfg, n, {steps[n].locked, 200}, y);
    std::snprintf(what, sizeof what, "16-QAM average at block %d", n);
    check_point(foe.average(), steps[n].average, what);
    std::snprintf(what, sizeof what, "16-QAM count at block %d", n);
    check(foe.count() == steps[n].count, what, steps[n].count, foe.count());
    std::snprintf(what, sizeof what, "16-QAM mean at block %d", n);
    check_point(foe.mean(), steps[n].mean, what);
    check(foe.pilot_masked() == steps[n].locked, "pilot-masked follows the frame state",
          steps[n].locked, foe.pilot_masked());
  }

  // A new generation starts from zero and runs as before: (-296, -299) after three blocks
  foe.restart();
  for (int n = 0; n < 3; ++n) foe.estimate(cfg, n, {n == 2, 200}, y);
  check_point(foe.average(), {-296, -299}, "16-QAM average after a restart");
  check(foe.count() == 3, "16-QAM count after a restart", 3, foe.count());
  check_point(foe.mean(), {-148, -149}, "16-QAM mean after a restart");

  // The other formats keep their average at the first pilot-masked block
  const char* names[3] = {"BPSK", "QPSK", "8-QAM"};
  y.assign(2, std::vector<Cplx>(params.syms));
  y[0][lane - 1] = {60, -80};
  y[0][lane] = {100, 50};
  for (int format = FMT_BPSK; format <= FMT_8QAM; ++format) {
    cfg.format = format;
    Foe masked(params);
    Foe plain(params);
    for (int n = 0; n < 8; ++n) {
      masked.estimate(cfg, n, {n >= 5, 200}, y);
      plain.estimate(cfg, n, FrameState(), y);
    }
    std::snprintf(what, sizeof what, "%s average runs on at the first masked block", names[format]);
    check(!(plain.average() == Cplx{}), what, 1, 0);
    check_point(masked.average(), plain.average(), what);
    std::snprintf(what, sizeof what, "%s count runs on", names[format]);
    check(masked.count() == 8, what, 8, masked.count());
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
  // m 15625 against ring 18 at 1152, so 2000 * -14473 / 64 is far past 16 bits
  check_point(Adapt::radius_error(FMT_16QAM, 128, {2000, 0}), {-32768, 0},
              "radius error saturates at 16 bits");
  // m 1416 against ring 18: 600 * -264 / 64 = -2475 and -50 * -264 / 64 = 206.25
  check_point(Adapt::radius_error(FMT_16QAM, 128, {600, -50}), {-2475, 206},
              "radius error past 12 bits");
}

// ERROR WIDTHS
void test_error_widths() {
  // m 32736 at radius 0 puts both products near -2^20
  check_point(Adapt::cma_error({2047, 2047}, 0), {-32768, -32768}, "CMA error saturates low");
  // m 32752: -2048 * -32752 / 64 = 1048064 and 2047 * -32752 / 64 = -1047552
  check_point(Adapt::cma_error({-2048, 2047}, 0), {32767, -32768}, "CMA error saturates both ways");
  // m 390 at radius 1000: 300 * 610 / 64 = 2859.375 and -100 * 610 / 64 = -953.125
  check_point(Adapt::cma_error({300, -100}, 1000), {2859, -953}, "CMA error past 12 bits");
  // m 0: 32 / 64 and -32 / 64 round half up
  check_point(Adapt::cma_error({1, -1}, 32), {1, 0}, "CMA error rounds half up");

  // eps = 2176 + j2176 and -2431 + j123 at theta 0
  check_point(Adapt::dd_error({-2048, -2048}, {128, 128}, 0), {2047, 2047},
              "decision-directed error saturates at 12 bits");
  check_point(Adapt::dd_error({2047, 5}, {-384, 128}, 0), {-2048, 123},
              "decision-directed error saturates low at 12 bits");
}

// UPDATE STEP
void test_step() {
  struct StepCase {
    int64_t gradient;
    int mu;
    bool half;
    int64_t expected;
  };
  const int64_t g31 = int64_t(1) << 31;
  const int64_t g33 = int64_t(1) << 33;
  const StepCase cases[] = {
      {26, 0, false, 26},
      {26, 0, true, 39},
      {-88, 0, true, -132},
      {26, 1, true, 20},  // 19.5
      {-88, 1, true, -66},
      {26, 2, true, 10},  // 9.75
      {-88, 2, true, -33},
      {26, 3, false, 3},  // 3.25
      {-88, 3, false, -11},
      {26, 3, true, 5},     // 4.875
      {-88, 3, true, -16},  // -16.5
      {1, 0, true, 2},      // 1.5
      {-1, 0, true, -1},    // -1.5
      {1398101, 0, true, 2097151},    // 2097151.5 rounds to 2^21 and saturates
      {-1398101, 0, true, -2097151},  // -2097151.5
      {-1398102, 0, true, -2097152},  // -2097153
      {g31, 31, true, 2},             // 1.5
      {g33 - 1, 31, true, 6},         // just below 6
      {g33 - 1, 31, false, 4},
      {-g33, 12, true, -2097152},  // -1.5 * 2^21
      {-g33, 12, false, -2097152},
      {-g33, 13, false, -1048576},
  };
  for (const StepCase& c : cases) {
    const int64_t seen = Adapt::step(c.gradient, c.mu, c.half);
    char what[96];
    std::snprintf(what, sizeof what, "step of %lld at mu %d, half %d",
                  static_cast<long long>(c.gradient), c.mu, c.half);
    check(seen == c.expected, what, c.expected, seen);
  }

  // Every mu against the step taken in long double, half up, on gradients of 34 bits and less
  std::mt19937_64 rng(11);
  int mismatches = 0;
  for (int trial = 0; trial < 3000; ++trial) {
    const int64_t gradient = (static_cast<int64_t>(rng() % uint64_t(2 * g33)) - g33) >> (rng() % 34);
    for (int mu = 0; mu < 32; ++mu) {
      for (int half = 0; half < 2; ++half) {
        const long double scaled =
            std::ldexp(static_cast<long double>(gradient) * (half ? 1.5L : 1.0L), -mu);
        const long double rounded =
            std::min(std::max(std::floor(scaled + 0.5L), -2097152.0L), 2097151.0L);
        const int64_t seen = Adapt::step(gradient, mu, half);
        if (seen != static_cast<int64_t>(rounded) && mismatches++ < 8)
          check(false, "step against long double", static_cast<long long>(rounded), seen);
      }
    }
  }
  check(mismatches == 0, "steps that differ from long double", 0, mismatches);
}

// UPDATE DELAY AND PERIOD
void test_update_delay() {
  Config cfg;
  const int smallest[9] = {0, 0, 1, 2, 2, 2, 3, 3, 3};  // shortest legal period per share, log2
  for (int groups = 1; groups <= 8; ++groups) {
    cfg.groups = groups;
    check(cfg.delay() == 6 * groups, "D = 6 blocks per group", 6 * groups, cfg.delay());
    cfg.upd_log2 = smallest[groups];
    check(cfg.update_legal(), "shortest legal period accepted", smallest[groups], cfg.upd_log2);
    if (smallest[groups] > 0) {
      cfg.upd_log2 = smallest[groups] - 1;
      check(!cfg.update_legal(), "period below it refused", smallest[groups] - 1, cfg.upd_log2);
    }
    for (int log2 = 0; log2 <= 6; ++log2) {
      cfg.upd_log2 = log2;
      check(cfg.update_legal() == (log2 >= smallest[groups]), "legal from the shortest period on",
            log2 >= smallest[groups], cfg.update_legal());
    }
  }
  cfg.groups = 8;
  cfg.upd_log2 = 4;
  check(cfg.update_legal(), "reset period legal at eight groups", 48, kPending << cfg.upd_log2);
  cfg.groups = 1;
  cfg.upd_log2 = 0;
  check(cfg.update_legal() && cfg.delay() == 6, "a record every block at one group", 6,
        cfg.delay());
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
    TapSet delta(params.taps);
    *formed = adapt.process(cfg, 0, ext, y, s, d, theta, delta);
    *mode = adapt.mode();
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

  // The half step follows the mode: mu_dd_half here, mu_cma_half in the other two
  cfg.mu_cma_half = 1;
  check_point(dd.run(cfg, &formed, &mode).at(0, 0, 3), {26, -88}, "mu_cma_half leaves DD alone");
  cfg.mu_cma_half = 0;
  cfg.mu_dd_half = 1;
  check_point(dd.run(cfg, &formed, &mode).at(0, 0, 3), {39, -132}, "DD half step at mu 0");
  cfg.mu_dd = 1;
  check_point(dd.run(cfg, &formed, &mode).at(1, 0, 3), {20, -66}, "DD half step at mu 1");
  cfg.mu_dd = 3;
  check_point(dd.run(cfg, &formed, &mode).at(0, 0, 3), {5, -16}, "DD half step at mu 3");
  cfg.mu_dd_half = 0;
  check_point(dd.run(cfg, &formed, &mode).at(0, 0, 3), {3, -11}, "DD whole step at mu 3");
  cfg.mu_dd = 0;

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

  // G = 1953 - j1954, so 3G / 4 = 1464.75 - j1465.5
  cfg.mu_dd_half = 1;
  check_point(radius.run(cfg, &formed, &mode).at(0, 0, 3), {977, -977}, "mu_dd_half leaves RDE alone");
  cfg.mu_dd_half = 0;
  cfg.mu_cma_half = 1;
  delta = radius.run(cfg, &formed, &mode);
  check_point(delta.at(0, 0, 3), {1465, -1465}, "radius half step with mu_cma_half");
  check_point(delta.at(1, 0, 3), {1465, -1465}, "radius half step of output Y");
  cfg.mu_cma_half = 0;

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

  // CFG1 bit 3 is mu_cma_half and bit 9 mu_dd_half
  const Config cma_half = Config::decode(0, 1u << 3, 0, 0);
  check(cma_half.mu_cma_half == 1 && cma_half.mu_dd_half == 0 && cma_half.mu_cma == 0 &&
            cma_half.upd_log2 == 0,
        "CFG1 bit 3 alone", 1, cma_half.mu_cma_half);
  const Config dd_half = Config::decode(0, 1u << 9, 0, 0);
  check(dd_half.mu_dd_half == 1 && dd_half.mu_cma_half == 0 && dd_half.mu_cma == 0 && dd_half.mu_dd == 0,
        "CFG1 bit 9 alone", 1, dd_half.mu_dd_half);
  const Config neither = Config::decode(0, ~0x208u, 0, 0);
  check(neither.mu_cma_half == 0 && neither.mu_dd_half == 0 && neither.mu_cma == 31 &&
            neither.mu_dd == 31 && neither.upd_log2 == 7,
        "CFG1 without bits 3 and 9", 0, neither.mu_cma_half + neither.mu_dd_half);
  const Config reset = Config::decode(0, 0x00408C44, 0, 0);
  check(reset.mu_cma == 4 && reset.mu_dd == 3 && !reset.mu_cma_half && !reset.mu_dd_half,
        "CFG1 reset steps", 4, reset.mu_cma);
}

// MODE PER UPDATE PERIOD
struct ModeRun {
  std::vector<Adapt::Mode> modes;  // per block
  std::vector<int> updates;        // formed by the end of each block
  std::vector<TapSet> deltas;      // per block, empty where none was formed
};

// The radius case of test_modes on U = 4, block by block, each block with its own configuration
ModeRun mode_run(const std::vector<Config>& blocks) {
  AdaptCase radius;
  radius.y[0][0] = radius.y[1][0] = {300, -100};
  Adapt adapt(radius.params);
  ModeRun run;
  for (size_t n = 0; n < blocks.size(); ++n) {
    TapSet delta(radius.params.taps);
    const bool formed =
        adapt.process(blocks[n], n, radius.ext, radius.y, radius.s, radius.d, radius.theta, delta);
    run.modes.push_back(adapt.mode());
    run.updates.push_back(adapt.updates_formed());
    run.deltas.push_back(formed ? delta : TapSet());
  }
  return run;
}

void check_modes(const ModeRun& run, const std::vector<Adapt::Mode>& expected, const char* what) {
  char text[128];
  for (size_t n = 0; n < expected.size() && n < run.modes.size(); ++n) {
    std::snprintf(text, sizeof text, "%s, mode of block %d", what, static_cast<int>(n));
    check(run.modes[n] == expected[n], text, expected[n], run.modes[n]);
  }
}

void check_same_update(const ModeRun& a, const ModeRun& b, int n, const char* what) {
  const TapSet& x = a.deltas[n];
  const TapSet& y = b.deltas[n];
  check(x.taps != 0 && y.taps != 0, what, 1, x.taps != 0 && y.taps != 0);
  if (x.taps == 0 || y.taps == 0) return;
  for (int o = 0; o < 2; ++o)
    for (int i = 0; i < 2; ++i)
      for (int t = 0; t < x.taps; ++t) check_point(x.at(o, i, t), y.at(o, i, t), what);
}

void test_period_modes() {
  const Adapt::Mode C = Adapt::CMA, R = Adapt::RADIUS, D = Adapt::DECISION;
  Config base;
  base.format = FMT_16QAM;
  base.upd_log2 = 2;
  base.mu_cma = 0;
  base.mu_dd = 0;
  base.cma_radius = 1000;

  // rde cleared at block 6, mid-period: radius-directed up to block 7
  Config radius = base;
  radius.cma_periods = 0;
  radius.rde = 1;
  Config decision = radius;
  decision.rde = 0;
  std::vector<Config> blocks(12, radius);
  for (int n = 6; n < 12; ++n) blocks[n] = decision;
  const ModeRun cleared = mode_run(blocks);
  check_modes(cleared, {R, R, R, R, R, R, R, R, D, D, D, D}, "rde cleared mid-period");
  const ModeRun held = mode_run(std::vector<Config>(8, radius));
  check_same_update(cleared, held, 7, "update of the period with rde cleared mid-period");
  check(!(cleared.deltas[11].at(0, 0, 3) == held.deltas[7].at(0, 0, 3)),
        "decision-directed update after it", 1, 0);

  // rde set at block 9: decision-directed up to block 11
  for (int n = 0; n < 12; ++n) blocks[n] = n < 9 ? decision : radius;
  check_modes(mode_run(blocks), {D, D, D, D, D, D, D, D, D, D, D, D}, "rde set mid-period");

  // cma_periods 3 lowered to 1 at block 5: two updates are formed by block 8, which starts past CMA
  Config three = base;
  three.cma_periods = 3;
  Config one = base;
  one.cma_periods = 1;
  for (int n = 0; n < 12; ++n) blocks[n] = n < 5 ? three : one;
  const ModeRun lowered = mode_run(blocks);
  check_modes(lowered, {C, C, C, C, C, C, C, C, D, D, D, D}, "cma_periods lowered mid-period");
  check(lowered.updates[7] == 2, "updates formed by block 7", 2, lowered.updates[7]);
  check_same_update(lowered, mode_run(std::vector<Config>(8, three)), 7,
                    "CMA update of the period with cma_periods lowered mid-period");

  // cma_periods 0 raised to 2 at block 2: the first period stays decision-directed
  Config none = base;
  none.cma_periods = 0;
  Config two = base;
  two.cma_periods = 2;
  for (int n = 0; n < 12; ++n) blocks[n] = n < 2 ? none : two;
  check_modes(mode_run(blocks), {D, D, D, D, C, C, C, C, D, D, D, D}, "cma_periods raised mid-period");

  // adapt_en clear for three periods: a zero record at each period end and the count stays 0
  Config idle = two;
  idle.adapt_en = 0;
  blocks.assign(24, two);
  for (int n = 0; n < 12; ++n) blocks[n] = idle;
  const ModeRun resumed = mode_run(blocks);
  check_modes(resumed, {C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, C, D, D, D, D},
              "adapt_en set at block 12");
  for (int n = 0; n < 12; ++n) {
    const bool end = n % 4 == 3;
    check(resumed.updates[n] == 0, "count frozen while adapt_en is clear", 0, resumed.updates[n]);
    check((resumed.deltas[n].taps != 0) == end, "a record at every period end", end,
          resumed.deltas[n].taps != 0);
    check(resumed.deltas[n].zero(), "zero delta while adapt_en is clear", 1,
          resumed.deltas[n].zero());
  }
  check(!resumed.deltas[15].zero(), "delta of the first period with adapt_en set", 0,
        resumed.deltas[15].zero());
  check(resumed.updates[15] == 1 && resumed.updates[19] == 2, "count after adapt_en is set", 2,
        resumed.updates[19]);

  // adapt_en set at block 14: the period of blocks 12 to 15 ends with it set and counts
  for (int n = 0; n < 24; ++n) blocks[n] = n < 14 ? idle : two;
  const ModeRun late = mode_run(blocks);
  check(late.updates[13] == 0 && late.updates[15] == 1, "update formed at the end of block 15", 1,
        late.updates[15]);
  check(late.modes[19] == C && late.modes[20] == D, "past CMA from block 20", D, late.modes[20]);

  // adapt_en cleared past CMA: the mode stays past CMA
  for (int n = 0; n < 24; ++n) blocks[n] = n < 12 ? two : idle;
  const ModeRun stopped = mode_run(blocks);
  check(stopped.updates[23] == 3 && stopped.modes[23] == D, "past CMA with adapt_en cleared", D,
        stopped.modes[23]);

  // The count saturates at 4095, which cma_periods 4095 then reaches
  Config every = base;
  every.upd_log2 = 0;
  every.cma_periods = 4095;
  const ModeRun saturated = mode_run(std::vector<Config>(4100, every));
  check(saturated.updates.back() == 4095, "count saturates at 4095", 4095, saturated.updates.back());
  check(saturated.modes[4094] == C && saturated.modes[4095] == D, "past CMA after 4095 updates", D,
        saturated.modes[4095]);
}

// LARGEST GRADIENT
void test_largest_gradient() {
  // 64 blocks of 4 adapted symbols, each with the CMA error -32768 - j32768. With x = -128 - j128
  // on input X every term is 2^23, so G[X][X] = 2^31, and with x = j127 on input Y every term is
  // -127*2^15 + j127*2^15, so G[X][Y] = -127*2^23 + j127*2^23.
  Params params;
  params.syms = 8;
  params.taps = 7;
  params.phases = 8;
  Block ext(2, std::vector<Cplx>(2 * 8 + 6));
  for (Cplx& x : ext[0]) x = {-128, -128};
  for (Cplx& x : ext[1]) x = {0, 127};
  const SymBlock y(2, std::vector<Cplx>(8, Cplx{2047, 2047}));
  const SymBlock none(2, std::vector<Cplx>(8));
  const std::vector<std::vector<int64_t>> theta(2, std::vector<int64_t>(8));
  Config cfg;
  cfg.upd_log2 = 6;
  cfg.cma_periods = 1;
  cfg.cma_radius = 0;

  struct WidthCase {
    int mu;
    int half;
    Cplx xx, xy, yx;  // xx is real, so Y from Y equals it
  };
  const WidthCase cases[] = {
      {12, 1, {786432, 0}, {-390144, 390144}, {390144, 390144}},  // 3 * 2^18, 381 * 2^10
      {12, 0, {524288, 0}, {-260096, 260096}, {260096, 260096}},  // 2^19, 127 * 2^11
      {0, 1, {2097151, 0}, {-2097152, 2097151}, {2097151, 2097151}},
      {26, 1, {48, 0}, {-24, 24}, {24, 24}},  // 381 / 16 = 23.8125
  };
  for (const WidthCase& c : cases) {
    cfg.mu_cma = c.mu;
    cfg.mu_cma_half = c.half;
    Adapt adapt(params);
    TapSet delta(params.taps);
    int formed_at = -1;
    for (int n = 0; n < 64; ++n) {
      if (adapt.process(cfg, n, ext, y, none, none, theta, delta)) formed_at = n;
    }
    check(formed_at == 63, "update at the end of the 64-block period", 63, formed_at);
    char what[96];
    for (int t = 0; t < params.taps; ++t) {
      std::snprintf(what, sizeof what, "largest gradient X from X, mu %d, half %d", c.mu, c.half);
      check_point(delta.at(0, 0, t), c.xx, what);
      std::snprintf(what, sizeof what, "largest gradient X from Y, mu %d, half %d", c.mu, c.half);
      check_point(delta.at(0, 1, t), c.xy, what);
      std::snprintf(what, sizeof what, "Y from Y by orthogonality, mu %d, half %d", c.mu, c.half);
      check_point(delta.at(1, 1, t), c.xx, what);
      std::snprintf(what, sizeof what, "Y from X by orthogonality, mu %d, half %d", c.mu, c.half);
      check_point(delta.at(1, 0, t), c.yx, what);
    }
  }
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

// PHASE SEARCH TIES
// Estimate of a window without outer-pair flags or inner decisions
Bps::Estimate plain_estimate(const std::vector<int64_t>& window) {
  const std::vector<int> none(window.size(), 0);
  return Bps::estimate(window, none, none);
}

// Ambiguity and unwrap step of one window of PHASES 8, in every format
void check_unwrap(const std::vector<int64_t>& window, int64_t u, const int64_t expected[4],
                  bool expected_ambiguous, const char* what) {
  const char* names[4] = {"BPSK", "QPSK", "8-QAM", "16-QAM"};
  char label[160];
  const Bps::Estimate e = plain_estimate(window);
  std::snprintf(label, sizeof label, "%s, ambiguous", what);
  check(e.ambiguous == expected_ambiguous, label, expected_ambiguous, e.ambiguous);
  for (int format = 0; format < 4; ++format) {
    const int64_t seen = Bps::unwrap(format, 8, u, e);
    std::snprintf(label, sizeof label, "%s, %s unwrap from %lld", what, names[format],
                  static_cast<long long>(u));
    check(seen == expected[format], label, expected[format], seen);
  }
}

// DP-8-QAM inner points near the grid, turned by the given table units
std::vector<Cplx> inner_points(int count, int64_t turn, unsigned seed) {
  std::mt19937 rng(seed);
  std::vector<Cplx> z(count);
  for (int k = 0; k < count; ++k) {
    const Cplx point = {(rng() & 1) ? 128 : -128, (rng() & 1) ? 128 : -128};
    const Cplx noisy = {point.re + int64_t(rng() % 41) - 20, point.im + int64_t(rng() % 41) - 20};
    z[k] = rot(noisy, turn, 12);
  }
  return z;
}

void test_bps_ties() {
  // Estimate and unwrap alone
  std::vector<int64_t> window = {90, 40, 70, 95, 100, 40, 75, 120};
  const Bps::Estimate tie = plain_estimate(window);
  check(tie.best == 1, "lowest b of a tie", 1, tie.best);
  const int64_t to_partner[4] = {1, 1, 5, 1};
  check_unwrap(window, 4, to_partner, true, "exact tie at b 1 and 5");
  const int64_t wrapped[4] = {1, 1, 29, 1};
  check_unwrap(window, 31, wrapped, true, "exact tie at b 1 and 5");
  window[5] = 60;
  check_unwrap(window, 4, to_partner, true, "partner at the margin");
  window[5] = 61;
  const int64_t to_best[4] = {1, 1, 1, 1};
  check_unwrap(window, 4, to_best, false, "partner one beyond the margin");
  window[1] = 41;
  window[5] = 61;
  check_unwrap(window, 4, to_partner, true, "odd value, partner at the margin");
  window[5] = 62;
  check_unwrap(window, 4, to_best, false, "odd value, partner one beyond the margin");

  // Smallest value past the middle, partner below it
  window = {90, 80, 51, 95, 100, 70, 34, 120};
  const int64_t below[4] = {6, 6, 2, 6};
  check_unwrap(window, 4, below, true, "tie at b 6 and 2");
  const Bps::Estimate past = plain_estimate(window);
  check(past.best == 6, "smallest value past the middle", 6, past.best);

  // A zero window only ties with a zero partner
  const std::vector<int64_t> zeros(8, 0);
  const int64_t stay[4] = {0, 0, 4, 0};
  check_unwrap(zeros, 4, stay, true, "zero window");
  window = {0, 3, 3, 3, 1, 3, 3, 3};
  const int64_t to_zero[4] = {0, 0, 0, 0};
  check_unwrap(window, 4, to_zero, false, "zero value, partner 1");

  // Sixteen noisy inner points at b 5 (one step of 64 table units) fit exactly as well at b 1.
  // The unwrap starts at 4, nearer to the partner b 5, and must step there.
  Params params;
  params.syms = 16;
  params.phases = 8;
  const SymBlock z(2, inner_points(16, 64, 5));
  int64_t at_best = 0, at_partner = 0, elsewhere = -1;
  for (int b = 0; b < 8; ++b) {
    int64_t sum = 0;
    for (const Cplx& point : z[0]) {
      const Cplx r = derot(point, mod((b - 4) * 64, 1024));
      const Cplx e = Demap::decide(FMT_8QAM, 128, r);
      const int64_t dr = std::min<int64_t>(std::llabs(r.re - e.re) >> 3, 31);
      const int64_t di = std::min<int64_t>(std::llabs(r.im - e.im) >> 3, 31);
      sum += dr * dr + di * di;
    }
    if (b == 1) at_best = sum;
    if (b == 5) at_partner = sum;
    if (b != 1 && b != 5 && (elsewhere < 0 || sum < elsewhere)) elsewhere = sum;
  }
  check(at_best == at_partner && at_best > 0, "exact tie of inner points", at_best, at_partner);
  check(elsewhere > at_best, "inner points fit best at b 1 and 5", at_best, elsewhere);

  Config cfg;
  cfg.format = FMT_8QAM;
  Bps bps(params);
  const std::vector<int64_t> phi(16, 0);
  SymBlock s, d;
  std::vector<std::vector<int64_t>> theta;
  bps.process(cfg, z, phi, s, d, theta);
  check(bps.unwrapped(0) == 5, "unwrap to the partner on inner points", 5, bps.unwrapped(0));
  check(bps.unwrapped(1) == 5, "unwrap to the partner on inner points, Y", 5, bps.unwrapped(1));
  for (int k = 0; k < 16; ++k) check_point(s[0][k], derot(z[0][k], 64), "inner points kept");
}

// A window of inner points then the whole grid, both at b 4. The unwrap must stay at 4, where a
// quarter turn on the inner points and a second one on the grid would leave a half-turn slip.
void test_bps_no_slip() {
  Params params;
  params.syms = 16;
  params.phases = 8;
  Config cfg;
  cfg.format = FMT_8QAM;
  Bps bps(params);
  const std::vector<int64_t> phi(16, 0);
  std::mt19937 rng(7);
  SymBlock s, d;
  std::vector<std::vector<int64_t>> theta;

  const SymBlock inner(2, inner_points(16, 0, 9));
  bps.process(cfg, inner, phi, s, d, theta);
  check(bps.unwrapped(0) == 4, "unwrap held on inner points", 4, bps.unwrapped(0));

  SymBlock grid(2, std::vector<Cplx>(16));
  for (int p = 0; p < 2; ++p) {
    for (int k = 0; k < 16; ++k) {
      const int64_t x = (k % 4) * 256 - 384;  // -3L, -L, L, 3L in turn
      grid[p][k] = {x, (rng() & 1) ? 128 : -128};
    }
  }
  bps.process(cfg, grid, phi, s, d, theta);
  check(bps.unwrapped(0) == 4 && bps.unwrapped(1) == 4, "unwrap held on the grid", 4,
        bps.unwrapped(0));
  for (int k = 0; k < 16; ++k) check_point(s[1][k], grid[1][k], "grid kept");
}

// OUTER-PAIR TWIN
void test_bps_pair_flags() {
  const int a = Bps::PAIR_A, b = Bps::PAIR_B;
  check(Bps::pairs_of(FMT_8QAM, 128, {384, 128}) == a, "pair A at (3L, L)", a,
        Bps::pairs_of(FMT_8QAM, 128, {384, 128}));
  check(Bps::pairs_of(FMT_8QAM, 128, {-384, -128}) == a, "pair A at (-3L, -L)", a,
        Bps::pairs_of(FMT_8QAM, 128, {-384, -128}));
  check(Bps::pairs_of(FMT_8QAM, 128, {384, -128}) == b, "pair B at (3L, -L)", b,
        Bps::pairs_of(FMT_8QAM, 128, {384, -128}));
  check(Bps::pairs_of(FMT_8QAM, 128, {-384, 128}) == b, "pair B at (-3L, L)", b,
        Bps::pairs_of(FMT_8QAM, 128, {-384, 128}));
  check(Bps::pairs_of(FMT_8QAM, 128, {128, 128}) == 0 &&
            Bps::pairs_of(FMT_8QAM, 128, {-128, 128}) == 0,
        "no pair at inner points", 0, Bps::pairs_of(FMT_8QAM, 128, {128, 128}));
  check(Bps::pairs_of(FMT_8QAM, 64, {192, -64}) == b &&
            Bps::pairs_of(FMT_8QAM, 64, {384, 128}) == 0,
        "pair follows the level", b, Bps::pairs_of(FMT_8QAM, 64, {192, -64}));
  for (int format : {FMT_BPSK, FMT_QPSK, FMT_16QAM}) {
    check(Bps::pairs_of(format, 128, {384, 128}) == 0 &&
              Bps::pairs_of(format, 128, {-384, 128}) == 0,
          "no pair outside DP-8-QAM", 0, Bps::pairs_of(format, 128, {384, 128}));
  }

  const int twin[3][3] = {{8, 1, 1}, {16, 3, 2}, {32, 6, 4}};
  for (const auto& row : twin) {
    check(Bps::twin_near(row[0]) == row[1], "TWIN_NEAR", row[1], Bps::twin_near(row[0]));
    check(Bps::twin_step(row[0]) == row[2], "TWIN_STEP", row[2], Bps::twin_step(row[0]));
  }
}

// Window with its best value at bh, its partner far off, and the given values at t1 and t2 of
// the given pair
std::vector<int64_t> twin_window(int phases, int best, int pair, int64_t at_t1, int64_t at_t2) {
  const int side = pair == Bps::PAIR_B ? 1 : -1;
  const int near = Bps::twin_near(phases);
  std::vector<int64_t> window(phases, 400);
  window[best] = 100;
  window[mod(best - side * near, phases)] = at_t1;
  window[mod(best - side * (near + 1), phases)] = at_t2;
  return window;
}

std::vector<int> flags_at(int phases, int b, int flags) {
  std::vector<int> pairs(phases, 0);
  pairs[b] = flags;
  return pairs;
}

// Inner decisions of a window, the given count at bh and all sixteen symbols elsewhere
std::vector<int> inner_at(int phases, int best, int count) {
  std::vector<int> inner(phases, 16);
  inner[best] = count;
  return inner;
}

struct TwinCase {
  int phases;
  int best;
  int pair;
  bool far;  // W[t2] < W[t1]
  int64_t u;
  int64_t expected;
};

void test_bps_twin() {
  const int A = Bps::PAIR_A, B = Bps::PAIR_B;
  // Pair B at bh 2, 5 and 20 has t1 1, 2 and 14. Pair A at bh 6, 14 and 28 has t1 7, 1 and 2.
  const TwinCase cases[] = {
      // PHASES 8, TWIN_NEAR 1, TWIN_STEP 1
      {8, 2, B, false, 2, 2},     // e 0
      {8, 2, B, false, 3, 2},     // e -1
      {8, 2, B, false, 1, 1},     // e 1, at t1
      {8, 2, B, true, 1, 1},      // e 1, t2 beyond u
      {8, 2, B, false, 0, 1},     // e 2
      {8, 2, B, true, 0, 0},      // e 2, at t2
      {8, 2, B, false, 31, 1},    // e 3
      {8, 2, B, true, 31, 0},     // e 3
      {8, 2, B, false, 30, 26},   // e -4
      {8, 6, A, false, 6, 6},     // e 0
      {8, 6, A, false, 5, 6},     // e -1
      {8, 6, A, false, 7, 7},     // e 1, at t1
      {8, 6, A, true, 7, 7},      // e 1, t2 beyond u
      {8, 6, A, false, 8, 7},     // e 2
      {8, 6, A, true, 8, 8},      // e 2, at t2
      // PHASES 16, TWIN_NEAR 3, TWIN_STEP 2
      {16, 5, B, false, 6, 5},    // e -1
      {16, 5, B, false, 4, 5},    // e 1
      {16, 5, B, false, 3, 3},    // e 2, t1 beyond u
      {16, 5, B, true, 3, 3},     // e 2, t2 beyond u
      {16, 5, B, false, 2, 2},    // e 3, at t1
      {16, 5, B, true, 2, 2},     // e 3, t2 beyond u
      {16, 5, B, false, 1, 2},    // e 4
      {16, 5, B, true, 1, 1},     // e 4, at t2
      {16, 5, B, false, 62, 2},   // e 7
      {16, 5, B, true, 62, 1},    // e 7
      {16, 5, B, false, 61, 53},  // e -8
      {16, 14, A, false, 15, 14}, // e 1
      {16, 14, A, false, 16, 16}, // e 2
      {16, 14, A, false, 18, 17}, // e 4
      {16, 14, A, true, 18, 18},  // e 4, at t2
      {16, 14, A, false, 21, 17}, // e 7
      {16, 14, A, true, 21, 18},  // e 7
      // PHASES 32, TWIN_NEAR 6, TWIN_STEP 4
      {32, 20, B, false, 17, 20},   // e 3
      {32, 20, B, false, 16, 16},   // e 4, t1 beyond u
      {32, 20, B, true, 15, 15},    // e 5, t2 beyond u
      {32, 20, B, false, 14, 14},   // e 6, at t1
      {32, 20, B, true, 14, 14},    // e 6, t2 beyond u
      {32, 20, B, false, 13, 14},   // e 7
      {32, 20, B, true, 13, 13},    // e 7, at t2
      {32, 20, B, false, 5, 14},    // e 15
      {32, 20, B, true, 5, 13},     // e 15
      {32, 20, B, false, 4, 116},   // e -16
      {32, 28, A, false, 125, 124}, // e 1
      {32, 28, A, false, 97, 97},   // e 5, t1 beyond u
      {32, 28, A, false, 99, 98},   // e 7
      {32, 28, A, true, 99, 99},    // e 7, at t2
      {32, 28, A, false, 100, 98},  // e 8
      {32, 28, A, true, 100, 99},   // e 8
  };
  // The inner count at bh runs from 0 to TWIN_INNER over the cases
  char label[160];
  int count = 0;
  for (const TwinCase& c : cases) {
    const std::vector<int64_t> window =
        twin_window(c.phases, c.best, c.pair, c.far ? 130 : 120, c.far ? 120 : 130);
    const int inner = count++ % (Bps::TWIN_INNER + 1);
    const Bps::Estimate e = Bps::estimate(window, flags_at(c.phases, c.best, c.pair),
                                          inner_at(c.phases, c.best, inner));
    std::snprintf(label, sizeof label, "PHASES %d, pair %c at bh %d, %s, I %d, from u %lld",
                  c.phases, c.pair == A ? 'A' : 'B', c.best, c.far ? "bt t2" : "bt t1", inner,
                  static_cast<long long>(c.u));
    check(e.best == c.best && !e.ambiguous && e.one_pair && e.pair_b == (c.pair == B) &&
              e.twin_far == c.far,
          label, c.best, e.best);
    const int64_t seen = Bps::unwrap(FMT_8QAM, c.phases, c.u, e);
    check(seen == c.expected, label, c.expected, seen);
  }

  // Equal values at t1 and t2 take t1
  const std::vector<int> few = inner_at(16, 5, 0);
  const Bps::Estimate level =
      Bps::estimate(twin_window(16, 5, B, 120, 120), flags_at(16, 5, B), few);
  check(!level.twin_far, "t1 on equal values", 0, level.twin_far);
  check(Bps::unwrap(FMT_8QAM, 16, 1, level) == 2, "t1 on equal values, unwrap", 2,
        Bps::unwrap(FMT_8QAM, 16, 1, level));

  // Rule off: both pairs, none, a pair only away from bh, an ambiguous window, other formats.
  // From u 1 at PHASES 16 one pair B at bh 5 would step to t1 2.
  const std::vector<int64_t> window = twin_window(16, 5, B, 120, 130);
  const Bps::Estimate both = Bps::estimate(window, flags_at(16, 5, A | B), few);
  check(!both.one_pair && Bps::unwrap(FMT_8QAM, 16, 1, both) == 5, "both pairs at bh", 5,
        Bps::unwrap(FMT_8QAM, 16, 1, both));
  const Bps::Estimate none = Bps::estimate(window, flags_at(16, 5, 0), few);
  check(!none.one_pair && Bps::unwrap(FMT_8QAM, 16, 1, none) == 5, "no pair at bh", 5,
        Bps::unwrap(FMT_8QAM, 16, 1, none));
  const Bps::Estimate away = Bps::estimate(window, flags_at(16, 2, B), few);
  check(!away.one_pair && Bps::unwrap(FMT_8QAM, 16, 1, away) == 5, "pair at t1 only", 5,
        Bps::unwrap(FMT_8QAM, 16, 1, away));

  std::vector<int64_t> tied = window;
  tied[13] = 150;
  const Bps::Estimate ambiguous = Bps::estimate(tied, flags_at(16, 5, B), few);
  check(ambiguous.ambiguous && ambiguous.one_pair, "ambiguous window with one pair", 1,
        ambiguous.ambiguous);
  check(Bps::unwrap(FMT_8QAM, 16, 1, ambiguous) == 61, "ambiguous window steps to the partner",
        61, Bps::unwrap(FMT_8QAM, 16, 1, ambiguous));
  tied[13] = 151;
  const Bps::Estimate clear = Bps::estimate(tied, flags_at(16, 5, B), few);
  check(!clear.ambiguous && Bps::unwrap(FMT_8QAM, 16, 1, clear) == 2,
        "partner one beyond the margin takes the twin", 2, Bps::unwrap(FMT_8QAM, 16, 1, clear));

  const Bps::Estimate one = Bps::estimate(window, flags_at(16, 5, B), few);
  for (int format : {FMT_BPSK, FMT_QPSK, FMT_16QAM}) {
    check(Bps::unwrap(format, 16, 1, one) == 5, "one pair ignored outside DP-8-QAM", 5,
          Bps::unwrap(format, 16, 1, one));
  }
}

// Every step from every bh and lap of u. With TWIN_INNER inner decisions at bh a step e below
// TWIN_STEP goes to bh, one of K or more goes to bt, and u holds in between. One more inner
// decision takes the first rule at every step.
void test_bps_twin_sweep() {
  int failures = 0;
  int gate_failures = 0;
  for (int phases : {8, 16, 32}) {
    const int64_t modulus = 4 * phases;
    for (int best = 0; best < phases; ++best) {
      for (int pair : {Bps::PAIR_A, Bps::PAIR_B}) {
        for (bool far : {false, true}) {
          const int side = pair == Bps::PAIR_B ? 1 : -1;
          const int twin = Bps::twin_near(phases) + (far ? 1 : 0);
          const int64_t bt = mod(best - side * twin, phases);
          const std::vector<int64_t> window =
              twin_window(phases, best, pair, far ? 130 : 120, far ? 120 : 130);
          const std::vector<int> pairs = flags_at(phases, best, pair);
          const Bps::Estimate e =
              Bps::estimate(window, pairs, inner_at(phases, best, Bps::TWIN_INNER));
          const Bps::Estimate gated =
              Bps::estimate(window, pairs, inner_at(phases, best, Bps::TWIN_INNER + 1));
          for (int delta = -phases / 2; delta < phases / 2; ++delta) {
            for (int lap = 0; lap < 4; ++lap) {
              const int64_t u = mod(best - delta + lap * phases, modulus);
              const int64_t seen = Bps::unwrap(FMT_8QAM, phases, u, e);
              const int towards = side * delta;
              int64_t moved = mod(seen - u, modulus);
              if (moved >= 2 * phases) moved -= modulus;
              bool ok = moved >= -phases / 2 && moved < phases / 2;
              if (towards < Bps::twin_step(phases)) {
                ok = ok && mod(seen, phases) == best;
              } else if (towards >= twin) {
                ok = ok && mod(seen, phases) == bt;
              } else {
                ok = ok && seen == u;
              }
              if (!ok) ++failures;
              if (Bps::unwrap(FMT_8QAM, phases, u, gated) != mod(u + delta, modulus)) {
                ++gate_failures;
              }
            }
          }
        }
      }
    }
  }
  check(failures == 0, "twin rule over every step", 0, failures);
  check(gate_failures == 0, "first rule over every step past TWIN_INNER", 0, gate_failures);
}

// Pair B on X and pair A on Y
const Cplx PAIR_SENT[2][2] = {{{384, -128}, {-384, 128}}, {{384, 128}, {-384, -128}}};

// Outer pair B on X turned by the given table units and pair A on Y turned the other way, with
// zeros in place of the first symbols of each sub-block. A zero is decided as (L, L) at every test
// phase with the same distance, so it adds to I and lifts every window value alike.
SymBlock pairs_and_zeros(int64_t turn, const std::vector<int>& zeros) {
  const int syms = 8 * static_cast<int>(zeros.size());
  SymBlock z(2, std::vector<Cplx>(syms));
  for (int p = 0; p < 2; ++p) {
    for (int k = 0; k < syms; ++k) {
      const bool zero = k % 8 < zeros[k / 8];
      z[p][k] = zero ? Cplx{0, 0} : rot(PAIR_SENT[p][k % 2], p == 0 ? turn : -turn, 12);
    }
  }
  return z;
}

// Sixteen symbols of one outer pair turned by about 0.4 test phases from u = PHASES/2, with no
// inner decisions or three in each sub-block. The image lies nearer a test phase, so bh is the
// image, and the twin rule must hold u where the first rule alone steps to the image.
void test_bps_twin_process() {
  const int rows[3][3] = {{8, 26, 3}, {16, 13, 5}, {32, 6, 10}};  // PHASES, turn, bh of the image
  char label[160];
  for (const auto& row : rows) {
    for (int zeros : {0, 3}) {
      const int phases = row[0];
      const int st = Bps::step(FMT_8QAM, phases);
      const SymBlock z = pairs_and_zeros(row[1], {zeros, zeros});
      char prefix[64];
      std::snprintf(prefix, sizeof prefix, "PHASES %d, %d zeros a sub-block", phases, zeros);

      // FIRST WINDOW BY HAND
      std::vector<int64_t> window(phases, 0);
      std::vector<int> pairs(phases, 0);
      std::vector<int> inner(phases, 0);
      for (int b = 0; b < phases; ++b) {
        for (int k = 0; k < 8; ++k) {
          const Cplx r = derot(z[0][k], mod((b - phases / 2) * st, 1024));
          const Cplx decided = Demap::decide(FMT_8QAM, 128, r);
          const int64_t dr = std::min<int64_t>(std::llabs(r.re - decided.re) >> 3, 31);
          const int64_t di = std::min<int64_t>(std::llabs(r.im - decided.im) >> 3, 31);
          window[b] += dr * dr + di * di;
          pairs[b] |= Bps::pairs_of(FMT_8QAM, 128, decided);
          if (std::llabs(decided.re) == 128) ++inner[b];
        }
      }
      Bps::Estimate e = Bps::estimate(window, pairs, inner);
      std::snprintf(label, sizeof label, "%s: image best, pair A there", prefix);
      check(e.best == row[2] && !e.ambiguous && e.one_pair && !e.pair_b && inner[e.best] == zeros,
            label, row[2], e.best);
      e.one_pair = false;
      const int64_t first_rule = Bps::unwrap(FMT_8QAM, phases, phases / 2, e);
      std::snprintf(label, sizeof label, "%s: first rule alone steps to the image", prefix);
      check(first_rule == row[2], label, row[2], first_rule);

      // WHOLE BLOCK
      Params params;
      params.syms = 16;
      params.phases = phases;
      Config cfg;
      cfg.format = FMT_8QAM;
      Bps bps(params);
      const std::vector<int64_t> phi(16, 0);
      SymBlock s, d;
      std::vector<std::vector<int64_t>> theta;
      bps.process(cfg, z, phi, s, d, theta);
      std::snprintf(label, sizeof label, "%s: one pair B held off its image", prefix);
      check(bps.unwrapped(0) == phases / 2, label, phases / 2, bps.unwrapped(0));
      std::snprintf(label, sizeof label, "%s: one pair A held off its image", prefix);
      check(bps.unwrapped(1) == phases / 2, label, phases / 2, bps.unwrapped(1));
      for (int p = 0; p < 2; ++p) {
        for (int k = 0; k < 16; ++k) {
          const Cplx expected = k % 8 < zeros ? Cplx{128, 128} : PAIR_SENT[p][k % 2];
          check_point(d[p][k], expected, "outer pair decided as sent");
        }
      }
    }
  }

  // Flags carried to the next block. A sub-block of zeros, then six zeros and two points (L, -3L),
  // leave u at 8 on ambiguous windows. The second sub-block flags pair B at b 5 with six inner
  // decisions, so a following block of pair B turned by 13 units has both pairs at bh 5 and takes
  // the first rule. After a restart the same block holds u.
  Params params;
  params.syms = 16;
  params.phases = 16;
  Config cfg;
  cfg.format = FMT_8QAM;
  SymBlock first(2, std::vector<Cplx>(16, Cplx{0, 0}));
  first[0][14] = first[0][15] = first[1][14] = first[1][15] = {128, -384};
  SymBlock pair(2, std::vector<Cplx>(16));
  for (int k = 0; k < 16; ++k) {
    pair[0][k] = pair[1][k] = rot(k % 2 ? Cplx{-384, 128} : Cplx{384, -128}, 13, 12);
  }
  const std::vector<int64_t> phi(16, 0);
  SymBlock s, d;
  std::vector<std::vector<int64_t>> theta;
  Bps bps(params);
  bps.process(cfg, first, phi, s, d, theta);
  check(bps.unwrapped(0) == 8, "u held on zeros and (L, -3L)", 8, bps.unwrapped(0));
  bps.process(cfg, pair, phi, s, d, theta);
  check(bps.unwrapped(0) == 5 && bps.unwrapped(1) == 5,
        "pair B of the last block turns the rule off", 5, bps.unwrapped(0));
  bps.process(cfg, first, phi, s, d, theta);
  bps.restart();
  bps.process(cfg, pair, phi, s, d, theta);
  check(bps.unwrapped(0) == 8 && bps.unwrapped(1) == 8, "restart clears the pair flags", 8,
        bps.unwrapped(0));
}

// INNER-POINT GATE
struct GateCase {
  std::vector<std::vector<int>> blocks;  // zeros in each sub-block of each block
  bool restart;                          // before the last block
  bool held;
  const char* what;
};

void test_bps_twin_gate() {
  const int A = Bps::PAIR_A, B = Bps::PAIR_B;
  char label[160];

  // One pair B at bh 5 of PHASES 16, from u 1. The rule steps to t1 2 and the first rule to 5.
  // Every other test phase has sixteen inner decisions, so only I at bh can count.
  const std::vector<int64_t> window = twin_window(16, 5, B, 120, 130);
  for (int inner = 0; inner <= 16; ++inner) {
    const Bps::Estimate e = Bps::estimate(window, flags_at(16, 5, B), inner_at(16, 5, inner));
    const bool on = inner <= Bps::TWIN_INNER;
    const int64_t seen = Bps::unwrap(FMT_8QAM, 16, 1, e);
    std::snprintf(label, sizeof label, "I %d at bh, one pair", inner);
    check(e.one_pair == on, label, on, e.one_pair);
    std::snprintf(label, sizeof label, "I %d at bh, unwrap", inner);
    check(seen == (on ? 2 : 5), label, on ? 2 : 5, seen);
  }

  // I 6 keeps the rule and I 7 takes the first rule, for pair A and at PHASES 8 and 32
  const TwinCase rows[] = {
      {8, 2, B, true, 0, 0},       // first rule 2
      {8, 6, A, false, 8, 7},      // first rule 6
      {32, 20, B, true, 5, 13},    // first rule 20
      {32, 28, A, false, 100, 98}, // first rule 92
  };
  const int64_t first_rule[] = {2, 6, 20, 92};
  for (int i = 0; i < 4; ++i) {
    const TwinCase& c = rows[i];
    const std::vector<int64_t> twins =
        twin_window(c.phases, c.best, c.pair, c.far ? 130 : 120, c.far ? 120 : 130);
    for (int inner : {Bps::TWIN_INNER, Bps::TWIN_INNER + 1}) {
      const Bps::Estimate e = Bps::estimate(twins, flags_at(c.phases, c.best, c.pair),
                                            inner_at(c.phases, c.best, inner));
      const int64_t expected = inner <= Bps::TWIN_INNER ? c.expected : first_rule[i];
      const int64_t seen = Bps::unwrap(FMT_8QAM, c.phases, c.u, e);
      std::snprintf(label, sizeof label, "PHASES %d, pair %c at bh %d, I %d, from u %lld",
                    c.phases, c.pair == A ? 'A' : 'B', c.best, inner,
                    static_cast<long long>(c.u));
      check(seen == expected, label, expected, seen);
    }
  }

  // An ambiguous window keeps its own rule at any I
  std::vector<int64_t> tied = window;
  tied[13] = 150;
  const Bps::Estimate ambiguous = Bps::estimate(tied, flags_at(16, 5, B), inner_at(16, 5, 7));
  check(Bps::unwrap(FMT_8QAM, 16, 1, ambiguous) == 61, "ambiguous window with I 7", 61,
        Bps::unwrap(FMT_8QAM, 16, 1, ambiguous));

  // Whole blocks of one pair at PHASES 16 with zeros as inner decisions. A held window leaves
  // u at 8, and a window past TWIN_INNER steps to the image, b 5 on X and b 11 on Y.
  const GateCase cases[] = {
      {{{3, 3}}, false, true, "I 3 and 3 over the two sub-blocks"},
      {{{3, 4}}, false, false, "I 3 and 4 over the two sub-blocks"},
      {{{4, 3}}, false, false, "I 4 and 3 over the two sub-blocks"},
      {{{6, 0}}, false, true, "I 6 and 0 over the two sub-blocks"},
      {{{0, 6}}, false, true, "I 0 and 6 over the two sub-blocks"},
      {{{0, 7}}, false, false, "I 0 and 7 over the two sub-blocks"},
      {{{3}, {3}}, false, true, "I 3 carried to the next block's 3"},
      {{{4}, {3}}, false, false, "I 4 carried to the next block's 3"},
      {{{4}, {3}}, true, true, "I 4 cleared by a restart before the next block's 3"},
      {{{5, 1}, {5, 1}}, false, true, "I of the last sub-block only carried"},
  };
  for (const GateCase& c : cases) {
    Params params;
    params.syms = 8 * static_cast<int>(c.blocks[0].size());
    params.phases = 16;
    Config cfg;
    cfg.format = FMT_8QAM;
    Bps bps(params);
    const std::vector<int64_t> phi(params.syms, 0);
    SymBlock s, d;
    std::vector<std::vector<int64_t>> theta;
    for (size_t n = 0; n < c.blocks.size(); ++n) {
      if (c.restart && n + 1 == c.blocks.size()) bps.restart();
      bps.process(cfg, pairs_and_zeros(13, c.blocks[n]), phi, s, d, theta);
    }
    const int64_t x = c.held ? 8 : 5;
    const int64_t y = c.held ? 8 : 11;
    std::snprintf(label, sizeof label, "%s, %s", c.what, c.held ? "held" : "to the image");
    check(bps.unwrapped(0) == x && bps.unwrapped(1) == y, label, x, bps.unwrapped(0));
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

// FRAME STATE THROUGH THE UPDATE DELAY
struct FrameRun {
  int format = FMT_QPSK;
  int blocks = 0;
  int pilots_off = -1;  // blocks [pilots_off, pilots_on) send data at the pilot positions
  int pilots_on = -1;
  int adapt_off = -1;   // adapt_en cleared from this block on
};

// Runs the whole chain and checks every block's statistic, average and mean against the frame
// state that the test carries itself from every period-ending block to block n + D. Returns the
// blocks at which the estimate turned pilot-masked, and the last block's lock state.
std::vector<int> frame_run(const FrameRun& run, bool* locked_at_end) {
  const Params params;
  const int syms = params.syms;
  const int64_t amplitude = 32;
  const int64_t radius[4] = {64, 128, 555, 845};
  const int period = 40;
  Config cfg;
  cfg.format = run.format;
  cfg.cma_radius = radius[run.format];
  cfg.groups = 1;
  cfg.pilot_period = period;
  cfg.foe_alpha = 4;
  const int delay = cfg.delay();
  const int64_t update_period = int64_t(1) << cfg.upd_log2;

  std::mt19937 rng(3);
  Context ctx(params);
  ctx.restart(0);
  std::vector<std::pair<int64_t, FrameState>> carried;  // (applying block, state)
  FrameState frame;
  Cplx average, last[2];
  int64_t count = 0;
  std::vector<int> onsets;
  bool was_masked = false;
  char what[128];
  for (int b = 0; b < run.blocks; ++b) {
    // INPUT
    const bool pilots = run.pilots_off < 0 || b < run.pilots_off || b >= run.pilots_on;
    Block in(2, std::vector<Cplx>(2 * syms));
    for (int k = 0; k < syms; ++k) {
      const int pos = (b * syms + k) % period;
      for (int p = 0; p < 2; ++p) {
        std::vector<int> sent;
        const Cplx sym = (pilots && pos < 2) ? pilot_symbol(run.format, p, pos, amplitude)
                                             : data_symbol(run.format, rng(), amplitude, sent);
        in[p][2 * k] = sym;
      }
    }
    cfg.adapt_en = run.adapt_off < 0 || b < run.adapt_off;
    ctx.process(cfg, b, in);

    // EXPECTED FRAME STATE
    for (const auto& entry : carried)
      if (entry.first == b) frame = entry.second;
    std::snprintf(what, sizeof what, "format %d block %d pilot-masked", run.format, b);
    check(ctx.foe().pilot_masked() == frame.locked, what, frame.locked, ctx.foe().pilot_masked());
    if (frame.locked && !was_masked) onsets.push_back(b);
    was_masked = frame.locked;

    // EXPECTED STATISTIC
    const SymBlock& y = ctx.ffe_out();
    Cplx stat;
    for (int k = 0; k < syms; ++k) {
      const int pos = (b * syms + k) % period;
      const int from_pilot = (pos - frame.position + period) % period;
      if (frame.locked && (from_pilot == 0 || from_pilot == 1 || from_pilot == 2)) continue;
      const Cplx now[2] = {y[0][k], y[1][k]};
      const Cplx prev[2] = {k ? y[0][k - 1] : last[0], k ? y[1][k - 1] : last[1]};
      const Cplx part = Foe::term(run.format, cfg.sym_level, now, prev);
      stat.re += part.re;
      stat.im += part.im;
    }
    last[0] = y[0][syms - 1];
    last[1] = y[1][syms - 1];

    // EXPECTED AVERAGE
    average.re += stat.re - rnd(average.re, cfg.foe_alpha);
    average.im += stat.im - rnd(average.im, cfg.foe_alpha);
    ++count;
    int shift = cfg.foe_alpha;
    if (run.format == FMT_16QAM) {
      shift = 0;
      while (shift < cfg.foe_alpha && (int64_t(1) << (shift + 1)) <= count) ++shift;
    }
    std::snprintf(what, sizeof what, "format %d block %d average", run.format, b);
    check_point(ctx.foe().average(), average, what);
    std::snprintf(what, sizeof what, "format %d block %d count", run.format, b);
    check(ctx.foe().count() == count, what, count, ctx.foe().count());
    std::snprintf(what, sizeof what, "format %d block %d mean", run.format, b);
    check_point(ctx.foe().mean(), {rnd(average.re, shift), rnd(average.im, shift)}, what);

    // RECORD LEAVING WITH THIS BLOCK'S FRAME STATE
    if ((b + 1) % update_period == 0)
      carried.push_back({b + delay, {ctx.pilot().locked(), ctx.pilot().pilot_position()}});
  }
  *locked_at_end = ctx.pilot().locked();
  return onsets;
}

void test_frame_lag() {
  const char* names[4] = {"BPSK", "QPSK", "8-QAM", "16-QAM"};
  char what[96];
  for (int format = 0; format < 4; ++format) {
    // Lock, loss with the pilots off and relock
    FrameRun run;
    run.format = format;
    run.blocks = 260;
    run.pilots_off = 60;
    run.pilots_on = 110;
    bool locked = false;
    const std::vector<int> onsets = frame_run(run, &locked);
    std::snprintf(what, sizeof what, "%s masks from two lock onsets", names[format]);
    check(onsets.size() == 2, what, 2, onsets.size());
    check(locked, "locked again at the end", 1, locked);

    // adapt_en clear from block 80: the zero records still carry the loss and the relock
    run.adapt_off = 80;
    const std::vector<int> relocked = frame_run(run, &locked);
    std::snprintf(what, sizeof what, "%s masks from two lock onsets without updates", names[format]);
    check(relocked.size() == 2 && locked, what, 2, relocked.size());

    // adapt_en clear from the restart block: masked once the first lock reaches the estimate
    run.blocks = 140;
    run.adapt_off = 0;
    run.pilots_off = -1;
    std::snprintf(what, sizeof what, "%s masked with adapt_en clear", names[format]);
    const std::vector<int> idle = frame_run(run, &locked);
    check(idle.size() == 1 && locked, what, 1, idle.size());
  }
}

// PHASE RAMP FROM THE APPLIED FREQUENCY
void test_ramp() {
  Params params;
  params.syms = 8;
  Config cfg;
  const SymBlock y(2, std::vector<Cplx>(8, Cplx{300, -200}));
  Foe foe(params);
  std::vector<int64_t> phi;

  // g = 1000 for a block, foe_en clear for the next, then g = -500 and g = 16000
  cfg.foe_en = 1;
  SymBlock z = foe.derotate(cfg, 1000, y, phi);
  for (int k = 0; k < 8; ++k) {
    check(phi[k] == 1000 * (k + 1), "ramp of the applied frequency", 1000 * (k + 1), phi[k]);
    check_point(z[1][k], derot(y[1][k], idx(phi[k])), "derotated by the ramp");
  }
  check(foe.phase() == 8000, "Phi advances by P*g", 8000, foe.phase());
  cfg.foe_en = 0;
  z = foe.derotate(cfg, 1000, y, phi);
  for (int k = 0; k < 8; ++k) {
    check(phi[k] == 8000, "foe_en clear holds the phase", 8000, phi[k]);
    check_point(z[0][k], derot(y[0][k], idx(8000)), "derotated by the held phase");
  }
  check(foe.phase() == 8000, "Phi holds with foe_en clear", 8000, foe.phase());
  cfg.foe_en = 1;
  foe.derotate(cfg, -500, y, phi);
  check(phi[0] == 7500 && foe.phase() == 4000, "negative frequency", 4000, foe.phase());
  foe.derotate(cfg, 16000, y, phi);
  check(phi[0] == 20000 && foe.phase() == 928, "Phi wraps at 16 bits", 928, foe.phase());
  foe.restart();
  check(foe.phase() == 0, "restart clears Phi", 0, foe.phase());

  // The estimate is the same with foe_en clear and leaves Phi alone
  const Cplx pattern[2] = {{60, -80}, {100, 50}};
  SymBlock stat_in(2, std::vector<Cplx>(8));
  for (int k = 0; k < 8; ++k) stat_in[0][k] = pattern[k % 2];
  Config on;
  on.foe_alpha = 0;
  Config off = on;
  off.foe_en = 0;
  Foe with(params), without(params);
  with.estimate(on, 0, FrameState(), stat_in);
  without.estimate(off, 0, FrameState(), stat_in);
  const int64_t expected = Foe::frequency_of(FMT_QPSK, Foe::cordic(35, -5));
  check(with.frequency() == expected, "f_n of the block statistic", expected, with.frequency());
  check(expected != 0 && without.frequency() == expected, "f_n not gated by foe_en", expected,
        without.frequency());
  check(without.phase() == 0, "the estimate leaves Phi alone", 0, without.phase());
}

// DP-8-QAM ESTIMATE HELD AFTER THE RESTART BLOCK
// Inner points turning by 0.002 turns per symbol (131 16-bit turns), with the same blocks
// estimated as each format, and a restart at block 100
void test_qam8_hold() {
  const Params params;
  const int syms = params.syms;
  const double pi = std::acos(-1.0);
  const int blocks = 180;
  const int restart_at = 100;
  std::mt19937 rng(11);
  std::vector<SymBlock> input(blocks, SymBlock(2, std::vector<Cplx>(syms)));
  for (int b = 0; b < blocks; ++b) {
    for (int k = 0; k < syms; ++k) {
      const double turn = 2 * pi * 0.002 * (int64_t(b) * syms + k);
      for (int p = 0; p < 2; ++p) {
        const double re = (rng() & 1) ? 128 : -128, im = (rng() & 1) ? 128 : -128;
        input[b][p][k] = {std::llround(re * std::cos(turn) - im * std::sin(turn)),
                          std::llround(im * std::cos(turn) + re * std::sin(turn))};
      }
    }
  }

  const char* names[4] = {"BPSK", "QPSK", "8-QAM", "16-QAM"};
  char what[128];
  for (int format = 0; format < 4; ++format) {
    Config cfg;
    cfg.format = format;
    Foe foe(params);
    Foe reference(params);  // same blocks as DP-QPSK, which shares the shifts
    Config qpsk = cfg;
    qpsk.format = FMT_QPSK;
    int64_t held = 0, early_angles = 0, late_off = 0;
    for (int b = 0; b < blocks; ++b) {
      if (b == restart_at) foe.restart();
      const int64_t c = b < restart_at ? b + 1 : b - restart_at + 1;
      foe.estimate(cfg, b, FrameState(), input[b]);
      const Cplx& mean = foe.mean();
      const int64_t angle = mean == Cplx{} ? 0 : Foe::cordic(mean.re, mean.im);
      const int64_t derived = Foe::frequency_of(format, angle);
      const bool hold = format == FMT_8QAM && c <= 64;
      std::snprintf(what, sizeof what, "%s block %d (c %lld) frequency", names[format], b,
                    static_cast<long long>(c));
      check(foe.frequency() == (hold ? 0 : derived), what, hold ? 0 : derived, foe.frequency());
      if (hold) ++held;
      if (hold && derived != 0) ++early_angles;
      if (format == FMT_8QAM && !hold && std::llabs(derived - 131) > 8) ++late_off;

      // The average and the mean run on during the hold
      if (format == FMT_8QAM && b < restart_at) {
        reference.estimate(qpsk, b, FrameState(), input[b]);
        std::snprintf(what, sizeof what, "8-QAM block %d average as without the hold", b);
        check_point(foe.average(), reference.average(), what);
        check_point(foe.mean(), reference.mean(), what);
      }
    }
    if (format == FMT_8QAM) {
      check(held == 128, "8-QAM held for 64 blocks after each restart block", 128, held);
      check(early_angles == 128, "8-QAM angle runs during the hold", 128, early_angles);
      check(late_off == 0, "8-QAM estimate from block 64 near the offset", 0, late_off);
    }
  }
}

// RECORDS THROUGH THE UPDATE DELAY
struct RecordRun {
  int groups = 2;
  int upd_log2 = 2;
  int blocks = 200;
  int restart_at = -1;  // block that starts a second generation
  std::function<bool(int)> adapt_en = [](int) { return true; };
  std::function<bool(int)> foe_en = [](int) { return true; };
};

struct RecordSeen {
  int64_t records = 0;
  int64_t zero_deltas = 0;
  int64_t frequency_changes = 0;
  int64_t locked_frames = 0;  // blocks whose frame copy is locked
  int64_t gated = 0;          // blocks with foe_en clear and F nonzero
  int64_t dropped = 0;        // records in flight at the second restart block
  int max_pending = 0;
};

// Runs DP-QPSK with a frequency offset and pilots through the chain and checks every block's
// applied taps, F, frame copy, phase ramp and record against the test's own store
RecordSeen record_run(const RecordRun& run) {
  const Params params;
  const int syms = params.syms;
  const int period = 40;
  const double offset = 0.0005;  // turns per symbol
  const double pi = std::acos(-1.0);
  Config cfg;
  cfg.groups = run.groups;
  cfg.upd_log2 = run.upd_log2;
  cfg.pilot_period = period;
  cfg.foe_alpha = 4;
  // A radius below the points' own keeps the CMA error, and so the deltas, away from zero.
  cfg.cma_radius = 120;
  cfg.mu_cma = 6;
  const int64_t delay = cfg.delay();
  const int64_t update_period = int64_t(1) << run.upd_log2;

  struct Store {
    TapSet taps;
    int64_t freq = 0;
    FrameState frame;
    int64_t phase = 0;
    int64_t updates = 0;
    std::vector<std::pair<int64_t, Record>> pending;
  };
  auto reset = [&](Store& s) {
    s = Store();
    s.taps = TapSet(params.taps);
    s.taps.at(0, 0, (params.taps - 1) / 2).re = int64_t(1) << 20;
    s.taps.at(1, 1, (params.taps - 1) / 2).re = int64_t(1) << 20;
  };

  std::mt19937 rng(5);
  Context ctx(params);
  Store store;
  RecordSeen seen;
  int64_t n = 0;
  char what[128];
  for (int b = 0; b < run.blocks; ++b) {
    // INPUT
    Block in(2, std::vector<Cplx>(2 * syms));
    for (int k = 0; k < syms; ++k) {
      const int64_t m = int64_t(b) * syms + k;
      const double turn = 2 * pi * offset * m;
      for (int p = 0; p < 2; ++p) {
        std::vector<int> sent;
        const int pos = static_cast<int>(m % period);
        const Cplx sym = pos < 2 ? pilot_symbol(FMT_QPSK, p, pos, 32)
                                 : data_symbol(FMT_QPSK, rng(), 32, sent);
        in[p][2 * k] = {std::llround(sym.re * std::cos(turn) - sym.im * std::sin(turn)),
                        std::llround(sym.im * std::cos(turn) + sym.re * std::sin(turn))};
      }
    }

    // RESTART AND DUE RECORDS
    if (b == 0 || b == run.restart_at) {
      if (b) seen.dropped = store.pending.size();
      ctx.restart(b);
      reset(store);
      n = 0;
    }
    for (auto it = store.pending.begin(); it != store.pending.end();) {
      if (it->first != n) {
        ++it;
        continue;
      }
      const Record& r = it->second;
      for (size_t k = 0; k < store.taps.h.size(); ++k) {
        store.taps.h[k].re = sat(store.taps.h[k].re + r.delta.h[k].re, 22);
        store.taps.h[k].im = sat(store.taps.h[k].im + r.delta.h[k].im, 22);
      }
      ++seen.records;
      if (r.delta.zero()) ++seen.zero_deltas;
      if (r.freq != store.freq) ++seen.frequency_changes;
      store.freq = r.freq;
      store.frame = r.frame;
      it = store.pending.erase(it);
    }

    cfg.adapt_en = run.adapt_en(b);
    cfg.foe_en = run.foe_en(b);
    ctx.process(cfg, b, in);

    // APPLIED STATE
    std::snprintf(what, sizeof what, "groups %d block %d", run.groups, b);
    check(ctx.ffe().frequency() == store.freq, what, store.freq, ctx.ffe().frequency());
    check(ctx.ffe().frame().locked == store.frame.locked, what, store.frame.locked,
          ctx.ffe().frame().locked);
    check(ctx.ffe().frame().position == store.frame.position, what, store.frame.position,
          ctx.ffe().frame().position);
    for (size_t k = 0; k < store.taps.h.size(); ++k)
      check_point(ctx.ffe().taps().h[k], store.taps.h[k], what);
    if (store.frame.locked) ++seen.locked_frames;
    if (!cfg.foe_en && store.freq != 0) ++seen.gated;
    if (n == 0) check(ctx.foe().count() == 1, "estimate restarts at the restart block", 1,
                      ctx.foe().count());

    // PHASE RAMP
    const int64_t ramp = cfg.foe_en ? store.freq : 0;
    for (int k = 0; k < syms; ++k) {
      const int64_t phi = wrap16(store.phase + (k + 1) * ramp);
      check(ctx.lane_phases()[k] == phi, what, phi, ctx.lane_phases()[k]);
      for (int o = 0; o < 2; ++o)
        check_point(ctx.foe_out()[o][k], derot(ctx.ffe_out()[o][k], idx(phi)), what);
    }
    store.phase = wrap16(store.phase + syms * ramp);

    // RECORD
    const bool period_end = (n + 1) % update_period == 0;
    if (period_end && cfg.adapt_en) ++store.updates;
    check(ctx.record_formed() == period_end, "a record at every period end", period_end,
          ctx.record_formed());
    check(ctx.adapt().updates_formed() == store.updates, "count of updates with adapt_en",
          store.updates, ctx.adapt().updates_formed());
    if (period_end && ctx.record_formed()) {
      const Record& r = ctx.record();
      const Cplx& mean = ctx.foe().mean();
      const int64_t angle = mean == Cplx{} ? 0 : Foe::cordic(mean.re, mean.im);
      const int64_t f = Foe::frequency_of(FMT_QPSK, angle);
      check(r.freq == f, "record carries f_n", f, r.freq);
      if (!cfg.adapt_en) check(r.delta.zero(), "zero delta with adapt_en clear", 1, 0);
      check(r.frame.locked == ctx.pilot().locked() && r.frame.position == ctx.pilot().pilot_position(),
            "record carries the pilot state after the block", ctx.pilot().locked(), r.frame.locked);
      store.pending.push_back({n + delay, r});
    }
    check(ctx.ffe().pending() == static_cast<int>(store.pending.size()), "records in flight",
          store.pending.size(), ctx.ffe().pending());
    seen.max_pending = std::max(seen.max_pending, ctx.ffe().pending());
    ++n;
  }

  check(ctx.ffe().records_applied() == seen.records, "records applied, model count", seen.records,
        ctx.ffe().records_applied());
  check(ctx.ffe().zero_deltas_applied() == seen.zero_deltas, "zero deltas applied, model count",
        seen.zero_deltas, ctx.ffe().zero_deltas_applied());
  check(ctx.ffe().frequency_changes() == seen.frequency_changes,
        "frequency changes, model count", seen.frequency_changes, ctx.ffe().frequency_changes());
  return seen;
}

void test_records() {
  // Two groups (D = 12) on U = 4: adapt_en clear up to block 48, foe_en clear for blocks 60 to
  // 89, a second generation from block 130 with three records in flight
  RecordRun two;
  two.restart_at = 130;
  two.adapt_en = [](int b) { return b >= 48; };
  two.foe_en = [](int b) { return b < 60 || b >= 90; };
  const RecordSeen a = record_run(two);
  check(a.zero_deltas == 12, "zero deltas applied, one per period with adapt_en clear", 12,
        a.zero_deltas);
  check(a.records > a.zero_deltas, "nonzero deltas applied with adapt_en set", 1,
        a.records - a.zero_deltas);
  check(a.frequency_changes > 0, "applied frequency changed by a record", 1, a.frequency_changes);
  check(a.locked_frames > 0, "frame copy locked by a record", 1, a.locked_frames);
  check(a.gated == 30, "F held off the ramp with foe_en clear", 30, a.gated);
  check(a.dropped == 3, "records of the old generation dropped", 3, a.dropped);
  check(a.max_pending == 3, "records in flight, two groups", 3, a.max_pending);

  // One group on U = 1: a record every block, six in flight
  RecordRun one;
  one.groups = 1;
  one.upd_log2 = 0;
  one.blocks = 120;
  one.adapt_en = [](int b) { return (b / 10) % 2 == 1; };
  const RecordSeen c = record_run(one);
  check(c.records == 114, "records applied, one group", 114, c.records);
  check(c.zero_deltas == 60, "zero deltas applied, one group", 60, c.zero_deltas);
  check(c.max_pending == 6, "records in flight, one group", 6, c.max_pending);

  // Eight groups (D = 48) on U = 8, the shortest legal period: six in flight
  RecordRun eight;
  eight.groups = 8;
  eight.upd_log2 = 3;
  eight.blocks = 200;
  eight.foe_en = [](int b) { return b < 120; };
  const RecordSeen e = record_run(eight);
  check(e.max_pending == 6 && e.max_pending <= kPending, "records in flight, eight groups", 6,
        e.max_pending);
  check(e.locked_frames > 0, "frame copy locked at eight groups", 1, e.locked_frames);
  check(e.zero_deltas == 0 && e.records == 19, "records applied at eight groups", 19, e.records);
}

}  // namespace

int main() {
  test_trig();
  test_codes();
  test_decisions();
  test_format_codes();
  test_sectors();
  test_foe();
  test_foe_pilot_lanes();
  test_update_frame();
  test_foe_average_runs_on();
  test_rings();
  test_error_widths();
  test_step();
  test_update_delay();
  test_modes();
  test_period_modes();
  test_largest_gradient();
  test_bps();
  test_bps_ties();
  test_bps_no_slip();
  test_bps_pair_flags();
  test_bps_twin();
  test_bps_twin_sweep();
  test_bps_twin_process();
  test_bps_twin_gate();
  test_cordic();
  test_chain();
  test_frame_lag();
  test_ramp();
  test_qam8_hold();
  test_records();
  if (g_failures) {
    std::printf("pf_model_selftest: %d failures\n", g_failures);
    return 1;
  }
  std::printf("PASS pf_model_selftest\n");
  return 0;
}
