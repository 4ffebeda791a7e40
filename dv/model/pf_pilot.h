#ifndef PF_PILOT_H
#define PF_PILOT_H

#include "pf_arith.h"

namespace pf {

// Frame hunt, verify, lock, slip and swap correction, pilot removal
class Pilot {
 public:
  enum State { HUNT, VERIFY, LOCKED };

  explicit Pilot(const Params& params);

  void restart();
  void process(const Config& cfg, const SymBlock& s, SymBlock& w, std::vector<bool>& pilot);

  State state() const { return state_; }
  bool locked() const { return state_ == LOCKED; }
  bool swapped() const { return swap_; }
  int pilot_position() const { return qp_; }
  int rotation(int stream) const { return rotation_[stream]; }
  int lock_events() const { return lock_events_; }
  int loss_events() const { return loss_events_; }
  int slip_events() const { return slip_events_; }

 private:
  void enter_hunt();
  void lane(int format, int period, int pos, const Cplx s[2], Cplx w[2], bool& is_pilot);
  static Cplx rotate_back(const Cplx& z, int rotation);

  Params params_;
  State state_ = HUNT;
  int64_t count_ = 0;

  // HUNT
  int64_t hunt_count_ = 0;
  std::vector<int> score_;
  std::vector<int> pair_;

  // VERIFY AND LOCKED
  int qp_ = 0;
  bool a0_valid_ = false;
  int a0_[2] = {0, 0};
  bool swap_ = false;
  int rotation_[2] = {0, 0};
  bool candidate_valid_[2] = {false, false};
  int candidate_[2] = {0, 0};
  int bad_frames_ = 0;

  int lock_events_ = 0;
  int loss_events_ = 0;
  int slip_events_ = 0;
};

}  // namespace pf

#endif
