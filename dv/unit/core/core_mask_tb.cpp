// ============================================================================
// core_mask_tb.cpp : node classes and fit of cfy_mask against the rules
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcore_mask_top.h"
#include "cfy_fit.h"
#include "verilated.h"

namespace {

#ifdef CFY_REDUCED
constexpr int kLanes = 64;
constexpr int kNmax = 256;
constexpr int kNlog2Max = 8;
constexpr int kLlog2Max = 2;
#else
constexpr int kLanes = 128;
constexpr int kNmax = 1024;
constexpr int kNlog2Max = 10;
constexpr int kLlog2Max = 3;
#endif
constexpr int kBeats = kNmax / 128;

enum Class { kMixed = 0, kRate0 = 1, kRate1 = 2, kRep = 3, kSpc = 4 };

const char* class_name(int c) {
  static const char* names[] = {"mixed", "rate-0", "rate-1", "REP", "SPC"};
  return names[c];
}

// Class of u_first .. u_first+size-1 by the frozen bits alone
int classify(const std::vector<int>& frozen, int first, int size) {
  int count = 0;
  for (int i = 0; i < size; i++) count += frozen[first + i];
  if (count == size) return kRate0;
  if (count == 0) return kRate1;
  if (count == size - 1 && !frozen[first + size - 1]) return kRep;
  if (size >= 4 && count == 1 && frozen[first]) return kSpc;
  return kMixed;
}

struct Config {
  int n, l, m, fast;
};

// Whether an enabled node of this class and size is decoded fast
bool fits(int cls, int first, int size, const Config& cfg) {
  return cfy::fast_node_taken(static_cast<cfy::NodeClass>(cls), first, size, 1 << cfg.n, 1 << cfg.l,
                              1 << cfg.m, kLanes, static_cast<uint8_t>(cfg.fast));
}

template <typename W>
void set_bits(W& word, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

// Frozen set built node by node, so that every class appears at every size
void build(std::vector<int>& frozen, int first, int size, std::mt19937_64& rng) {
  int pick = rng() % 8;
  if (size == 1 || pick == 0) {
    for (int i = 0; i < size; i++) frozen[first + i] = rng() % 2;
  } else if (pick == 1) {
    for (int i = 0; i < size; i++) frozen[first + i] = 1;
  } else if (pick == 2) {
    for (int i = 0; i < size; i++) frozen[first + i] = 0;
  } else if (pick == 3) {
    for (int i = 0; i < size; i++) frozen[first + i] = i != size - 1;
  } else if (pick == 4) {
    for (int i = 0; i < size; i++) frozen[first + i] = i == 0;
  } else {
    build(frozen, first, size / 2, rng);
    build(frozen, first + size / 2, size / 2, rng);
  }
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(new Vcore_mask_top) {}

  int failures() const { return failures_; }
  long checks() const { return checks_; }
  long fast_seen(int c) const { return fast_seen_[c]; }

  void reset() {
    top_->rst_ni = 0;
    idle();
    for (int i = 0; i < 3; i++) tick();
    top_->rst_ni = 1;
    tick();
  }

  // Both halves are loaded with different codes, in a random row order,
  // then every symbol of one half is looked up while the other half is
  // rewritten
  void run(const Config& cfg, const std::vector<int>& frozen, int half) {
    std::vector<int> other(kNmax);
    for (int& b : other) b = rng_() % 2;
    write_table(half, frozen);
    write_table(1 - half, other);
    top_->n_log2_i = cfg.n;
    top_->l_log2_i = cfg.l;
    top_->m_log2_i = cfg.m;
    top_->fast_i = cfg.fast;
    top_->table_half_i = half;
    tick();
    tick();
    int symbols = (1 << cfg.n) >> cfg.m;
    std::vector<int> order(symbols);
    for (int s = 0; s < symbols; s++) order[s] = s;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int s : order) {
      idle();
      top_->sym_req_valid_i = 1;
      top_->sym_req_symbol_i = s;
      if (rng_() % 2) {
        int beat = rng_() % kBeats;
        top_->ftab_wr_valid_i = 1;
        top_->ftab_wr_half_i = 1 - half;
        top_->ftab_wr_addr_i = beat;
        for (int b = 0; b < 128; b++) set_bits(top_->ftab_wr_data_i, b, 1, rng_() % 2);
      }
      tick();
      idle();
      top_->clk_i = 0;
      top_->eval();
      check(cfg, frozen, s);
    }
  }

 private:
  void idle() {
    top_->ftab_wr_valid_i = 0;
    top_->sym_req_valid_i = 0;
  }

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }

