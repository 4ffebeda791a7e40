#include "pf_adapt.h"

#include <cstdlib>

namespace pf {

namespace {

int64_t magnitude(const Cplx& y) { return shr(y.re * y.re + y.im * y.im, 8); }

std::vector<int> rings(int format) {
  switch (format) {
    case FMT_BPSK: return {1};
    case FMT_QPSK: return {2};
    case FMT_8QAM: return {2, 10};
    default: return {2, 10, 18};
  }
}

int64_t ring_radius(int ring, int64_t level) { return shr(ring * level * level, 8); }

Cplx radial_error(const Cplx& y, int64_t radius, int64_t m) {
  return sat_rnd({y.re * (radius - m), y.im * (radius - m)}, 6, Adapt::CMA_ERR_BITS);
}

}  // namespace

Adapt::Adapt(const Params& params) : params_(params), gradient_(params.taps) { restart(); }

void Adapt::restart() {
  gradient_ = TapSet(params_.taps);
  updates_ = 0;
  mode_ = CMA;
}

Adapt::Mode Adapt::next_mode(const Config& cfg) const {
  if (updates_ < cfg.cma_periods) return CMA;
  return cfg.rde ? RADIUS : DECISION;
}

Cplx Adapt::cma_error(const Cplx& y, int64_t radius) {
  return radial_error(y, radius, magnitude(y));
}

int Adapt::ring(int format, int64_t level, int64_t m) {
  int best = 0;
  int64_t best_distance = -1;
  for (int r : rings(format)) {
    const int64_t distance = std::llabs(ring_radius(r, level) - m);
    if (best_distance < 0 || distance < best_distance) {
      best = r;
      best_distance = distance;
    }
  }
  return best;
}

Cplx Adapt::radius_error(int format, int64_t level, const Cplx& y) {
  const int64_t m = magnitude(y);
  return radial_error(y, ring_radius(ring(format, level, m), level), m);
}

Cplx Adapt::dd_error(const Cplx& s, const Cplx& d, int64_t theta) {
  const Cplx eps{d.re - s.re, d.im - s.im};
  return rot(eps, idx(theta), DD_ERR_BITS);
}

int64_t Adapt::step(int64_t gradient, int mu, bool half) {
  return sat(rnd((half ? 3 : 2) * gradient, mu + 1), DELTA_BITS);
}

bool Adapt::process(const Config& cfg, int64_t n, const Block& ext, const SymBlock& y,
                    const SymBlock& s, const SymBlock& d,
                    const std::vector<std::vector<int64_t>>& theta, TapSet& delta) {
  const int syms = params_.syms;
  const int taps = params_.taps;
  const int off = ((taps - 1) / 2) % 2;
  const int64_t period = int64_t(1) << cfg.upd_log2;

  // The first block of a period sets the mode of every block in it, so a commit of rde or
  // cma_periods that lands mid-period waits for the next period.
  if (n % period == 0) mode_ = next_mode(cfg);
  const Mode block_mode = mode_;
  const bool orthogonal = block_mode == CMA || cfg.format == FMT_BPSK;

  // GRADIENT
  for (int a = 0; a < ADAPT_SYMS; ++a) {
    const int k = a * syms / ADAPT_SYMS;
    Cplx e[2];
    for (int o = 0; o < (orthogonal ? 1 : 2); ++o) {
      switch (block_mode) {
        case CMA: e[o] = cma_error(y[o][k], cfg.cma_radius); break;
        case RADIUS: e[o] = radius_error(cfg.format, cfg.sym_level, y[o][k]); break;
        case DECISION: e[o] = dd_error(s[o][k], d[o][k], theta[o][k]); break;
      }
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
  if ((n + 1) % period != 0) return false;
  if (cfg.adapt_en) {
    updates_ = std::min<int64_t>(updates_ + 1, MAX_UPDATES);
    const bool decision = block_mode == DECISION;
    const int mu = decision ? cfg.mu_dd : cfg.mu_cma;
    const bool half = decision ? cfg.mu_dd_half : cfg.mu_cma_half;
    form(orthogonal, mu, half, delta);
  } else {
    delta = TapSet(taps);
  }
  gradient_ = TapSet(taps);
  return true;
}

void Adapt::form(bool orthogonal, int mu, bool half, TapSet& delta) const {
  const int taps = params_.taps;
  delta = TapSet(taps);
  for (int o = 0; o < 2; ++o) {
    for (int i = 0; i < 2; ++i) {
      for (int t = 0; t < taps; ++t) {
        const Cplx& g = gradient_.at(o, i, t);
        delta.at(o, i, t) = {step(g.re, mu, half), step(g.im, mu, half)};
      }
    }
  }
  if (!orthogonal) return;

  // ORTHOGONALITY
  for (int t = 0; t < taps; ++t) {
    const Cplx& xx = delta.at(0, 0, taps - 1 - t);
    const Cplx& xy = delta.at(0, 1, taps - 1 - t);
    delta.at(1, 1, t) = {xx.re, sat(-xx.im, DELTA_BITS)};
    delta.at(1, 0, t) = {sat(-xy.re, DELTA_BITS), xy.im};
  }
}

}  // namespace pf
