#ifndef PF_DEMAP_H
#define PF_DEMAP_H

#include "pf_arith.h"

namespace pf {

// Decisions, max-log metrics, LLR codes and packing per format
class Demap {
 public:
  static Cplx decide(int format, int64_t level, const Cplx& r);
  static Cplx corner(int format, int64_t level);  // pilot point C
  static int bits_per_symbol(int format);
  static std::vector<int64_t> metrics(int format, int64_t level, const Cplx& s);
  static int64_t code(int64_t lam, int scale, bool width4);

  // Packs the fields of the non-pilot lanes, stream X then Y, from bit 0
  void pack(const Config& cfg, const SymBlock& w, const std::vector<bool>& pilot);

  const std::vector<int64_t>& fields() const { return fields_; }
  int count() const { return static_cast<int>(fields_.size()); }
  // Bit b of the 40P-bit TDATA
  int bit(int b) const;

 private:
  std::vector<int64_t> fields_;
};

}  // namespace pf

#endif
