#ifndef PF_FFE_H
#define PF_FFE_H

#include <deque>

#include "pf_arith.h"

namespace pf {

// Stored taps H[output][input][tap], 22-bit complex
struct TapSet {
  std::vector<Cplx> h;
  int taps = 0;
  explicit TapSet(int taps_ = 0) : h(4 * taps_), taps(taps_) {}
  Cplx& at(int o, int i, int t) { return h[(o * 2 + i) * taps + t]; }
  const Cplx& at(int o, int i, int t) const { return h[(o * 2 + i) * taps + t]; }
};

class Ffe {
 public:
  explicit Ffe(const Params& params);

  void restart();
  void schedule(int64_t target, const TapSet& delta, const FrameState& frame);
  void apply_due(int64_t n);
  void filter(const Block& in, Block& ext, SymBlock& y);

  const TapSet& taps() const { return store_; }
  // Carried by the last update applied in this generation
  const FrameState& frame() const { return frame_; }
  int center() const { return (params_.taps - 1) / 2; }
  int offset() const { return center() % 2; }

 private:
  struct Pending {
    int64_t target;
    TapSet delta;
    FrameState frame;
  };

  Params params_;
  TapSet store_;
  Block tail_;
  std::deque<Pending> pending_;
  FrameState frame_;
};

}  // namespace pf

#endif
