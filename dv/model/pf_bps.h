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

  // Outer-pair flags of a window's decisions at one test phase
  static const int PAIR_A = 1;  // (3L, L) or (-3L, -L)
  static const int PAIR_B = 2;  // (3L, -L) or (-3L, L)
  static int pairs_of(int format, int64_t level, const Cplx& d);

  // Image of an outer pair: test phases from a test phase to the two nearest its twin,
  // and the least step towards the image at which the twin is nearer u
  static int twin_near(int phases) { return 13 * phases / 64; }
  static int twin_step(int phases) { return 13 * phases / 128 + 1; }
  // Most inner decisions of a window for which the rule still applies
  static const int TWIN_INNER = 6;

  // Best test phase of a window, whether its partner half a search range away comes
  // close, and for DP-8-QAM the outer pairs decided there and which twin test phase is lower
  struct Estimate {
    int best = 0;
    bool ambiguous = false;
    bool one_pair = false;
    bool pair_b = false;
    bool twin_far = false;
  };
  static Estimate estimate(const std::vector<int64_t>& window, const std::vector<int>& pairs,
                           const std::vector<int>& inner);
  static int64_t unwrap(int format, int phases, int64_t u, const Estimate& estimate);

 private:
  Params params_;
  std::vector<int64_t> last_sum_[2];
  std::vector<int> last_pairs_[2];
  std::vector<int> last_inner_[2];
  int64_t unwrap_[2] = {0, 0};
};

}  // namespace pf

#endif
