#include "pf_foe.h"

namespace pf {

namespace {

const int64_t atan_t[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

// Blocks from the restart block over which the DP-8-QAM estimate is held at zero
const int64_t kQam8HeldBlocks = 64;

// Shifts sv and sw per format
const int V_SHIFT[4] = {6, 6, 6, 8};
const int W_SHIFT[4] = {9, 9, 9, 11};

int64_t to_signed16(int64_t a) {
  a &= 0xFFFF;
  return a >= 0x8000 ? a - 0x10000 : a;
}

}  // namespace

Foe::Foe(const Params& params) : params_(params) { restart(); }

void Foe::restart() {
  average_ = mean_ = {};
  count_ = 0;
  phase_ = 0;
  frequency_ = 0;
  pilot_masked_ = false;
  last_[0] = last_[1] = {};
}

int64_t Foe::cordic(int64_t x, int64_t y) {
  int64_t a = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    a = 32768;
  }
  for (int i = 0; i < 14; ++i) {
    const int64_t xs = shr(x, i), ys = shr(y, i);
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      a = wrap16(a + atan_t[i]);
    } else {
      x = x - ys;
      y = y + xs;
      a = wrap16(a - atan_t[i]);
    }
  }
  return to_signed16(a);
}

namespace {

// A DP-8-QAM pair counts only when both points are inner ones, |v|^2 below twice their own
const int64_t INNER_PAIR = int64_t(1) << 19;

// q of one polarization's v
Cplx power(int format, const Cplx& v) {
  const Cplx w = sat_rnd(mul(v, v), W_SHIFT[format & 3], 12);
  if (format == FMT_8QAM && v.re * v.re + v.im * v.im >= INNER_PAIR) return {};
  return sat_rnd(mul(w, w), W_SHIFT[format & 3], 12);
}

// q of a DP-16-QAM pair, zero unless both points sit on the inner or the outer ring
Cplx ring_power(int level, const Cplx& y, const Cplx& prev, const Cplx& v) {
  if (Foe::ring(level, y) == 1 || Foe::ring(level, prev) == 1) return {};
  return power(FMT_16QAM, v);
}

}  // namespace

int Foe::ring(int level, const Cplx& y) {
  const int64_t magnitude = y.re * y.re + y.im * y.im;
  const int64_t square = int64_t(level) * level;
  if (magnitude < 6 * square) return 0;
  return magnitude < 14 * square ? 1 : 2;
}

int64_t Foe::mean_of(int64_t a, int alpha) { return rnd(a, alpha); }

int Foe::mean_shift(int alpha, int64_t count) {
  int level = 0;
  while ((int64_t(2) << level) <= count) ++level;
  return std::min(alpha, level);
}

Cplx Foe::term(int format, int level, const Cplx y[2], const Cplx prev[2]) {
  const int sv = V_SHIFT[format & 3], sw = W_SHIFT[format & 3];
  const Cplx x_v = sat_rnd(mul_conj(y[0], prev[0]), sv, 12);
  const Cplx y_v = sat_rnd(mul_conj(y[1], prev[1]), sv, 12);
  if (format == FMT_BPSK) {
    const Cplx v = {sat(x_v.re + y_v.re, 12), sat(x_v.im + y_v.im, 12)};
    return sat_rnd(mul(v, v), sw, 12);
  }
  if (format == FMT_16QAM) {
    const Cplx x_term = ring_power(level, y[0], prev[0], x_v);
    const Cplx y_term = ring_power(level, y[1], prev[1], y_v);
    return {x_term.re + y_term.re, x_term.im + y_term.im};
  }
  const Cplx x_term = power(format, x_v);
  const Cplx y_term = power(format, y_v);
  return {x_term.re + y_term.re, x_term.im + y_term.im};
}

Cplx Foe::term(int format, int level, const Cplx& y, const Cplx& prev) {
  const Cplx pair[2] = {y, {}};
  const Cplx silent[2] = {prev, {}};
  return term(format, level, pair, silent);
}

int64_t Foe::frequency_of(int format, int64_t angle) {
  return shr(angle, format == FMT_BPSK ? 1 : 2);
}

bool Foe::pilot_pair(int period, int64_t first, int lane, int position) {
  return mod(first + lane - position, period) <= 2;
}

void Foe::estimate(const Config& cfg, int64_t n, const FrameState& frame, const SymBlock& y) {
  const int syms = params_.syms;
  const int period = cfg.pilot_period;
  pilot_masked_ = frame.locked && period > 0;
  // n is not wrapped at 2^16, so this stays the frame position that the pilot count gives.
  const int64_t first = pilot_masked_ ? mod(n * syms, period) : 0;

  // STATISTIC
  Cplx stat;
  Cplx prev[2] = {last_[0], last_[1]};
  for (int k = 0; k < syms; ++k) {
    const Cplx now[2] = {y[0][k], y[1][k]};
    if (!pilot_masked_ || !pilot_pair(period, first, k, frame.position)) {
      const Cplx part = term(cfg.format, cfg.sym_level, now, prev);
      stat.re += part.re;
      stat.im += part.im;
    }
    prev[0] = now[0];
    prev[1] = now[1];
  }
  last_[0] = y[0][syms - 1];
  last_[1] = y[1][syms - 1];

  // AVERAGE AND ANGLE
  average_.re = average_.re - mean_of(average_.re, cfg.foe_alpha) + stat.re;
  average_.im = average_.im - mean_of(average_.im, cfg.foe_alpha) + stat.im;
  count_ = std::min(count_ + 1, int64_t(1) << 15);
  const int shift = cfg.format == FMT_16QAM ? mean_shift(cfg.foe_alpha, count_) : cfg.foe_alpha;
  mean_ = {mean_of(average_.re, shift), mean_of(average_.im, shift)};
  const int64_t angle = (mean_.re == 0 && mean_.im == 0) ? 0 : cordic(mean_.re, mean_.im);
  frequency_ = frequency_of(cfg.format, angle);

  // Hold DP-8-QAM at zero while its mean is a few units and its angle swings
  if (cfg.format == FMT_8QAM && count_ <= kQam8HeldBlocks) frequency_ = 0;
}

SymBlock Foe::derotate(const Config& cfg, int64_t applied, const SymBlock& y,
                       std::vector<int64_t>& phi) {
  const int syms = params_.syms;
  const int64_t ramp = cfg.foe_en ? applied : 0;
  phi.assign(syms, 0);
  SymBlock z(2, std::vector<Cplx>(syms));
  for (int k = 0; k < syms; ++k) {
    phi[k] = wrap16(phase_ + (k + 1) * ramp);
    for (int o = 0; o < 2; ++o) z[o][k] = derot(y[o][k], idx(phi[k]));
  }
  phase_ = wrap16(phase_ + syms * ramp);
  return z;
}

}  // namespace pf
