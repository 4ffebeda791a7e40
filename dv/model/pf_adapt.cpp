#include "pf_adapt.h"

namespace pf {

Adapt::Adapt(const Params& params) : params_(params), gradient_(params.taps) { restart(); }

void Adapt::restart() {
  gradient_ = TapSet(params_.taps);
  periods_ = 0;
}

Cplx Adapt::cma_error(const Cplx& y, int64_t radius) {
  const int64_t m = shr(y.re * y.re + y.im * y.im, 8);
  return {sat(rnd(y.re * (radius - m), 6), 12), sat(rnd(y.im * (radius - m), 6), 12)};
}

Cplx Adapt::dd_error(const Cplx& s, const Cplx& d, int64_t theta) {
  const Cplx eps{d.re - s.re, d.im - s.im};
  return rot(eps, idx(theta), 12);
}

bool Adapt::process(const Config& cfg, int64_t n, const Block& ext, const SymBlock& y,
                    const SymBlock& s, const SymBlock& d,
                    const std::vector<std::vector<int64_t>>& theta, TapSet& delta) {
  const int syms = params_.syms;
  const int taps = params_.taps;
  const int off = ((taps - 1) / 2) % 2;
  const bool dd = dd_mode(cfg);

  // GRADIENT
  for (int a = 0; a < ADAPT_SYMS; ++a) {
    const int k = a * syms / ADAPT_SYMS;
    Cplx e[2];
    if (dd) {
      for (int o = 0; o < 2; ++o) e[o] = dd_error(s[o][k], d[o][k], theta[o][k]);
    } else {
      e[0] = cma_error(y[0][k], cfg.cma_radius);
    }
    for (int o = 0; o < 2; ++o) {
      for (int i = 0; i < 2; ++i) {
        for (int t = 0; t < taps; ++t) {
          const Cplx p = mul_conj(e[o], ext[i][2 * k + t + off]);
          gradient_.at(o, i, t).re += p.re;
          gradient_.at(o, i, t).im += p.im;
        }
      }
    }
  }

  // PERIOD END
  const int64_t period = int64_t(1) << cfg.upd_log2;
  if ((n + 1) % period != 0) return false;
  periods_ = std::min<int64_t>(periods_ + 1, 4095);
  const bool formed = cfg.adapt_en;
  if (formed) form(dd, dd ? cfg.mu_dd : cfg.mu_cma, delta);
  gradient_ = TapSet(taps);
  return formed;
}

void Adapt::form(bool dd, int mu, TapSet& delta) const {
  const int taps = params_.taps;
  delta = TapSet(taps);
  for (int o = 0; o < 2; ++o) {
    for (int i = 0; i < 2; ++i) {
      for (int t = 0; t < taps; ++t) {
        const Cplx& g = gradient_.at(o, i, t);
        delta.at(o, i, t) = {sat(rnd(g.re, mu), 22), sat(rnd(g.im, mu), 22)};
      }
    }
  }
  if (dd) return;

  // ORTHOGONALITY
  for (int t = 0; t < taps; ++t) {
    const Cplx& xx = delta.at(0, 0, taps - 1 - t);
    const Cplx& xy = delta.at(0, 1, taps - 1 - t);
    delta.at(1, 1, t) = {xx.re, sat(-xx.im, 22)};
    delta.at(1, 0, t) = {sat(-xy.re, 22), xy.im};
  }
}

}  // namespace pf
