// ============================================================================
// tb_common.h : helpers of the common-cell benches
// ============================================================================

#pragma once

#include <verilated.h>

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

namespace tb {

inline uint64_t plusarg_u64(VerilatedContext& ctx, const char* name, uint64_t dflt) {
  std::string key = std::string("+") + name + "=";
  const char* m = ctx.commandArgsPlusMatch(key.c_str() + 1);
  if (!m || std::strncmp(m, key.c_str(), key.size()) != 0) return dflt;
  return std::strtoull(m + key.size(), nullptr, 0);
}

inline uint64_t mask(unsigned width) { return width >= 64 ? ~0ULL : ((1ULL << width) - 1); }

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t bits(unsigned width) { return gen_() & mask(width); }
  bool chance(unsigned pct) { return (gen_() % 100) < pct; }
  uint64_t below(uint64_t n) { return n ? gen_() % n : 0; }

 private:
  std::mt19937_64 gen_;
};

// Failure report
[[noreturn]] inline void fail(uint64_t seed, uint64_t cycle, const char* what) {
  std::fflush(stdout);
  std::fprintf(stderr, "FAIL at cycle %" PRIu64 " (SEED=%" PRIu64 "): %s\n", cycle, seed, what);
  std::exit(1);
}

}  // namespace tb

#define TB_CHECK(cond, ...)                                 \
  do {                                                      \
    if (!(cond)) {                                          \
      char tb_msg_[512];                                    \
      std::snprintf(tb_msg_, sizeof tb_msg_, __VA_ARGS__);  \
      tb::fail(seed, cycle, tb_msg_);                       \
    }                                                       \
  } while (0)
