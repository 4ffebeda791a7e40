#include "pf_demap.h"

#include <cstdlib>

namespace pf {

namespace {

int64_t decide_two(int64_t x, int64_t level) { return x >= 0 ? level : -level; }

int64_t decide_four(int64_t x, int64_t level) {
  const int64_t mag = std::llabs(x) > 2 * level ? 3 * level : level;
  return x >= 0 ? mag : -mag;
}

int64_t g0(int64_t x, int64_t level) {
  if (x > 2 * level) return 2 * (x - level);
  if (x < -2 * level) return 2 * (x + level);
  return x;
}

int64_t g1(int64_t x, int64_t level) { return 2 * level - std::llabs(x); }

}  // namespace

Cplx Demap::decide(int format, int64_t level, const Cplx& r) {
  switch (format) {
    case FMT_BPSK: return {decide_two(r.re, level), 0};
    case FMT_QPSK: return {decide_two(r.re, level), decide_two(r.im, level)};
    case FMT_8QAM: return {decide_four(r.re, level), decide_two(r.im, level)};
    default: return {decide_four(r.re, level), decide_four(r.im, level)};
  }
}

Cplx Demap::corner(int format, int64_t level) {
  switch (format) {
    case FMT_BPSK: return {level, 0};
    case FMT_QPSK: return {level, level};
    case FMT_8QAM: return {3 * level, level};
    default: return {3 * level, 3 * level};
  }
}

int Demap::bits_per_symbol(int format) { return format + 1; }

std::vector<int64_t> Demap::metrics(int format, int64_t level, const Cplx& s) {
  switch (format) {
    case FMT_BPSK: return {s.re};
    case FMT_QPSK: return {s.re, s.im};
    case FMT_8QAM: return {g0(s.re, level), g1(s.re, level), s.im};
    default: return {g0(s.re, level), g1(s.re, level), g0(s.im, level), g1(s.im, level)};
  }
}

int64_t Demap::code(int64_t lam, int scale, bool width4) {
  const int64_t q = shr(lam * scale, 8);
  return width4 ? sat(q, 4) : sat(q, 5);
}

void Demap::pack(const Config& cfg, const SymBlock& w, const std::vector<bool>& pilot) {
  fields_.clear();
  for (size_t k = 0; k < w[0].size(); ++k) {
    if (pilot[k]) continue;
    for (int stream = 0; stream < 2; ++stream) {
      for (int64_t lam : metrics(cfg.format, cfg.sym_level, w[stream][k]))
        fields_.push_back(code(lam, cfg.llr_scale, cfg.llr_width4));
    }
  }
}

int Demap::bit(int b) const {
  const size_t field = b / 5;
  if (field >= fields_.size()) return 0;
  return static_cast<int>((fields_[field] >> (b % 5)) & 1);
}

}  // namespace pf
