#ifndef PF_FOE_H
#define PF_FOE_H

#include "pf_arith.h"

namespace pf {

// Second- or fourth-power frequency estimate and CORDIC beside the loop, phase ramp in it
class Foe {
 public:
  explicit Foe(const Params& params);

  void restart();
  // Statistic, average, mean and f_n of block n. The frame state is the block's frame copy, the
  // one carried by the last record applied at or before the block.
  void estimate(const Config& cfg, int64_t n, const FrameState& frame, const SymBlock& y);
  // Returns the derotated symbols z of a block and fills the lane phases phi[k], with the ramp
  // g = applied when foe_en is set, else 0
  SymBlock derotate(const Config& cfg, int64_t applied, const SymBlock& y,
                    std::vector<int64_t>& phi);

  static int64_t cordic(int64_t x, int64_t y);  // signed 16-bit angle
  // Statistic term of one lane with the format's shifts: w of the sum of both polarizations'
  // v for DP-BPSK, else the sum of each polarization's q, DP-8-QAM counting inner pairs only
  // and DP-16-QAM pairs of inner and outer ring points only.
  static Cplx term(int format, int level, const Cplx y[2], const Cplx prev[2]);
  // The same with the second polarization silent
  static Cplx term(int format, int level, const Cplx& y, const Cplx& prev);
  // DP-16-QAM ring class of one symbol: 0 inner, 1 middle, 2 outer
  static int ring(int level, const Cplx& y);
  // rnd(a, alpha), the shift of the average
  static int64_t mean_of(int64_t a, int alpha);
  // Shift of the DP-16-QAM mean after count blocks: foe_alpha, or less while 2^foe_alpha
  // blocks have not yet been averaged
  static int mean_shift(int alpha, int64_t count);
  static int64_t frequency_of(int format, int64_t angle);
  // A lane whose pair holds a pilot, at frame position first + lane, with the pilot at position
  static bool pilot_pair(int period, int64_t first, int lane, int position);

  const Cplx& average() const { return average_; }
  const Cplx& mean() const { return mean_; }
  int64_t count() const { return count_; }
  int64_t frequency() const { return frequency_; }  // f_n of the last block estimated
  int64_t phase() const { return phase_; }          // Phi for the next block
  bool pilot_masked() const { return pilot_masked_; }  // last block

 private:
  Params params_;
  Cplx average_;
  Cplx mean_;
  int64_t phase_ = 0;
  int64_t count_ = 0;  // blocks averaged, up to 2^15
  int64_t frequency_ = 0;
  bool pilot_masked_ = false;
  Cplx last_[2];
};

}  // namespace pf

#endif
