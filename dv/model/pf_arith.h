#ifndef PF_ARITH_H
#define PF_ARITH_H

#include <algorithm>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace pf {

// ROUNDING AND SATURATION
inline int64_t shr(int64_t x, int n) {
  // floor(x / 2^n), also for negative x
  return n <= 0 ? x : (x >> n);
}

inline int64_t rnd(int64_t x, int n) {
  return n <= 0 ? x : ((x + (int64_t(1) << (n - 1))) >> n);
}

inline int64_t sat(int64_t x, int w) {
  const int64_t hi = (int64_t(1) << (w - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

inline int64_t wrap16(int64_t x) { return x & 0xFFFF; }

inline int64_t mod(int64_t x, int64_t m) {
  const int64_t r = x % m;
  return r < 0 ? r + m : r;
}

// COMPLEX VALUES
struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

inline bool operator==(const Cplx& a, const Cplx& b) { return a.re == b.re && a.im == b.im; }

inline Cplx mul(const Cplx& a, const Cplx& b) {
  return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

inline Cplx mul_conj(const Cplx& a, const Cplx& b) {  // a * conj(b)
  return {a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
}

inline Cplx sat_rnd(const Cplx& a, int n, int w) {
  return {sat(rnd(a.re, n), w), sat(rnd(a.im, n), w)};
}

// PHASOR TABLE
class Trig {
 public:
  static const Trig& table();
  int64_t cos_t(int64_t m) const { return cos_[m & 1023]; }
  int64_t sin_t(int64_t m) const { return sin_[m & 1023]; }

 private:
  Trig();
  int64_t cos_[1024];
  int64_t sin_[1024];
};

inline int64_t idx(int64_t phi) { return (phi & 0xFFFF) >> 6; }

inline Cplx derot(const Cplx& z, int64_t m) {
  const Trig& t = Trig::table();
  const int64_t c = t.cos_t(m), s = t.sin_t(m);
  return {sat(rnd(z.re * c + z.im * s, 10), 12), sat(rnd(z.im * c - z.re * s, 10), 12)};
}

inline Cplx rot(const Cplx& z, int64_t m, int w) {
  const Trig& t = Trig::table();
  const int64_t c = t.cos_t(m), s = t.sin_t(m);
  return {sat(rnd(z.re * c - z.im * s, 10), w), sat(rnd(z.im * c + z.re * s, 10), w)};
}

inline int quad(const Cplx& z) {
  if (z.re >= 0) return z.im >= 0 ? 0 : 3;
  return z.im >= 0 ? 1 : 2;
}

// BUILD AND CONFIGURATION
struct Params {
  int syms = 32;  // P
  int taps = 11;
  int phases = 16;
};

enum Format { FMT_BPSK = 0, FMT_QPSK = 1, FMT_8QAM = 2, FMT_16QAM = 3 };

// DP-BPSK and DP-8-QAM are only symmetric under a half turn
inline bool half_turn(int format) { return format == FMT_BPSK || format == FMT_8QAM; }

// Pilot sector, 0 to 3 for the quarter-turn formats and 0 or 2 for the others
inline int sector(int format, const Cplx& z) {
  if (half_turn(format)) return z.re >= 0 ? 0 : 2;
  return quad(z);
}

// UPDATE LOOP
constexpr int kUpdatePeriods = 6;  // M in D = M*groups
constexpr int kPending = 8;        // records waiting per context

struct Config {
  int format = FMT_QPSK;
  int groups = 0;
  int pilot_period = 0;
  int llr_width4 = 0;
  int llr_scale = 16;
  int upd_log2 = 4;
  int mu_cma = 18;
  int mu_cma_half = 0;  // step 1.5 * 2^-mu_cma
  int mu_dd = 18;
  int mu_dd_half = 0;
  int adapt_en = 1;
  int cma_periods = 64;
  int rde = 0;  // radius-directed after CMA
  int cma_radius = 128;
  int sym_level = 128;
  int foe_alpha = 4;
  int foe_en = 1;

  static Config decode(uint32_t cfg0, uint32_t cfg1, uint32_t cfg2, uint32_t cfg3);
  int delay() const { return kUpdatePeriods * groups; }
  bool update_legal() const { return (kPending << upd_log2) >= delay(); }
};

// Pilot state that a record carries to the frequency estimate
struct FrameState {
  bool locked = false;
  int position = 0;  // qp
};

using Block = std::vector<std::vector<Cplx>>;     // [pol][sample], 2P samples
using SymBlock = std::vector<std::vector<Cplx>>;  // [pol][symbol], P symbols

}  // namespace pf

#endif
