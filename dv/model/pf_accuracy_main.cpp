// The testbench and self-test builds compile every .cpp file of this folder,
// so the driver is empty unless PF_ACCURACY_MAIN is defined.
#ifdef PF_ACCURACY_MAIN

#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>
#include <vector>

#include "pf_context.h"

using namespace pf;

namespace {

const int CODES = 8;  // fields per lane of the widest format, two streams of four bits

void usage() {
  std::fprintf(stderr,
               "usage: pf_accuracy --vectors FILE --out FILE --cfg CFG0 CFG1 CFG2 CFG3 "
               "[--syms P] [--taps N] [--phases N]\n");
  std::exit(2);
}

bool parse_line(const std::string& line, int words, std::vector<uint32_t>& out) {
  std::string hex;
  for (char c : line)
    if (!std::isspace(static_cast<unsigned char>(c))) hex += c;
  if (static_cast<int>(hex.size()) != 8 * words) return false;
  out.assign(words, 0);
  for (int w = 0; w < words; ++w) {
    const std::string digits = hex.substr(hex.size() - 8 * (w + 1), 8);
    char* end = nullptr;
    out[w] = static_cast<uint32_t>(std::strtoul(digits.c_str(), &end, 16));
    if (*end != '\0') return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Params params;
  std::string vectors, out_path;
  uint32_t cfg_words[4] = {0, 0, 0, 0};
  bool have_cfg = false;

  // ARGUMENTS
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    auto value = [&]() -> const char* {
      if (a + 1 >= argc) usage();
      return argv[++a];
    };
    if (arg == "--vectors") {
      vectors = value();
    } else if (arg == "--out") {
      out_path = value();
    } else if (arg == "--syms") {
      params.syms = std::atoi(value());
    } else if (arg == "--taps") {
      params.taps = std::atoi(value());
    } else if (arg == "--phases") {
      params.phases = std::atoi(value());
    } else if (arg == "--cfg") {
      for (int i = 0; i < 4; ++i) cfg_words[i] = static_cast<uint32_t>(std::strtoul(value(), nullptr, 0));
      have_cfg = true;
    } else {
      usage();
    }
  }
  if (vectors.empty() || out_path.empty() || !have_cfg) usage();

  const Config cfg = Config::decode(cfg_words[0], cfg_words[1], cfg_words[2], cfg_words[3]);
  if (cfg.groups < 1) {
    std::fprintf(stderr, "FAIL: the configuration holds no groups\n");
    return 1;
  }
  if (!cfg.update_legal()) {
    std::fprintf(stderr, "FAIL: %d records of period %d blocks do not cover D = %d blocks\n", kPending,
                 1 << cfg.upd_log2, cfg.delay());
    return 1;
  }
  std::ifstream in(vectors);
  if (!in) {
    std::fprintf(stderr, "FAIL: cannot read %s\n", vectors.c_str());
    return 1;
  }
  std::FILE* out = std::fopen(out_path.c_str(), "wb");
  if (!out) {
    std::fprintf(stderr, "FAIL: cannot write %s\n", out_path.c_str());
    return 1;
  }

  // BLOCKS
  // Every lane is written as block, lane, pilot, locked, the two demapper
  // input symbols and CODES LLR codes (zero past the format's fields).
  Context context(params);
  const int words = 2 * params.syms;  // 64P bits of TDATA
  const int fields = 2 * Demap::bits_per_symbol(cfg.format);
  std::vector<uint32_t> tdata;
  std::string line;
  int64_t blocks = 0;
  while (std::getline(in, line)) {
    if (line.find_first_not_of(" \t\r") == std::string::npos) continue;
    if (!parse_line(line, words, tdata)) {
      std::fprintf(stderr, "FAIL: %s line %lld is not %d hexadecimal digits\n", vectors.c_str(),
                   static_cast<long long>(blocks + 1), 8 * words);
      std::fclose(out);
      return 1;
    }
    if (blocks == 0) context.restart(0);
    context.process(cfg, wrap16(blocks), Context::unpack(params, tdata.data()));

    SymBlock symbols;
    std::vector<bool> pilot;
    context.demapper_input(symbols, pilot);
    const std::vector<int64_t>& codes = context.demap().fields();
    const bool locked = context.pilot().locked();
    size_t next = 0;
    std::vector<int32_t> row(8 + CODES);
    for (int k = 0; k < params.syms; ++k) {
      row.assign(row.size(), 0);
      row[0] = static_cast<int32_t>(blocks);
      row[1] = k;
      row[2] = pilot[k];
      row[3] = locked;
      row[4] = static_cast<int32_t>(symbols[0][k].re);
      row[5] = static_cast<int32_t>(symbols[0][k].im);
      row[6] = static_cast<int32_t>(symbols[1][k].re);
      row[7] = static_cast<int32_t>(symbols[1][k].im);
      if (!pilot[k]) {
        for (int f = 0; f < fields; ++f) row[8 + f] = static_cast<int32_t>(codes.at(next++));
      }
      std::fwrite(row.data(), sizeof(int32_t), row.size(), out);
    }
    if (next != codes.size()) {
      std::fprintf(stderr, "FAIL: block %lld has %zu LLR fields for %zu non-pilot fields\n",
                   static_cast<long long>(blocks), codes.size(), next);
      std::fclose(out);
      return 1;
    }
    ++blocks;
  }
  std::fclose(out);
  if (blocks == 0) {
    std::fprintf(stderr, "FAIL: %s holds no blocks\n", vectors.c_str());
    return 1;
  }

  // SUMMARY
  std::printf("blocks %lld lock %d loss %d slip %d locked %d swapped %d\n", static_cast<long long>(blocks),
              context.pilot().lock_events(), context.pilot().loss_events(), context.pilot().slip_events(),
              context.pilot().locked() ? 1 : 0, context.pilot().swapped() ? 1 : 0);
  return 0;
}

#endif
