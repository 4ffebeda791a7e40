#include "pf_ffe.h"

namespace pf {

Ffe::Ffe(const Params& params) : params_(params), store_(params.taps) { restart(); }

void Ffe::restart() {
  store_ = TapSet(params_.taps);
  store_.at(0, 0, center()).re = int64_t(1) << 20;
  store_.at(1, 1, center()).re = int64_t(1) << 20;
  tail_.assign(2, std::vector<Cplx>(params_.taps - 1));
  pending_.clear();
  frame_ = FrameState();
  frequency_ = 0;
}

void Ffe::schedule(int64_t target, const Record& record) { pending_.push_back({target, record}); }

void Ffe::apply_due(int64_t n) {
  for (auto it = pending_.begin(); it != pending_.end();) {
    // A record whose target has passed can never apply (no groups, so D = 0).
    if (it->target > n) {
      ++it;
      continue;
    }
    if (it->target == n) {
      const Record& r = it->record;
      for (size_t k = 0; k < store_.h.size(); ++k) {
        store_.h[k].re = sat(store_.h[k].re + r.delta.h[k].re, 22);
        store_.h[k].im = sat(store_.h[k].im + r.delta.h[k].im, 22);
      }
      ++records_applied_;
      if (r.delta.zero()) ++zero_deltas_applied_;
      if (r.freq != frequency_) ++frequency_changes_;
      frequency_ = r.freq;
      frame_ = r.frame;
    }
    it = pending_.erase(it);
  }
}

void Ffe::filter(const Block& in, Block& ext, SymBlock& y) {
  const int taps = params_.taps;
  const int syms = params_.syms;
  const int samples = 2 * syms;

  // EXTENDED INPUT
  ext.assign(2, std::vector<Cplx>(samples + taps - 1));
  for (int i = 0; i < 2; ++i) {
    for (int s = 0; s < taps - 1; ++s) ext[i][s] = tail_[i][s];
    for (int s = 0; s < samples; ++s) ext[i][taps - 1 + s] = in[i][s];
    for (int s = 0; s < taps - 1; ++s) tail_[i][s] = in[i][samples - (taps - 1) + s];
  }

  // BUTTERFLY
  y.assign(2, std::vector<Cplx>(syms));
  for (int o = 0; o < 2; ++o) {
    for (int k = 0; k < syms; ++k) {
      Cplx acc;
      for (int i = 0; i < 2; ++i) {
        for (int t = 0; t < taps; ++t) {
          const Cplx& stored = store_.at(o, i, t);
          const Cplx h{shr(stored.re, 10), shr(stored.im, 10)};
          const Cplx p = mul(h, ext[i][2 * k + t + offset()]);
          acc.re += p.re;
          acc.im += p.im;
        }
      }
      y[o][k] = sat_rnd(acc, 8, 12);
    }
  }
}

}  // namespace pf
