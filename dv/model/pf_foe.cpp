#include "pf_foe.h"

namespace pf {

namespace {

const int64_t atan_t[14] = {8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

// Shifts sv and sw per format
const int V_SHIFT[4] = {6, 6, 8, 8};
const int W_SHIFT[4] = {9, 9, 9, 11};

int64_t to_signed16(int64_t a) {
  a &= 0xFFFF;
  return a >= 0x8000 ? a - 0x10000 : a;
}

}  // namespace

Foe::Foe(const Params& params) : params_(params) { restart(); }

void Foe::restart() {
  average_ = {};
  phase_ = 0;
  frequency_ = 0;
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

Cplx Foe::term(int format, const Cplx& y, const Cplx& prev) {
  const Cplx v = sat_rnd(mul_conj(y, prev), V_SHIFT[format & 3], 12);
  const Cplx w = sat_rnd(mul(v, v), W_SHIFT[format & 3], 12);
  if (half_turn(format)) return w;
  return sat_rnd(mul(w, w), W_SHIFT[format & 3], 12);
}

int64_t Foe::frequency_of(int format, int64_t angle) {
  return shr(angle, half_turn(format) ? 1 : 2);
}

SymBlock Foe::process(const Config& cfg, const SymBlock& y, std::vector<int64_t>& phi) {
  const int syms = params_.syms;

  // STATISTIC
  Cplx stat;
  for (int o = 0; o < 2; ++o) {
    Cplx prev = last_[o];
    for (int k = 0; k < syms; ++k) {
      const Cplx part = term(cfg.format, y[o][k], prev);
      stat.re += part.re;
      stat.im += part.im;
      prev = y[o][k];
    }
    last_[o] = y[o][syms - 1];
  }

  // AVERAGE AND ANGLE
  average_.re = average_.re + shr(stat.re - average_.re, cfg.foe_alpha);
  average_.im = average_.im + shr(stat.im - average_.im, cfg.foe_alpha);
  frequency_ = cfg.foe_en ? frequency_of(cfg.format, cordic(average_.re, average_.im)) : 0;

  // PHASE RAMP
  phi.assign(syms, 0);
  SymBlock z(2, std::vector<Cplx>(syms));
  for (int k = 0; k < syms; ++k) {
    phi[k] = wrap16(phase_ + (k + 1) * frequency_);
    for (int o = 0; o < 2; ++o) z[o][k] = derot(y[o][k], idx(phi[k]));
  }
  phase_ = wrap16(phase_ + syms * frequency_);
  return z;
}

}  // namespace pf
