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
  bool zero() const {
    for (const Cplx& c : h)
      if (c.re != 0 || c.im != 0) return false;
    return true;
  }
};

// What a period-end block n leaves for block n + D
struct Record {
  TapSet delta;      // zero with adapt_en clear
  int64_t freq = 0;  // f_n, not gated by foe_en
  FrameState frame;  // pilot state after the block's last lane
};

class Ffe {
 public:
  explicit Ffe(const Params& params);

  // Centre-spike taps, F = 0, frame copy not locked, records of the old generation dropped
  void restart();
  void schedule(int64_t target, const Record& record);
  void apply_due(int64_t n);
  void filter(const Block& in, Block& ext, SymBlock& y);

  const TapSet& taps() const { return store_; }
  // Carried by the last record applied in this generation
  const FrameState& frame() const { return frame_; }
  int64_t frequency() const { return frequency_; }  // applied frequency F
  int pending() const { return static_cast<int>(pending_.size()); }
  int center() const { return (params_.taps - 1) / 2; }
  int offset() const { return center() % 2; }

  // Events over the model's life, restarts included
  int64_t records_applied() const { return records_applied_; }
  int64_t zero_deltas_applied() const { return zero_deltas_applied_; }
  int64_t frequency_changes() const { return frequency_changes_; }

 private:
  struct Pending {
    int64_t target;
    Record record;
  };

  Params params_;
  TapSet store_;
  Block tail_;
  std::deque<Pending> pending_;
  FrameState frame_;
  int64_t frequency_ = 0;

  int64_t records_applied_ = 0;
  int64_t zero_deltas_applied_ = 0;
  int64_t frequency_changes_ = 0;
};

}  // namespace pf

#endif
