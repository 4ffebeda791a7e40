#ifndef PF_ADAPT_H
#define PF_ADAPT_H

#include "pf_ffe.h"

namespace pf {

// CMA, radius-directed and decision-directed errors, gradient accumulation, update formation
class Adapt {
 public:
  static const int ADAPT_SYMS = 4;  // S

  enum Mode { CMA, RADIUS, DECISION };

  explicit Adapt(const Params& params);

  void restart();
  Mode mode(const Config& cfg) const;
  bool dd_mode(const Config& cfg) const { return mode(cfg) != CMA; }
  int periods_ended() const { return static_cast<int>(periods_); }
  bool last_past_cma() const { return last_past_cma_; }

  // Accumulates block n and returns true with the update when n ends a period
  bool process(const Config& cfg, int64_t n, const Block& ext, const SymBlock& y, const SymBlock& s,
               const SymBlock& d, const std::vector<std::vector<int64_t>>& theta, TapSet& delta);

  static Cplx cma_error(const Cplx& y, int64_t radius);
  static int ring(int format, int64_t level, int64_t m);  // in units of L^2
  static Cplx radius_error(int format, int64_t level, const Cplx& y);
  static Cplx dd_error(const Cplx& s, const Cplx& d, int64_t theta);

 private:
  void form(bool orthogonal, int mu, TapSet& delta) const;

  Params params_;
  TapSet gradient_;
  int64_t periods_ = 0;
  bool last_past_cma_ = false;
};

}  // namespace pf

#endif
