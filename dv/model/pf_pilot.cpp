#include "pf_pilot.h"

namespace pf {

Pilot::Pilot(const Params& params) : params_(params) { restart(); }

void Pilot::restart() {
  count_ = 0;
  lock_events_ = loss_events_ = slip_events_ = 0;
  enter_hunt();
}

void Pilot::enter_hunt() {
  state_ = HUNT;
  hunt_count_ = 0;
  swap_ = false;
  rotation_[0] = rotation_[1] = 0;
  candidate_valid_[0] = candidate_valid_[1] = false;
  bad_frames_ = 0;
  a0_valid_ = false;
}

Cplx Pilot::rotate_back(const Cplx& z, int rotation) {
  switch (rotation & 3) {
    case 1: return {z.im, sat(-z.re, 12)};
    case 2: return {sat(-z.re, 12), sat(-z.im, 12)};
    case 3: return {sat(-z.im, 12), z.re};
    default: return z;
  }
}

void Pilot::process(const Config& cfg, const SymBlock& s, SymBlock& w, std::vector<bool>& pilot) {
  const int syms = params_.syms;
  const int period = cfg.pilot_period;
  w = s;
  pilot.assign(syms, false);
  if (period == 0) return;

  if (static_cast<int>(score_.size()) != period) {
    score_.assign(period, 0);
    pair_.assign(period, 0);
  }
  for (int k = 0; k < syms; ++k) {
    const int pos = static_cast<int>((count_ + k) % period);
    const Cplx in[2] = {s[0][k], s[1][k]};
    Cplx out[2];
    bool is_pilot = false;
    lane(cfg.format, period, pos, in, out, is_pilot);
    w[0][k] = out[0];
    w[1][k] = out[1];
    pilot[k] = is_pilot;
  }
  count_ = (count_ + syms) % period;
}

void Pilot::lane(int format, int period, int pos, const Cplx s[2], Cplx w[2], bool& is_pilot) {
  const int next = (qp_ + 1) % period;
  auto sec = [format](const Cplx& z) { return sector(format, z); };
  w[0] = s[0];
  w[1] = s[1];

  if (state_ == HUNT) {
    const int pair = sec(s[0]) * 4 + sec(s[1]);
    if (hunt_count_ < period) {
      score_[pos] = 0;
    } else if (pair == pair_[pos]) {
      score_[pos] = std::min(score_[pos] + 1, 15);
    } else {
      score_[pos] = 0;
    }
    pair_[pos] = pair;
    ++hunt_count_;
    if (score_[pos] == 8) {
      // The second pilot reaches the score first when the hunt began on it
      const int before = (pos + period - 1) % period;
      qp_ = (score_[before] >= 7) ? before : pos;
      state_ = VERIFY;
      a0_valid_ = false;
    }
    return;
  }

  if (state_ == VERIFY) {
    if (pos == qp_) {
      a0_[0] = sec(s[0]);
      a0_[1] = sec(s[1]);
      a0_valid_ = true;
    } else if (pos == next && a0_valid_) {
      const int pr_x = (sec(s[0]) - a0_[0]) & 3;
      const int pr_y = (sec(s[1]) - a0_[1]) & 3;
      if (pr_x == 0 && pr_y == 2) {
        swap_ = false;
      } else if (pr_x == 2 && pr_y == 0) {
        swap_ = true;
      } else {
        enter_hunt();
        return;
      }
      rotation_[0] = swap_ ? a0_[1] : a0_[0];
      rotation_[1] = swap_ ? a0_[0] : a0_[1];
      candidate_valid_[0] = candidate_valid_[1] = false;
      bad_frames_ = 0;
      a0_valid_ = false;
      state_ = LOCKED;
      ++lock_events_;
    }
    return;
  }

  // LOCKED
  const Cplx stream[2] = {swap_ ? s[1] : s[0], swap_ ? s[0] : s[1]};
  for (int i = 0; i < 2; ++i) w[i] = rotate_back(stream[i], rotation_[i]);
  if (pos == qp_) {
    is_pilot = true;
    a0_[0] = sec(stream[0]);
    a0_[1] = sec(stream[1]);
    a0_valid_ = true;
  } else if (pos == next) {
    is_pilot = true;
    if (!a0_valid_) return;
    const bool good = ((sec(stream[0]) - a0_[0]) & 3) == 0 && ((sec(stream[1]) - a0_[1]) & 3) == 2;
    if (!good) {
      if (++bad_frames_ == 4) {
        ++loss_events_;
        enter_hunt();
      }
      return;
    }
    bad_frames_ = 0;
    bool corrected = false;
    for (int i = 0; i < 2; ++i) {
      if (a0_[i] == rotation_[i]) {
        candidate_valid_[i] = false;
      } else if (candidate_valid_[i] && candidate_[i] == a0_[i]) {
        rotation_[i] = a0_[i];
        candidate_valid_[i] = false;
        corrected = true;
      } else {
        candidate_valid_[i] = true;
        candidate_[i] = a0_[i];
      }
    }
    if (corrected) ++slip_events_;
  }
}

}  // namespace pf
