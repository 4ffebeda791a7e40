#include "pf_bps.h"

#include <cstdlib>

#include "pf_demap.h"

namespace pf {

namespace {

const int SUB_SYMS = 8;
constexpr int kBpsTieShift = 1;  // ambiguous within W >> 1 of the partner

int64_t dist(const Cplx& r, const Cplx& d) {
  const int64_t dr = std::min<int64_t>(std::llabs(r.re - d.re) >> 3, 31);
  const int64_t di = std::min<int64_t>(std::llabs(r.im - d.im) >> 3, 31);
  return dr * dr + di * di;
}

}  // namespace

Bps::Bps(const Params& params) : params_(params) { restart(); }

void Bps::restart() {
  for (int p = 0; p < 2; ++p) {
    last_sum_[p].assign(params_.phases, 0);
    unwrap_[p] = params_.phases / 2;
  }
}

int Bps::step(int format, int phases) { return (half_turn(format) ? 512 : 256) / phases; }

Bps::Estimate Bps::estimate(const std::vector<int64_t>& window) {
  const int phases = static_cast<int>(window.size());
  Estimate e;
  for (int b = 1; b < phases; ++b) {
    if (window[b] < window[e.best]) e.best = b;
  }
  const int64_t partner = window[(e.best + phases / 2) % phases];
  e.ambiguous = partner - window[e.best] <= (window[e.best] >> kBpsTieShift);
  return e;
}

int64_t Bps::unwrap(int format, int phases, int64_t u, const Estimate& estimate) {
  // DP-8-QAM inner points form a QPSK ring, so a window of them also fits a quarter turn away.
  // An ambiguous window therefore moves u to the nearer of the pair instead of to bh.
  const int range = (format == FMT_8QAM && estimate.ambiguous) ? phases / 2 : phases;
  int64_t delta = mod(estimate.best - u, range);
  if (delta >= range / 2) delta -= range;
  return mod(u + delta, 4 * phases);
}

void Bps::process(const Config& cfg, const SymBlock& z, const std::vector<int64_t>& phi, SymBlock& s,
                  SymBlock& d, std::vector<std::vector<int64_t>>& theta) {
  const int syms = params_.syms;
  const int phases = params_.phases;
  const int st = step(cfg.format, phases);
  const int64_t modulus = 4 * phases;
  const int subs = syms >= SUB_SYMS ? syms / SUB_SYMS : 1;
  const int sub_len = syms / subs;

  s.assign(2, std::vector<Cplx>(syms));
  d.assign(2, std::vector<Cplx>(syms));
  theta.assign(2, std::vector<int64_t>(syms));

  for (int p = 0; p < 2; ++p) {
    for (int j = 0; j < subs; ++j) {
      // SUB-BLOCK DISTANCES
      std::vector<int64_t> sum(phases, 0);
      for (int b = 0; b < phases; ++b) {
        const int64_t mb = mod(int64_t(b - phases / 2) * st, 1024);
        for (int k = j * sub_len; k < (j + 1) * sub_len; ++k) {
          const Cplx r = derot(z[p][k], mb);
          sum[b] += dist(r, Demap::decide(cfg.format, cfg.sym_level, r));
        }
      }

      // WINDOW AND ESTIMATE
      std::vector<int64_t> window(phases);
      for (int b = 0; b < phases; ++b) window[b] = last_sum_[p][b] + sum[b];
      last_sum_[p] = sum;

      // UNWRAP
      unwrap_[p] = unwrap(cfg.format, phases, unwrap_[p], estimate(window));
      const int64_t mu = mod(mod(unwrap_[p] - phases / 2, modulus) * st, 1024);

      for (int k = j * sub_len; k < (j + 1) * sub_len; ++k) {
        s[p][k] = derot(z[p][k], mu);
        d[p][k] = Demap::decide(cfg.format, cfg.sym_level, s[p][k]);
        theta[p][k] = wrap16(phi[k] + mu * 64);
      }
    }
  }
}

}  // namespace pf
