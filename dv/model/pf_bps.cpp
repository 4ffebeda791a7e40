#include "pf_bps.h"

#include <cstdlib>

#include "pf_demap.h"

namespace pf {

namespace {

const int SUB_SYMS = 8;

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
      int best = 0;
      int64_t best_window = -1;
      for (int b = 0; b < phases; ++b) {
        const int64_t window = last_sum_[p][b] + sum[b];
        if (best_window < 0 || window < best_window) {
          best_window = window;
          best = b;
        }
      }
      last_sum_[p] = sum;

      // UNWRAP
      int64_t delta = mod(best - unwrap_[p], phases);
      if (delta >= phases / 2) delta -= phases;
      unwrap_[p] = mod(unwrap_[p] + delta, modulus);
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
