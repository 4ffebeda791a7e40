#ifndef PF_CONTEXT_H
#define PF_CONTEXT_H

#include "pf_adapt.h"
#include "pf_bps.h"
#include "pf_demap.h"
#include "pf_ffe.h"
#include "pf_foe.h"
#include "pf_pilot.h"

namespace pf {

// One context's processing chain, block by block in sequence-number order
class Context {
 public:
  explicit Context(const Params& params);

  void restart(int64_t seq);
  // Blocks must come in sequence-number order, skipped ones included
  void process(const Config& cfg, int64_t seq, const Block& in);

  static Block unpack(const Params& params, const uint32_t* words);

  const Demap& demap() const { return demap_; }
  const Pilot& pilot() const { return pilot_; }
  const Foe& foe() const { return foe_; }
  const Bps& bps() const { return bps_; }
  const Adapt& adapt() const { return adapt_; }
  const Ffe& ffe() const { return ffe_; }
  const SymBlock& ffe_out() const { return y_; }
  const SymBlock& foe_out() const { return z_; }
  const std::vector<int64_t>& lane_phases() const { return phi_; }  // phi[k] of the last block
  const SymBlock& bps_out() const { return s_; }
  // Record left by the last block, valid when it ended a period
  bool record_formed() const { return record_formed_; }
  const Record& record() const { return record_; }
  const SymBlock& streams() const { return w_; }
  // Last block as demapped: symbols[stream][lane] after slip correction, pilot[lane] if removed
  void demapper_input(SymBlock& symbols, std::vector<bool>& pilot) const;
  bool started() const { return started_; }
  int64_t next_seq() const { return next_seq_; }

 private:
  Params params_;
  Ffe ffe_;
  Adapt adapt_;
  Foe foe_;
  Bps bps_;
  Pilot pilot_;
  Demap demap_;

  bool started_ = false;
  int64_t blocks_ = 0;
  int64_t next_seq_ = 0;
  SymBlock y_, z_, s_, w_;
  std::vector<int64_t> phi_;
  std::vector<bool> pilot_lanes_;
  bool record_formed_ = false;
  Record record_;
};

}  // namespace pf

#endif
