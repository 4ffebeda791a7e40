#ifndef PF_ADAPT_H
#define PF_ADAPT_H

#include "pf_ffe.h"

namespace pf {

// CMA, radius-directed and decision-directed errors, gradient accumulation, update formation
class Adapt {
 public:
  static const int ADAPT_SYMS = 4;     // S
  static const int DD_ERR_BITS = 12;
  static const int CMA_ERR_BITS = 16;  // CMA and radius-directed
  static const int DELTA_BITS = 22;
  static const int MAX_UPDATES = 4095;

  enum Mode { CMA, RADIUS, DECISION };

  explicit Adapt(const Params& params);

  void restart();
  // Mode that a period starting with a block of cfg would take
  Mode next_mode(const Config& cfg) const;
  Mode mode() const { return mode_; }  // of the period of the last block
  int updates_formed() const { return static_cast<int>(updates_); }  // with adapt_en, the CMA count
  bool last_past_cma() const { return mode_ != CMA; }

  // Accumulates block n and returns true with the update when n ends a period, a zero update
  // when adapt_en is clear
  bool process(const Config& cfg, int64_t n, const Block& ext, const SymBlock& y, const SymBlock& s,
               const SymBlock& d, const std::vector<std::vector<int64_t>>& theta, TapSet& delta);

  static Cplx cma_error(const Cplx& y, int64_t radius);
  static int ring(int format, int64_t level, int64_t m);  // in units of L^2
  static Cplx radius_error(int format, int64_t level, const Cplx& y);
  static Cplx dd_error(const Cplx& s, const Cplx& d, int64_t theta);
  // One update component from its gradient, a step of 2^-mu or 1.5*2^-mu
  static int64_t step(int64_t gradient, int mu, bool half);

 private:
  void form(bool orthogonal, int mu, bool half, TapSet& delta) const;

  Params params_;
  TapSet gradient_;
  int64_t updates_ = 0;  // saturates at MAX_UPDATES
  Mode mode_ = CMA;
};

}  // namespace pf

#endif
