// ============================================================================
// tb_util.h : random numbers, failure reporting and bit fields
// ============================================================================

#pragma once

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

namespace tb {

// ============================================================================
// Random numbers
// ============================================================================

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : gen_(seed) {}
  void     seed(uint64_t value) { gen_.seed(value); }
  uint64_t bits(unsigned width) { return width >= 64 ? gen_() : gen_() & ((1ULL << width) - 1); }
  uint64_t below(uint64_t n) { return n ? gen_() % n : 0; }
  int      range(int lo, int hi) { return lo + static_cast<int>(below(static_cast<uint64_t>(hi - lo + 1))); }
  bool     chance(unsigned percent) { return below(100) < percent; }
  double   gauss() { return normal_(gen_); }
  template <class T>
  const T& pick(const std::vector<T>& items) { return items[below(items.size())]; }

 private:
  std::mt19937_64                  gen_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

// ============================================================================
// Failure reporting
// ============================================================================

// Cycle and test name shown in every failure message
extern uint64_t    g_cycle;
extern uint64_t    g_seed;
extern std::string g_test;
extern bool        g_verbose;

// Summary printed before a failing test exits, set by the test runner
extern void (*g_on_fail)();

// While set, a failed check throws Mismatch instead of ending the test. The
// scoreboard sets it around the comparison of one record, for tests that
// go on past a record that differs from the model.
extern bool g_defer;

struct Mismatch {
  std::string text;
};

[[noreturn]] inline void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  char text[1024];
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  if (g_defer) throw Mismatch{text};
  if (g_on_fail) g_on_fail();
  std::fflush(stdout);
  std::fprintf(stderr, "FAIL %s SEED=%" PRIu64 " cycle %" PRIu64 ": %s\n", g_test.c_str(), g_seed,
               g_cycle, text);
  std::exit(1);
}

inline void note(const char* format, ...) {
  if (!g_verbose) return;
  va_list args;
  va_start(args, format);
  std::printf("[%8" PRIu64 "] ", g_cycle);
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
}

// ============================================================================
// Rule checks
// ============================================================================

// Checks that go on past a broken rule, so that one run lists every rule
// broken. finish() fails the test if any was.
class RuleChecks {
 public:
  void expect(bool condition, const char* format, ...) {
    if (condition) return;
    va_list args;
    va_start(args, format);
    char text[512];
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    if (count_++ == 0) first_ = text;
    std::printf("%s: MISMATCH at cycle %" PRIu64 ": %s\n", g_test.c_str(), g_cycle, text);
  }

  int count() const { return count_; }

  void finish(const char* rules) const {
    if (count_ != 0) fail("%d checks against %s failed, the first: %s", count_, rules, first_.c_str());
  }

 private:
  int         count_ = 0;
  std::string first_;
};

// ============================================================================
// Bit fields
// ============================================================================

inline uint32_t field(uint32_t word, int msb, int lsb) {
  return (word >> lsb) & ((msb - lsb >= 31) ? 0xFFFFFFFFu : ((1u << (msb - lsb + 1)) - 1));
}

// Field by its mask and LSB, as the register header gives them
inline uint32_t get(uint32_t word, uint32_t mask, uint32_t lsb) { return (word & mask) >> lsb; }
inline uint32_t put(uint32_t value, uint32_t mask, uint32_t lsb) { return (value << lsb) & mask; }

inline uint32_t place(uint32_t value, int msb, int lsb) {
  uint32_t mask = (msb - lsb >= 31) ? 0xFFFFFFFFu : ((1u << (msb - lsb + 1)) - 1);
  return (value & mask) << lsb;
}

}  // namespace tb

#define TB_CHECK(cond, ...)      \
  do {                           \
    if (!(cond)) tb::fail(__VA_ARGS__); \
  } while (0)
