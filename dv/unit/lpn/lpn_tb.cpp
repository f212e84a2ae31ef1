// ============================================================================
// lpn_tb.cpp : screening and list pruning unit testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vcfy_lpn_tb.h"
#include "verilated.h"

namespace {

// ============================================================================
// Sizes of the specification
// ============================================================================

// Capacity of the RTL build, from the same define as the package
#ifdef CFY_REDUCED
constexpr int kLog2Lmax = 2;
constexpr int kLog2Nmax = 8;
#else
constexpr int kLog2Lmax = 3;
constexpr int kLog2Nmax = 10;
#endif
constexpr int kLmax = 1 << kLog2Lmax;
constexpr int kHypMax = 16;
constexpr int kCostMax = 508;
constexpr int kPmMax = 4095;
constexpr uint32_t kOffsetMax = 1048575;
constexpr int kCostW = 9;
constexpr int kSlotW = kLog2Lmax;
constexpr int kHypW = 4;
constexpr int kPmW = 12;
constexpr int kTableBits = 1 << kLog2Nmax;
constexpr int kTableBeats = kTableBits / 128;
constexpr uint64_t kWatchdog = 64;
// Cycles from cost_valid to surv_valid (Microarchitecture, Section 4.6)
constexpr uint64_t kFrozenLatency = 1;
constexpr std::array<uint64_t, 4> kInfoLatency = {2, 3, 5, 8};  // by log2 L
constexpr std::array<uint64_t, 4> kBitLatency  = {1, 2, 4, 7};  // by log2 L, at M = 1
constexpr uint64_t kCycleLimit = 2000000;

using CostTable = std::array<std::array<int, kHypMax>, kLmax>;

// ============================================================================
// Reference pruning
// ============================================================================

struct ListState {
  int active = 1;
  std::array<int, kLmax> pm{};
  uint32_t offset = 0;
};

struct Outcome {
  std::array<bool, kLmax> active{};
  std::array<int, kLmax> source{};
  std::array<int, kLmax> hyp{};
  std::array<int, kLmax> pm{};
  uint32_t offset = 0;
  bool sum_over_pm_max = false;
  bool saturated = false;
  bool sum_tie = false;
  bool growing = false;
};

struct Entry {
  bool invalid;
  int sum;
  int pos;
  int hyp;
};

bool entry_before(const Entry& a, const Entry& b) {
  return std::make_tuple(a.invalid, a.sum, a.pos, a.hyp) <
         std::make_tuple(b.invalid, b.sum, b.pos, b.hyp);
}

void normalize(ListState& state, Outcome& out, const std::vector<Entry>& survivors) {
  const int least = survivors.front().sum;
  for (size_t i = 0; i < survivors.size(); ++i) {
    const int relative = survivors[i].sum - least;
    out.active[i] = true;
    out.source[i] = survivors[i].pos;
    out.hyp[i] = survivors[i].hyp;
    out.pm[i] = std::min(relative, kPmMax);
    out.sum_over_pm_max |= survivors[i].sum > kPmMax;
    out.saturated |= relative > kPmMax;
    state.pm[i] = out.pm[i];
  }
  state.active = static_cast<int>(survivors.size());
  state.offset = static_cast<uint32_t>(
      std::min<uint64_t>(kOffsetMax, static_cast<uint64_t>(state.offset) + least));
  out.offset = state.offset;
}

// Two-stage rule for a symbol with at least one information bit
Outcome prune_symbol(ListState& state, const CostTable& cost, unsigned frozen, int m, int q,
                     int l) {
  const int hyps = 1 << m;
  Outcome out;
  out.growing = state.active < l;
  std::vector<Entry> kept;
  for (int p = 0; p < state.active; ++p) {
    std::vector<Entry> own;
    for (int h = 0; h < hyps; ++h) {
      own.push_back({(static_cast<unsigned>(h) & frozen) != 0, cost[p][h], p, h});
    }
    std::sort(own.begin(), own.end(), [](const Entry& a, const Entry& b) {
      return std::make_tuple(a.invalid, a.sum, a.hyp) < std::make_tuple(b.invalid, b.sum, b.hyp);
    });
    for (int r = 0; r < std::min(q, hyps); ++r) {
      Entry e = own[r];
      e.sum += state.pm[p];
      kept.push_back(e);
    }
  }
  std::sort(kept.begin(), kept.end(), entry_before);
  std::vector<Entry> survivors;
  for (const Entry& e : kept) {
    if (!e.invalid && static_cast<int>(survivors.size()) < l) survivors.push_back(e);
  }
  for (size_t i = 0; i + 1 < kept.size(); ++i) {
    out.sum_tie |= !kept[i].invalid && !kept[i + 1].invalid && kept[i].sum == kept[i + 1].sum;
  }
  normalize(state, out, survivors);
  return out;
}

// Exact L best of every valid hypothesis of every active position
std::vector<std::pair<int, int>> brute_force(const ListState& state, const CostTable& cost,
                                             unsigned frozen, int m, int l) {
  std::vector<Entry> all;
  for (int p = 0; p < state.active; ++p) {
    for (int h = 0; h < (1 << m); ++h) {
      if ((static_cast<unsigned>(h) & frozen) == 0) {
        all.push_back({false, state.pm[p] + cost[p][h], p, h});
      }
    }
  }
  std::sort(all.begin(), all.end(), entry_before);
  std::vector<std::pair<int, int>> best;
  for (int i = 0; i < std::min<int>(l, static_cast<int>(all.size())); ++i) {
    best.push_back({all[i].pos, all[i].hyp});
  }
  return best;
}

Outcome prune_all_frozen(ListState& state, const CostTable& cost) {
  Outcome out;
  std::vector<Entry> sums;
  for (int p = 0; p < state.active; ++p) sums.push_back({false, state.pm[p] + cost[p][0], p, 0});
  const int least = std::min_element(sums.begin(), sums.end(), [](const Entry& a, const Entry& b) {
                      return a.sum < b.sum;
                    })->sum;
  for (int p = 0; p < state.active; ++p) {
    const int relative = sums[p].sum - least;
    out.active[p] = true;
    out.source[p] = p;
    out.hyp[p] = 0;
    out.pm[p] = std::min(relative, kPmMax);
    out.sum_over_pm_max |= sums[p].sum > kPmMax;
    out.saturated |= relative > kPmMax;
    state.pm[p] = out.pm[p];
  }
  for (size_t i = 0; i < sums.size(); ++i) {
    for (size_t j = i + 1; j < sums.size(); ++j) out.sum_tie |= sums[i].sum == sums[j].sum;
  }
  state.offset = static_cast<uint32_t>(
      std::min<uint64_t>(kOffsetMax, static_cast<uint64_t>(state.offset) + least));
  out.offset = state.offset;
  return out;
}

// ============================================================================
// Harness access
// ============================================================================

template <size_t N>
void put_bits(VlWide<N>& word, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

uint32_t get_bits(uint64_t value, int lsb, int width) {
  return static_cast<uint32_t>((value >> lsb) & ((1ull << width) - 1));
}

template <size_t N>
uint32_t get_bits(const VlWide<N>& word, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= ((word[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

struct Expected {
  Outcome out;
  int symbol;
  unsigned frozen;
  bool all_frozen;
  bool last;
  uint64_t start_cycle;
  bool in_release;
  bool check_exact;
  std::vector<std::pair<int, int>> exact;
  int l;
  int m;
};

struct Stats {
  uint64_t info_symbols = 0;
  uint64_t frozen_symbols = 0;
  uint64_t frozen_back_to_back = 0;
  uint64_t info_after_frozen_next = 0;
  uint64_t exact_checks = 0;
  uint64_t sum_over_pm_max = 0;
  uint64_t saturated = 0;
  uint64_t sum_ties = 0;
  uint64_t growing = 0;
  uint64_t offset_saturated = 0;
  uint64_t lookups = 0;
  uint64_t candidates = 0;
  uint64_t resets = 0;
  std::map<std::pair<int, int>, std::pair<uint64_t, uint64_t>> latency;  // (l, m) -> min, max
  std::map<int, uint64_t> frozen_latency;
  std::map<std::tuple<int, int, int>, uint64_t> combos;  // (l, m, q)
};

class Bench {
 public:
  Bench(uint64_t seed, VerilatedContext* context)
      : rng_(seed), context_(context), dut_(new Vcfy_lpn_tb{context}) {}

  ~Bench() { dut_->final(); }

  int run(int candidates);

 private:
  uint32_t rand_below(uint32_t limit) { return static_cast<uint32_t>(rng_() % limit); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void step();
  void idle_inputs();
  void reset(int cycles);
  void write_table(int half, double frozen_density);
  void drive_lookup();
  void check_lookup();
  void check_survivors();
  void error(const char* what);
  void run_candidate(int l_log2, int m_log2, int q, int cost_mode, double frozen_density,
                     bool directed_frozen, bool long_run = false);
  void make_costs(CostTable& by_slot, int cost_mode, const std::array<int, kLmax>& bad_slot);

  std::mt19937_64 rng_;
  VerilatedContext* context_;
  std::unique_ptr<Vcfy_lpn_tb> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::array<std::array<uint8_t, kTableBits>, 2> table_{};
  int half_ = 0;
  int l_log2_ = 0;
  int m_log2_ = 0;
  int n_bits_ = kTableBits;
  bool lookup_pending_ = false;
  bool lookups_enabled_ = false;
  int lookup_symbol_ = 0;
  std::deque<Expected> expected_;
  uint64_t last_surv_cycle_ = 0;
  uint64_t last_info_release_ = UINT64_MAX;
  bool surv_seen_ = false;
  ListState state_;
  Stats stats_;
};

void Bench::error(const char* what) {
  ++errors_;
  if (errors_ <= 10) std::printf("ERROR cycle %" PRIu64 ": %s\n", cycle_, what);
}

void Bench::step() {
  // Settle the new inputs before the edge, so sampled values are current
  dut_->eval();
  context_->timeInc(1);
  dut_->clk_i = 1;
  dut_->eval();
  ++cycle_;
  context_->timeInc(1);
  dut_->clk_i = 0;
  dut_->eval();
  check_lookup();
  check_survivors();
  if (!expected_.empty() && cycle_ - std::max(expected_.front().start_cycle, last_surv_cycle_) >
                                kWatchdog) {
    error("watchdog: no survivors");
    std::exit(1);
  }
  if (cycle_ > kCycleLimit) {
    error("cycle limit reached");
    std::exit(1);
  }
}

void Bench::idle_inputs() {
  dut_->cand_start_i = 0;
  dut_->ftab_wr_valid_i = 0;
  dut_->sym_req_valid_i = 0;
  dut_->cost_valid_i = 0;
}

void Bench::reset(int cycles) {
  idle_inputs();
  dut_->rst_ni = 0;
  for (int i = 0; i < cycles; ++i) step();
  dut_->rst_ni = 1;
  lookup_pending_ = false;
  ++stats_.resets;
}

// Frozen bits thin out towards the end of the code, as in a real frozen set
void Bench::write_table(int half, double frozen_density) {
  for (int i = 0; i < kTableBits; ++i) {
    const double ramp = frozen_density * (1.6 - 1.2 * i / kTableBits);
    table_[half][i] = chance(std::min(1.0, ramp)) ? 1 : 0;
  }
  for (int beat = 0; beat < kTableBeats; ++beat) {
    dut_->ftab_wr_valid_i = 1;
    dut_->ftab_wr_half_i = half;
    dut_->ftab_wr_addr_i = beat;
    for (int b = 0; b < 128; ++b) {
      put_bits(dut_->ftab_wr_data_i, b, 1, table_[half][beat * 128 + b]);
    }
    drive_lookup();
    step();
  }
  dut_->ftab_wr_valid_i = 0;
}

void Bench::drive_lookup() {
  if (!lookups_enabled_) return;
  const int m = 1 << m_log2_;
  dut_->sym_req_valid_i = chance(0.5);
  lookup_symbol_ = static_cast<int>(rand_below(static_cast<uint32_t>(n_bits_ / m)));
  dut_->sym_req_symbol_i = lookup_symbol_;
  lookup_pending_ = dut_->sym_req_valid_i;
}

void Bench::check_lookup() {
  if (!lookup_pending_) return;
  lookup_pending_ = false;
  const int m = 1 << m_log2_;
  unsigned frozen = 0;
  for (int j = 0; j < m; ++j) frozen |= table_[half_][lookup_symbol_ * m + j] << j;
  const bool all = frozen == (1u << m) - 1;
  ++stats_.lookups;
  if (dut_->sym_frozen_o != frozen || dut_->sym_all_frozen_o != all) {
    char text[160];
    std::snprintf(text, sizeof text, "look-up of symbol %d: frozen %x/%d, expected %x/%d",
                  lookup_symbol_, dut_->sym_frozen_o, dut_->sym_all_frozen_o, frozen, all);
    error(text);
  }
}

void Bench::check_survivors() {
  if (!dut_->surv_valid_o) return;
  if (expected_.empty()) {
    error("survivors without a symbol");
    return;
  }
  const Expected exp = expected_.front();
  expected_.pop_front();
  const uint64_t latency = cycle_ - exp.start_cycle;
  last_surv_cycle_ = cycle_;
  if (!exp.all_frozen) last_info_release_ = cycle_;
  // A symbol of one bit arriving in the release cycle of the one before is
  // ranked in two cycles, like a wider symbol
  const bool bit_fast = exp.m == 0 && !exp.in_release;
  const uint64_t want = exp.all_frozen ? kFrozenLatency
                        : bit_fast     ? kBitLatency[exp.l]
                                       : kInfoLatency[exp.l];
  if (latency != want) {
    char text[96];
    std::snprintf(text, sizeof text, "latency %" PRIu64 " at L %d, expected %" PRIu64, latency,
                  1 << exp.l, want);
    error(text);
  }
  if (exp.all_frozen) {
    uint64_t& slot = stats_.frozen_latency[1 << exp.l];
    slot = std::max(slot, latency);
  } else {
    auto key = std::make_pair(1 << exp.l, 1 << exp.m);
    auto found = stats_.latency.find(key);
    if (found == stats_.latency.end()) {
      stats_.latency[key] = {latency, latency};
    } else {
      found->second.first = std::min(found->second.first, latency);
      found->second.second = std::max(found->second.second, latency);
    }
  }

  char text[256];
  if (dut_->surv_symbol_o != static_cast<uint32_t>(exp.symbol) ||
      dut_->surv_frozen_o != exp.frozen || dut_->surv_all_frozen_o != exp.all_frozen ||
      dut_->surv_last_o != exp.last) {
    std::snprintf(text, sizeof text, "symbol information %u, expected %d", dut_->surv_symbol_o,
                  exp.symbol);
    error(text);
  }
  for (int i = 0; i < kLmax; ++i) {
    const bool active = (dut_->surv_active_o >> i) & 1u;
    const bool held = (dut_->pos_active_o >> i) & 1u;
    const int source = static_cast<int>(get_bits(dut_->surv_source_o, i * kSlotW, kSlotW));
    const int hyp = static_cast<int>(get_bits(dut_->surv_hyp_o, i * kHypW, kHypW));
    const int pm = static_cast<int>(get_bits(dut_->pm_o, i * kPmW, kPmW));
    if (active != exp.out.active[i] || held != exp.out.active[i]) {
      std::snprintf(text, sizeof text, "symbol %d position %d: active %d/%d, expected %d",
                    exp.symbol, i, active, held, exp.out.active[i]);
      error(text);
      continue;
    }
    if (!active) continue;
    if (source != exp.out.source[i] || hyp != exp.out.hyp[i] || pm != exp.out.pm[i]) {
      std::snprintf(text, sizeof text,
                    "symbol %d position %d: source %d hyp %d pm %d, expected %d %d %d",
                    exp.symbol, i, source, hyp, pm, exp.out.source[i], exp.out.hyp[i],
                    exp.out.pm[i]);
      error(text);
    }
  }
  if (dut_->offset_o != exp.out.offset) {
    std::snprintf(text, sizeof text, "symbol %d: offset %u, expected %u", exp.symbol,
                  dut_->offset_o, exp.out.offset);
    error(text);
  }
  if (exp.check_exact) {
    ++stats_.exact_checks;
    for (int i = 0; i < kLmax; ++i) {
      const bool active = (dut_->surv_active_o >> i) & 1u;
      const bool want = i < static_cast<int>(exp.exact.size());
      if (active != want ||
          (want && (static_cast<int>(get_bits(dut_->surv_source_o, i * kSlotW, kSlotW)) !=
                        exp.exact[i].first ||
                    static_cast<int>(get_bits(dut_->surv_hyp_o, i * kHypW, kHypW)) !=
                        exp.exact[i].second))) {
        std::snprintf(text, sizeof text, "symbol %d position %d differs from the exact L best",
                      exp.symbol, i);
        error(text);
      }
    }
  }
}

void Bench::make_costs(CostTable& by_slot, int cost_mode, const std::array<int, kLmax>& bad_slot) {
  for (int s = 0; s < kLmax; ++s) {
    for (int h = 0; h < kHypMax; ++h) {
      int value = 0;
      switch (cost_mode) {
        case 0:  // uniform
          value = static_cast<int>(rand_below(kCostMax + 1));
          break;
        case 1:  // ties
          value = 7 * static_cast<int>(rand_below(3));
          break;
        case 2:  // one slot group far behind, to reach saturation
          value = bad_slot[s] ? kCostMax - static_cast<int>(rand_below(40))
                              : static_cast<int>(rand_below(16));
          break;
        case 3:  // extremes
          value = chance(0.5) ? kCostMax : 0;
          break;
        default:  // every hypothesis at the largest cost
          value = kCostMax;
          break;
      }
      by_slot[s][h] = value;
    }
  }
}

void Bench::run_candidate(int l_log2, int m_log2, int q, int cost_mode, double frozen_density,
                          bool directed_frozen, bool long_run) {
  const int l = 1 << l_log2;
  const int m = 1 << m_log2;

  // Next frozen set goes into the free half while the current one is in use
  const int next_half = half_ ^ 1;
  write_table(next_half, frozen_density);

  if (chance(0.05)) reset(2 + static_cast<int>(rand_below(3)));

  half_ = next_half;
  l_log2_ = l_log2;
  m_log2_ = m_log2;
  n_bits_ = 32 << rand_below(kLog2Nmax - 4);
  dut_->l_log2_i = l_log2;
  dut_->m_log2_i = m_log2;
  dut_->q_i = q;
  dut_->table_half_i = half_;
  idle_inputs();
  dut_->cand_start_i = 1;
  lookup_pending_ = false;
  step();
  dut_->cand_start_i = 0;
  state_ = ListState{};
  ++stats_.candidates;
  ++stats_.combos[{l, m, q}];

  std::array<int, kLmax> bad_slot{};
  for (int s = 0; s < kLmax; ++s) bad_slot[s] = static_cast<int>(rand_below(2));
  bad_slot[0] = 0;
  std::array<int, kLmax> slot_of_pos{};
  for (int p = 0; p < kLmax; ++p) slot_of_pos[p] = p;

  const int symbols = n_bits_ / m;
  // A long run wraps the symbol index and carries the offset to saturation
  const int length = long_run ? 2200 : std::min(symbols, 24 + static_cast<int>(rand_below(24)));
  const int first =
      long_run ? 0 : static_cast<int>(rand_below(static_cast<uint32_t>(symbols - length + 1)));
  bool previous_frozen = false;
  uint64_t previous_start = 0;

  for (int index = first; index < first + length; ++index) {
    const int s = index % symbols;
    unsigned frozen = 0;
    for (int j = 0; j < m; ++j) frozen |= table_[half_][s * m + j] << j;
    bool all_frozen = frozen == (1u << m) - 1;
    if (directed_frozen) {
      // Runs of all-frozen symbols, each run ended by an information symbol
      all_frozen = (index - first) % 5 != 4;
      frozen = all_frozen ? (1u << m) - 1 : frozen & ((1u << m) - 2);
    }
    const bool last = index == first + length - 1;

    // Wait for the survivors of a symbol with an information bit
    while (!expected_.empty() && !expected_.back().all_frozen) {
      drive_lookup();
      step();
    }
    // Random spacing, mostly none after an all-frozen symbol
    int gap = previous_frozen ? (chance(0.7) ? 0 : static_cast<int>(rand_below(3)))
                              : static_cast<int>(rand_below(3));
    for (int g = 0; g < gap; ++g) {
      drive_lookup();
      step();
    }

    // Slot table moves only at symbols with an information bit
    if (!all_frozen && cost_mode != 2) std::shuffle(slot_of_pos.begin(), slot_of_pos.end(), rng_);
    CostTable by_slot{};
    make_costs(by_slot, cost_mode, bad_slot);
    CostTable by_pos{};
    for (int p = 0; p < kLmax; ++p) by_pos[p] = by_slot[slot_of_pos[p]];

    Expected exp{};
    exp.symbol = s;
    exp.frozen = frozen;
    exp.all_frozen = all_frozen;
    exp.last = last;
    exp.start_cycle = cycle_;
    exp.in_release = cycle_ == last_info_release_;
    exp.l = l_log2;
    exp.m = m_log2;
    if (all_frozen) {
      exp.out = prune_all_frozen(state_, by_pos);
      ++stats_.frozen_symbols;
      if (previous_frozen && previous_start + 1 == cycle_) ++stats_.frozen_back_to_back;
    } else {
      if (q >= l) {
        exp.check_exact = true;
        exp.exact = brute_force(state_, by_pos, frozen, m, l);
      }
      exp.out = prune_symbol(state_, by_pos, frozen, m, q, l);
      ++stats_.info_symbols;
      if (previous_frozen && previous_start + 1 == cycle_) ++stats_.info_after_frozen_next;
    }
    stats_.sum_over_pm_max += exp.out.sum_over_pm_max;
    stats_.saturated += exp.out.saturated;
    stats_.sum_ties += exp.out.sum_tie;
    stats_.growing += exp.out.growing;
    stats_.offset_saturated += exp.out.offset == kOffsetMax;
    expected_.push_back(exp);

    dut_->cost_valid_i = 1;
    for (int slot = 0; slot < kLmax; ++slot) {
      for (int h = 0; h < kHypMax; ++h) {
        put_bits(dut_->cost_i, (slot * kHypMax + h) * kCostW, kCostW,
                 static_cast<uint32_t>(by_slot[slot][h]));
      }
    }
    dut_->cost_symbol_i = s;
    dut_->cost_frozen_i = frozen;
    dut_->cost_all_frozen_i = all_frozen;
    dut_->cost_last_i = last;
    uint32_t slots = 0;
    for (int p = 0; p < kLmax; ++p) slots |= static_cast<uint32_t>(slot_of_pos[p]) << (p * kSlotW);
    dut_->slot_of_pos_i = slots;
    previous_start = cycle_;
    previous_frozen = all_frozen;
    drive_lookup();
    step();
    dut_->cost_valid_i = 0;
  }

  while (!expected_.empty()) {
    drive_lookup();
    step();
  }
  for (int g = 0; g < 2; ++g) {
    drive_lookup();
    step();
  }
}

int Bench::run(int candidates) {
  idle_inputs();
  dut_->l_log2_i = 0;
  dut_->m_log2_i = 0;
  dut_->q_i = 1;
  dut_->table_half_i = 0;
  dut_->clk_i = 0;
  dut_->rst_ni = 0;
  dut_->eval();
  reset(4);
  stats_.resets = 0;
  write_table(0, 0.5);
  write_table(1, 0.5);
  lookups_enabled_ = true;

  // Directed: every configuration once with all-frozen runs, then with ties
  for (int l_log2 = 0; l_log2 <= kLog2Lmax; ++l_log2) {
    for (int m_log2 = 0; m_log2 < 3; ++m_log2) {
      for (int q = 1; q <= (1 << (1 << m_log2)); ++q) {
        run_candidate(l_log2, m_log2, q, 2, 0.5, true);
        run_candidate(l_log2, m_log2, q, 1, 0.3, false);
      }
    }
  }

  // Offset saturation
  run_candidate(kLog2Lmax, 2, 16, 4, 0.5, true, true);
  run_candidate(0, 0, 1, 4, 0.5, false, true);

  // Random
  for (int c = 0; c < candidates; ++c) {
    const int l_log2 = static_cast<int>(rand_below(kLog2Lmax + 1));
    const int m_log2 = static_cast<int>(rand_below(3));
    const int q = 1 + static_cast<int>(rand_below(1u << (1 << m_log2)));
    const double density = 0.1 * static_cast<double>(rand_below(10));
    run_candidate(l_log2, m_log2, q, static_cast<int>(rand_below(4)), density, chance(0.2));
  }

  std::printf("cycles per prune, cost_valid to surv_valid\n");
  std::printf("  %-4s %-4s %-8s %-8s\n", "L", "M", "min", "max");
  for (const auto& [key, range] : stats_.latency) {
    std::printf("  %-4d %-4d %-8" PRIu64 " %-8" PRIu64 "\n", key.first, key.second, range.first,
                range.second);
  }
  for (const auto& [l, latency] : stats_.frozen_latency) {
    std::printf("  %-4d all-frozen %-8" PRIu64 "\n", l, latency);
  }
  std::printf("candidates %" PRIu64 ", configurations %zu, information symbols %" PRIu64
              ", all-frozen symbols %" PRIu64 "\n",
              stats_.candidates, stats_.combos.size(), stats_.info_symbols,
              stats_.frozen_symbols);
  std::printf("back-to-back all-frozen %" PRIu64 ", information symbol one cycle after all-frozen %" PRIu64
              "\n",
              stats_.frozen_back_to_back, stats_.info_after_frozen_next);
  std::printf("exact L best checks %" PRIu64 ", sums above 4095 %" PRIu64 ", saturated PMs %" PRIu64
              ", sum ties %" PRIu64 ", list growth %" PRIu64 ", saturated offsets %" PRIu64
              ", look-ups %" PRIu64 ", resets %" PRIu64 "\n",
              stats_.exact_checks, stats_.sum_over_pm_max, stats_.saturated, stats_.sum_ties,
              stats_.growing, stats_.offset_saturated, stats_.lookups, stats_.resets);

  // Every corner must have been reached, or the run proves nothing about it
  // Each list size with every (M, q) pair: 2 + 4 + 16 of them
  const size_t combos = static_cast<size_t>(kLog2Lmax + 1) * 22;
  const bool covered = stats_.combos.size() == combos && stats_.frozen_back_to_back > 0 &&
                       stats_.info_after_frozen_next > 0 && stats_.exact_checks > 0 &&
                       stats_.sum_over_pm_max > 0 && stats_.saturated > 0 &&
                       stats_.sum_ties > 0 && stats_.growing > 0 && stats_.lookups > 0 &&
                       stats_.offset_saturated > 0;
  if (!covered) error("coverage goals not met");
  std::printf("%s: %d errors in %" PRIu64 " cycles\n", errors_ || !covered ? "FAIL" : "PASS",
              errors_, cycle_);
  return errors_ ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = std::random_device{}();
  int candidates = 2000;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+candidates=", 12) == 0) candidates = std::atoi(argv[i] + 12);
  }
  std::printf("seed %" PRIu64 " (rerun with +seed=%" PRIu64 ")\n", seed, seed);
  Bench bench(seed, context.get());
  return bench.run(candidates);
}
