#include "pf_context.h"

namespace pf {

Context::Context(const Params& params)
    : params_(params), ffe_(params), adapt_(params), foe_(params), bps_(params), pilot_(params) {}

void Context::restart(int64_t seq) {
  ffe_.restart();
  adapt_.restart();
  foe_.restart();
  bps_.restart();
  pilot_.restart();
  started_ = true;
  record_formed_ = false;
  blocks_ = 0;
  next_seq_ = wrap16(seq);
}

Block Context::unpack(const Params& params, const uint32_t* words) {
  const int samples = 2 * params.syms;
  Block in(2, std::vector<Cplx>(samples));
  for (int p = 0; p < 2; ++p) {
    for (int s = 0; s < samples; ++s) {
      const uint32_t bit = 16 * (p * samples + s);
      const uint32_t half = (words[bit / 32] >> (bit % 32)) & 0xFFFF;
      in[p][s].re = static_cast<int8_t>(half & 0xFF);
      in[p][s].im = static_cast<int8_t>(half >> 8);
    }
  }
  return in;
}

void Context::process(const Config& cfg, int64_t seq, const Block& in) {
  // The block index runs on past 2^16 so that record targets never wrap.
  const int64_t n = blocks_++;
  next_seq_ = wrap16(seq + 1);

  // FFE WITH DUE RECORDS
  Block ext;
  ffe_.apply_due(n);
  ffe_.filter(in, ext, y_);

  // CARRIER RECOVERY
  // The estimate of this block only reaches the ramp through its record, D blocks later.
  foe_.estimate(cfg, n, ffe_.frame(), y_);
  z_ = foe_.derotate(cfg, ffe_.frequency(), y_, phi_);
  SymBlock d;
  std::vector<std::vector<int64_t>> theta;
  bps_.process(cfg, z_, phi_, s_, d, theta);

  // ADAPTATION
  record_.delta = TapSet(params_.taps);
  record_formed_ = adapt_.process(cfg, n, ext, y_, s_, d, theta, record_.delta);

  // FRAME LOCK AND DEMAPPING
  pilot_.process(cfg, s_, w_, pilot_lanes_);
  demap_.pack(cfg, w_, pilot_lanes_);

  // RECORD
  if (!record_formed_) return;
  record_.freq = foe_.frequency();
  record_.frame = {pilot_.locked(), pilot_.pilot_position()};
  ffe_.schedule(n + cfg.delay(), record_);
}

void Context::demapper_input(SymBlock& symbols, std::vector<bool>& pilot) const {
  symbols = w_;
  pilot = pilot_lanes_;
}

}  // namespace pf
