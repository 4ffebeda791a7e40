#include "pf_arith.h"

#include <cmath>

namespace pf {

Trig::Trig() {
  const double pi = std::acos(-1.0);
  for (int m = 0; m < 1024; ++m) {
    // std::round rounds half away from zero
    cos_[m] = static_cast<int64_t>(std::round(1024.0 * std::cos(2.0 * pi * m / 1024.0)));
    sin_[m] = static_cast<int64_t>(std::round(1024.0 * std::sin(2.0 * pi * m / 1024.0)));
  }
}

const Trig& Trig::table() {
  static const Trig trig;
  return trig;
}

Config Config::decode(uint32_t cfg0, uint32_t cfg1, uint32_t cfg2, uint32_t cfg3) {
  Config c;
  c.format = cfg0 & 0x3;
  c.groups = (cfg0 >> 4) & 0xF;
  c.pilot_period = (cfg0 >> 8) & 0x1FF;
  c.llr_width4 = (cfg0 >> 20) & 0x1;
  c.llr_scale = (cfg0 >> 24) & 0xFF;
  c.upd_log2 = cfg1 & 0x7;
  c.mu_cma_half = (cfg1 >> 3) & 0x1;
  c.mu_cma = (cfg1 >> 4) & 0x1F;
  c.mu_dd_half = (cfg1 >> 9) & 0x1;
  c.mu_dd = (cfg1 >> 10) & 0x1F;
  c.adapt_en = (cfg1 >> 15) & 0x1;
  c.cma_periods = (cfg1 >> 16) & 0xFFF;
  c.rde = (cfg1 >> 28) & 0x1;
  c.cma_radius = cfg2 & 0xFFFF;
  c.sym_level = (cfg2 >> 16) & 0x7FF;
  c.foe_alpha = cfg3 & 0xF;
  c.foe_en = (cfg3 >> 4) & 0x1;
  return c;
}

}  // namespace pf
