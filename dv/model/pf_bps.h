#ifndef PF_BPS_H
#define PF_BPS_H

#include "pf_arith.h"

namespace pf {

// Blind phase search with unwrap, one search per polarization
class Bps {
 public:
  explicit Bps(const Params& params);

  void restart();
  // Fills s, the decisions d and the total phase theta of every symbol
  void process(const Config& cfg, const SymBlock& z, const std::vector<int64_t>& phi, SymBlock& s,
               SymBlock& d, std::vector<std::vector<int64_t>>& theta);

  int64_t unwrapped(int pol) const { return unwrap_[pol]; }
  static int step(int format, int phases);  // st, table units between test phases

  // Best test phase of a window, and whether its partner half a search range away comes close
  struct Estimate {
    int best = 0;
    bool ambiguous = false;
  };
  static Estimate estimate(const std::vector<int64_t>& window);
  static int64_t unwrap(int format, int phases, int64_t u, const Estimate& estimate);

 private:
  Params params_;
  std::vector<int64_t> last_sum_[2];
  int64_t unwrap_[2] = {0, 0};
};

}  // namespace pf

#endif
