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
    last_pairs_[p].assign(params_.phases, 0);
    last_inner_[p].assign(params_.phases, 0);
    unwrap_[p] = params_.phases / 2;
  }
}

int Bps::step(int format, int phases) { return (half_turn(format) ? 512 : 256) / phases; }

int Bps::pairs_of(int format, int64_t level, const Cplx& d) {
  if (format != FMT_8QAM || std::llabs(d.re) != 3 * level) return 0;
  return (d.re < 0) == (d.im < 0) ? PAIR_A : PAIR_B;
}

Bps::Estimate Bps::estimate(const std::vector<int64_t>& window, const std::vector<int>& pairs,
                            const std::vector<int>& inner) {
  const int phases = static_cast<int>(window.size());
  Estimate e;
  for (int b = 1; b < phases; ++b) {
    if (window[b] < window[e.best]) e.best = b;
  }
  const int64_t partner = window[(e.best + phases / 2) % phases];
  e.ambiguous = partner - window[e.best] <= (window[e.best] >> kBpsTieShift);
  e.one_pair = (pairs[e.best] == PAIR_A || pairs[e.best] == PAIR_B) && inner[e.best] <= TWIN_INNER;
  e.pair_b = pairs[e.best] == PAIR_B;
  // The twin lies away from the image: below bh for pair B, above it for pair A.
  const int side = e.pair_b ? 1 : -1;
  const int near = static_cast<int>(mod(e.best - side * twin_near(phases), phases));
  const int far = static_cast<int>(mod(e.best - side * (twin_near(phases) + 1), phases));
  e.twin_far = window[far] < window[near];
  return e;
}

int64_t Bps::unwrap(int format, int phases, int64_t u, const Estimate& estimate) {
  // DP-8-QAM inner points form a QPSK ring, so a window of them also fits a quarter turn away.
  // An ambiguous window therefore moves u to the nearer of the pair instead of to bh.
  const int range = (format == FMT_8QAM && estimate.ambiguous) ? phases / 2 : phases;
  int64_t delta = mod(estimate.best - u, range);
  if (delta >= range / 2) delta -= range;
  // A DP-8-QAM outer pair fits as well at its image, 2*atan(1/3) away. When one pair and few
  // inner points are decided at bh and the twin of bh is nearer u, the window steps to the
  // lower of the two test phases nearest the twin, and never past u.
  if (format == FMT_8QAM && !estimate.ambiguous && estimate.one_pair) {
    const int side = estimate.pair_b ? 1 : -1;
    const int64_t towards = side * delta;
    if (towards >= twin_step(phases)) {
      const int twin = twin_near(phases) + (estimate.twin_far ? 1 : 0);
      delta = towards >= twin ? delta - side * twin : 0;
    }
  }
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
      std::vector<int> pairs(phases, 0);
      std::vector<int> inner(phases, 0);
      for (int b = 0; b < phases; ++b) {
        const int64_t mb = mod(int64_t(b - phases / 2) * st, 1024);
        for (int k = j * sub_len; k < (j + 1) * sub_len; ++k) {
          const Cplx r = derot(z[p][k], mb);
          const Cplx dr = Demap::decide(cfg.format, cfg.sym_level, r);
          sum[b] += dist(r, dr);
          pairs[b] |= pairs_of(cfg.format, cfg.sym_level, dr);
          if (cfg.format == FMT_8QAM && std::llabs(dr.re) == cfg.sym_level) ++inner[b];
        }
      }

      // WINDOW AND ESTIMATE
      std::vector<int64_t> window(phases);
      std::vector<int> window_pairs(phases);
      std::vector<int> window_inner(phases);
      for (int b = 0; b < phases; ++b) {
        window[b] = last_sum_[p][b] + sum[b];
        window_pairs[b] = last_pairs_[p][b] | pairs[b];
        window_inner[b] = last_inner_[p][b] + inner[b];
      }
      last_sum_[p] = sum;
      last_pairs_[p] = pairs;
      last_inner_[p] = inner;

      // UNWRAP
      unwrap_[p] = unwrap(cfg.format, phases, unwrap_[p], estimate(window, window_pairs, window_inner));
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
