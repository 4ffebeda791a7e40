#ifndef PF_ADAPT_H
#define PF_ADAPT_H

#include "pf_ffe.h"

namespace pf {

// CMA and decision-directed errors, gradient accumulation, update formation
class Adapt {
 public:
  static const int ADAPT_SYMS = 4;  // S

  explicit Adapt(const Params& params);

  void restart();
  bool dd_mode(const Config& cfg) const { return periods_ >= cfg.cma_periods; }
  int periods_ended() const { return static_cast<int>(periods_); }

  // Accumulates block n and returns true with the update when n ends a period
  bool process(const Config& cfg, int64_t n, const Block& ext, const SymBlock& y, const SymBlock& s,
               const SymBlock& d, const std::vector<std::vector<int64_t>>& theta, TapSet& delta);

  static Cplx cma_error(const Cplx& y, int64_t radius);
  static Cplx dd_error(const Cplx& s, const Cplx& d, int64_t theta);

 private:
  void form(bool dd, int mu, TapSet& delta) const;

  Params params_;
  TapSet gradient_;
  int64_t periods_ = 0;
};

}  // namespace pf

#endif
