#include <algorithm>
#include <cstdlib>
#include <memory>

#include "pf_context.h"
#include "svdpi.h"

namespace {

pf::Params g_params;
std::vector<std::unique_ptr<pf::Context>> g_contexts;

pf::Context& context(int ctx) {
  if (ctx >= static_cast<int>(g_contexts.size())) g_contexts.resize(ctx + 1);
  if (!g_contexts[ctx]) g_contexts[ctx].reset(new pf::Context(g_params));
  return *g_contexts[ctx];
}

}  // namespace

extern "C" void pf_model_setup(int syms, int taps, int phases) {
  g_params.syms = syms;
  g_params.taps = taps;
  g_params.phases = phases;
  g_contexts.clear();
}

// Next sequence number the context expects, or -1 before its first restart block
extern "C" int pf_model_next_seq(int ctx) {
  const pf::Context& c = context(ctx);
  return c.started() ? static_cast<int>(c.next_seq()) : -1;
}

// Returns the lock bit and fills the packed LLR fields and their count
extern "C" int pf_model_block(int ctx, int restart, int seq, int cfg0, int cfg1, int cfg2, int cfg3,
                              const svBitVecVal* tdata, svBitVecVal* llr, int* count) {
  pf::Context& c = context(ctx);
  if (restart) c.restart(seq);
  const pf::Config cfg = pf::Config::decode(cfg0, cfg1, cfg2, cfg3);
  c.process(cfg, seq, pf::Context::unpack(g_params, tdata));

  const int words = (40 * g_params.syms + 31) / 32;
  for (int w = 0; w < words; ++w) llr[w] = 0;
  for (int b = 0; b < 40 * g_params.syms; ++b)
    if (c.demap().bit(b)) llr[b / 32] |= 1u << (b % 32);
  *count = c.demap().count();
  return c.pilot().locked() ? 1 : 0;
}

// Update delay D and the commit rule on the update period, as the specification gives them
extern "C" int pf_model_delay(int groups) {
  pf::Config cfg;
  cfg.groups = groups;
  return cfg.delay();
}

extern "C" int pf_model_update_legal(int groups, int upd_log2) {
  pf::Config cfg;
  cfg.groups = groups;
  cfg.upd_log2 = upd_log2;
  return cfg.update_legal() ? 1 : 0;
}

// Internal state for reports: 0 locked, 1 swapped, 2 updates formed with adapt_en, 3 slips,
// 4 pilot position, 5 last block past CMA (LIVE bit 3), 6 largest component of the frequency
// average >> 8, 7 last block pilot-masked in the frequency statistic, 8 records applied with a
// zero delta, 9 records that changed the applied frequency at their target block, 10 records
// applied, 11 applied frequency of the last block (16 bits), 12 records in flight.
// Items 8 to 10 count over the context's life and only pf_model_setup clears them.
extern "C" int pf_model_probe(int ctx, int item) {
  const pf::Context& c = context(ctx);
  switch (item) {
    case 0: return c.pilot().locked();
    case 1: return c.pilot().swapped();
    case 2: return c.adapt().updates_formed();
    case 3: return c.pilot().slip_events();
    case 4: return c.pilot().pilot_position();
    case 5: return c.adapt().last_past_cma();
    case 6: {
      const pf::Cplx& a = c.foe().average();
      return static_cast<int>(std::max(std::llabs(a.re), std::llabs(a.im)) >> 8);
    }
    case 7: return c.foe().pilot_masked();
    case 8: return static_cast<int>(c.ffe().zero_deltas_applied());
    case 9: return static_cast<int>(c.ffe().frequency_changes());
    case 10: return static_cast<int>(c.ffe().records_applied());
    case 11: return static_cast<int>(pf::wrap16(c.ffe().frequency()));
    case 12: return c.ffe().pending();
    default: return 0;
  }
}