  void write_table(int half, const std::vector<int>& bits) {
    std::vector<int> rows(kBeats);
    for (int r = 0; r < kBeats; r++) rows[r] = r;
    std::shuffle(rows.begin(), rows.end(), rng_);
    for (int r : rows) {
      idle();
      top_->ftab_wr_valid_i = 1;
      top_->ftab_wr_half_i = half;
      top_->ftab_wr_addr_i = r;
      for (int b = 0; b < 128; b++) set_bits(top_->ftab_wr_data_i, b, 1, bits[r * 128 + b]);
      tick();
    }
    idle();
  }

  void check(const Config& cfg, const std::vector<int>& frozen, int s) {
    int N = 1 << cfg.n, M = 1 << cfg.m;
    for (int level = 0; level <= kNlog2Max; level++) {
      int want_fast = 0, want_class = kMixed;
      int size = N >> level;
      if (level >= 1 && level < cfg.n && (s * M) % size == 0) {
        int cls = classify(frozen, s * M, size);
        if (fits(cls, s * M, size, cfg)) {
          want_fast = 1;
          want_class = cls;
        }
      }
      int got_fast = (top_->sym_node_fast_o >> level) & 1;
      uint64_t classes = top_->sym_node_class_o;
      int got_class = int((classes >> (3 * level)) & 7);
      checks_++;
      if (got_fast != want_fast || got_class != want_class) {
        fail("N=" + std::to_string(N) + " L=" + std::to_string(1 << cfg.l) + " M=" +
             std::to_string(M) + " fast=" + std::to_string(cfg.fast) + " symbol " +
             std::to_string(s) + " level " + std::to_string(level) + ": got " +
             std::to_string(got_fast) + "/" + class_name(got_class) + ", expected " +
             std::to_string(want_fast) + "/" + class_name(want_class));
      }
      if (want_fast) fast_seen_[want_class]++;
    }
    int want_frozen = 0;
    for (int j = 0; j < M; j++) want_frozen |= frozen[s * M + j] << j;
    if (int(top_->sym_frozen_o) != want_frozen) fail("frozen bits of symbol " + std::to_string(s));
  }

  void fail(const std::string& what) {
    if (failures_ < 20) std::printf("FAIL %s\n", what.c_str());
    failures_++;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<Vcore_mask_top> top_;
  int failures_ = 0;
  long checks_ = 0;
  long fast_seen_[5] = {};
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int count = 200;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--count=", 0) == 0) count = std::stoi(arg.substr(8));
  }
  std::mt19937_64 rng(seed);
  Bench bench(seed ^ 0x3a5c);
  bench.reset();
  // Every shape with every kind on, then random kinds
  std::vector<Config> configs;
  for (int n = 5; n <= kNlog2Max; n++) {
    for (int l = 0; l <= kLlog2Max; l++) {
      for (int m = 0; m <= 2; m++) configs.push_back({n, l, m, 0xF});
    }
  }
  for (int i = 0; i < count; i++) {
    configs.push_back(
        {5 + int(rng() % (kNlog2Max - 4)), int(rng() % (kLlog2Max + 1)), int(rng() % 3),
         int(rng() % 16)});
  }
  for (const Config& cfg : configs) {
    std::vector<int> frozen(kNmax);
    build(frozen, 0, 1 << cfg.n, rng);
    for (int i = 1 << cfg.n; i < kNmax; i++) frozen[i] = rng() % 2;
    bench.run(cfg, frozen, rng() % 2);
  }
  std::printf("core mask: seed %llu, %zu tables, %ld level checks, fast nodes rate-0 %ld rate-1 %ld "
              "REP %ld SPC %ld, %d failures\n%s\n",
              (unsigned long long)seed, configs.size(), bench.checks(), bench.fast_seen(kRate0),
              bench.fast_seen(kRate1), bench.fast_seen(kRep), bench.fast_seen(kSpc), bench.failures(),
              bench.failures() == 0 ? "PASS" : "FAIL");
  return bench.failures() == 0 ? 0 : 1;
}
