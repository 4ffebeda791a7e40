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

 private:
  Params params_;
  std::vector<int64_t> last_sum_[2];
  int64_t unwrap_[2] = {0, 0};
};

}  // namespace pf

#endif
