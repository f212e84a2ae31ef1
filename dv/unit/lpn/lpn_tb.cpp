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
constexpr int kNodeCostMax = 511;
constexpr int kPmMax = 4095;
constexpr uint32_t kOffsetMax = 1048575;
constexpr int kCostW = 9;
constexpr int kSlotW = kLog2Lmax;
constexpr int kHypW = 4;
constexpr int kPmW = 12;
constexpr int kWideSum = 8000;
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
  int max_sum = 0;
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
    out.max_sum = std::max(out.max_sum, sums[p].sum);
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
  bool node;
  bool node_end;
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
  // Fast-node steps
  uint64_t node_updates = 0;
  uint64_t node_decisions = 0;
  uint64_t node_exact_checks = 0;
  uint64_t node_wide_sums = 0;
  uint64_t node_saturated = 0;
  uint64_t node_decision_saturated = 0;
  uint64_t node_late = 0;             // decision in the release cycle of a decision
  uint64_t node_after_update = 0;     // decision in the release cycle of an update
  uint64_t node_after_symbol = 0;     // step in the release cycle of a symbol
  uint64_t symbol_after_node = 0;     // symbol in the release cycle of a decision
  uint64_t update_after_decision = 0; // update in the release cycle of a decision
  std::map<std::pair<int, int>, std::pair<uint64_t, uint64_t>> node_latency;  // (l, late)
  std::map<std::tuple<int, int, int>, uint64_t> node_combos;  // (l, m, q) of decisions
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
                     bool directed_frozen, bool long_run = false, int node_mode = 0);
  void make_costs(CostTable& by_slot, int cost_mode, const std::array<int, kLmax>& bad_slot);
  void wait_for_release();
  void idle(int cycles);
  void send_node(int l_log2, int m_log2, int q, int node_mode, int symbol, bool last);
  void send_node_step(bool update, const CostTable& by_pos, int l_log2, int m_log2, int q,
                      int symbol, bool node_end, bool last);
  void make_node_costs(CostTable& by_pos, bool update, int node_mode);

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
  bool last_release_node_ = false;
  bool previous_frozen_ = false;
  bool previous_node_ = false;
  uint64_t previous_start_ = 0;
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
  dut_->node_valid_i = 0;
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
  if (!exp.all_frozen) {
    last_info_release_ = cycle_;
    last_release_node_ = exp.node;
  }
  // A symbol of one bit or a node decision arriving in the release cycle of
  // the input before takes the latency of a wider symbol
  const bool bit_fast = (exp.m == 0 || exp.node) && !exp.in_release;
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
  } else if (exp.node) {
    auto key = std::make_pair(1 << exp.l, exp.in_release ? 1 : 0);
    auto found = stats_.node_latency.find(key);
    if (found == stats_.node_latency.end()) {
      stats_.node_latency[key] = {latency, latency};
    } else {
      found->second.first = std::min(found->second.first, latency);
      found->second.second = std::max(found->second.second, latency);
    }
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
      dut_->surv_last_o != exp.last || dut_->surv_node_o != exp.node ||
      dut_->surv_node_end_o != exp.node_end) {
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
    stats_.node_exact_checks += exp.node;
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

// Cycles up to the release of the input with an information bit in flight
void Bench::wait_for_release() {
  while (!expected_.empty() && !expected_.back().all_frozen) {
    drive_lookup();
    step();
  }
}

void Bench::idle(int cycles) {
  for (int g = 0; g < cycles; ++g) {
    drive_lookup();
    step();
  }
}

void Bench::make_node_costs(CostTable& by_pos, bool update, int node_mode) {
  // Inactive positions get costs too, which the pruning must ignore
  for (int p = 0; p < kLmax; ++p) {
    for (int h = 0; h < 2; ++h) {
      int value = 0;
      if (update) {
        switch (node_mode == 2 ? 2 : static_cast<int>(rand_below(4))) {
          case 0:  // uniform over the 12-bit update cost
            value = static_cast<int>(rand_below(kPmMax + 1));
            break;
          case 1:  // sums of a REP or rate-0 node of moderate size
            value = static_cast<int>(rand_below(600));
            break;
          case 2:  // near the PM maximum, so that sums approach 8,190
            value = chance(0.3) ? static_cast<int>(rand_below(8))
                                : kPmMax - static_cast<int>(rand_below(chance(0.5) ? 1 : 64));
            break;
          default:  // ties
            value = 100 * static_cast<int>(rand_below(3));
            break;
        }
      } else {
        switch (static_cast<int>(rand_below(4))) {
          case 0:  // uniform over the 9-bit split cost
            value = static_cast<int>(rand_below(kNodeCostMax + 1));
            break;
          case 1:  // keep at 0, flip at a magnitude
            value = h == 0 ? 0 : static_cast<int>(rand_below(kNodeCostMax + 1));
            break;
          case 2:  // ties
            value = 7 * static_cast<int>(rand_below(3));
            break;
          default:  // extremes
            value = chance(0.5) ? kNodeCostMax : 0;
            break;
        }
      }
      by_pos[p][h] = value;
    }
  }
}

void Bench::send_node_step(bool update, const CostTable& by_pos, int l_log2, int m_log2, int q,
                           int symbol, bool node_end, bool last) {
  const int l = 1 << l_log2;
  Expected exp{};
  exp.symbol = symbol;
  exp.frozen = update ? 0xfu : 0xeu;
  exp.all_frozen = update;
  exp.last = last;
  exp.node = true;
  exp.node_end = node_end;
  exp.start_cycle = cycle_;
  exp.in_release = cycle_ == last_info_release_;
  exp.l = l_log2;
  exp.m = m_log2;
  const bool after_decision = exp.in_release;
  const bool after_update = previous_frozen_ && previous_start_ + 1 == cycle_;
  if (update) {
    exp.out = prune_all_frozen(state_, by_pos);
    ++stats_.node_updates;
    stats_.node_wide_sums += exp.out.max_sum > kWideSum;
    stats_.node_saturated += exp.out.saturated;
    stats_.update_after_decision += after_decision && last_release_node_;
  } else {
    // Both hypotheses valid, first stage keeping min(q, 2)
    if (std::min(q, 2) >= std::min(l, 2)) {
      exp.check_exact = true;
      exp.exact = brute_force(state_, by_pos, 0, 1, l);
    }
    exp.out = prune_symbol(state_, by_pos, 0, 1, q, l);
    ++stats_.node_decisions;
    ++stats_.node_combos[{l, 1 << m_log2, q}];
    stats_.node_decision_saturated += exp.out.saturated;
    stats_.node_late += after_decision && last_release_node_;
    stats_.node_after_update += after_update;
  }
  stats_.node_after_symbol += after_decision && !last_release_node_;
  stats_.sum_ties += exp.out.sum_tie;
  stats_.growing += exp.out.growing;
  stats_.offset_saturated += exp.out.offset == kOffsetMax;
  expected_.push_back(exp);

  dut_->node_valid_i = 1;
  dut_->node_symbol_i = symbol;
  dut_->node_frozen_i = exp.frozen;
  dut_->node_all_frozen_i = update;
  dut_->node_end_i = node_end;
  dut_->node_last_i = last;
  for (int p = 0; p < kLmax; ++p) {
    put_bits(dut_->node_upd_cost_i, p * kPmW, kPmW, static_cast<uint32_t>(by_pos[p][0]));
    for (int h = 0; h < 2; ++h) {
      put_bits(dut_->node_cost_i, (p * 2 + h) * kCostW, kCostW,
               static_cast<uint32_t>(by_pos[p][h] & kNodeCostMax));
    }
  }
  previous_start_ = cycle_;
  previous_frozen_ = update;
  previous_node_ = true;
  drive_lookup();
  step();
  dut_->node_valid_i = 0;
}

// The steps of one fast node, in the order of the four classes: rate-0 an
// update, REP an update and a decision, rate-1 up to L decisions (or one
// update of cost 0), SPC an update and then up to L - 1 decisions.
void Bench::send_node(int l_log2, int m_log2, int q, int node_mode, int symbol, bool last) {
  const int l = 1 << l_log2;
  std::vector<bool> steps;
  switch (static_cast<int>(rand_below(4))) {
    case 0:
      steps = {true};
      break;
    case 1:
      steps = {true, false};
      break;
    case 2: {
      const int splits = static_cast<int>(rand_below(static_cast<uint32_t>(l)));
      if (splits == 0) {
        steps = {true};
      } else {
        steps.assign(static_cast<size_t>(splits), false);
      }
      break;
    }
    default:
      steps = {true};
      steps.resize(static_cast<size_t>(1 + rand_below(static_cast<uint32_t>(l))), false);
      break;
  }
  for (size_t k = 0; k < steps.size(); ++k) {
    // Mostly the earliest cycle, else the one after it, as cfy_node sends
    wait_for_release();
    idle(chance(0.5) ? 0 : chance(0.7) ? 1 : static_cast<int>(rand_below(4)));
    CostTable by_pos{};
    make_node_costs(by_pos, steps[k], node_mode);
    const bool node_end = k + 1 == steps.size();
    send_node_step(steps[k], by_pos, l_log2, m_log2, q, symbol, node_end, last && node_end);
  }
}

void Bench::run_candidate(int l_log2, int m_log2, int q, int cost_mode, double frozen_density,
                          bool directed_frozen, bool long_run, int node_mode) {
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
  last_info_release_ = UINT64_MAX;
  previous_frozen_ = false;
  previous_node_ = false;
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
  // Fast nodes between the symbols, up to three in a row: some in mode 1,
  // most in mode 2
  const double node_chance = node_mode == 1 ? 0.3 : 0.6;

  for (int index = first; index < first + length; ++index) {
    const int s = index % symbols;
    const bool last = index == first + length - 1;
    bool node_last = false;
    for (int k = 0; k < 3 && node_mode != 0 && chance(node_chance); ++k) {
      // A node that ends the codeword takes the place of the last symbol
      node_last = last && chance(0.5);
      send_node(l_log2, m_log2, q, node_mode, s, node_last);
      if (node_last) break;
    }
    if (node_last) break;

    unsigned frozen = 0;
    for (int j = 0; j < m; ++j) frozen |= table_[half_][s * m + j] << j;
    bool all_frozen = frozen == (1u << m) - 1;
    if (directed_frozen) {
      // Runs of all-frozen symbols, each run ended by an information symbol
      all_frozen = (index - first) % 5 != 4;
      frozen = all_frozen ? (1u << m) - 1 : frozen & ((1u << m) - 2);
    }

    // Random spacing, mostly none after an all-frozen symbol
    wait_for_release();
    idle(previous_frozen_ ? (chance(0.7) ? 0 : static_cast<int>(rand_below(3)))
                          : static_cast<int>(rand_below(3)));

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
    const bool next_cycle = previous_frozen_ && previous_start_ + 1 == cycle_;
    if (all_frozen) {
      exp.out = prune_all_frozen(state_, by_pos);
      ++stats_.frozen_symbols;
      if (next_cycle && !previous_node_) ++stats_.frozen_back_to_back;
    } else {
      if (q >= l) {
        exp.check_exact = true;
        exp.exact = brute_force(state_, by_pos, frozen, m, l);
      }
      exp.out = prune_symbol(state_, by_pos, frozen, m, q, l);
      ++stats_.info_symbols;
      if (next_cycle && !previous_node_) ++stats_.info_after_frozen_next;
      stats_.symbol_after_node += exp.in_release && last_release_node_;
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
    previous_start_ = cycle_;
    previous_frozen_ = all_frozen;
    previous_node_ = false;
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
  // The inputs above do not depend on the node steps below, so this count
  // stays the same as long as symbols alone keep their results and cycles
  std::printf("symbols alone: %" PRIu64 " cycles\n", cycle_);

  // Fast-node steps between symbols: every configuration once
  for (int l_log2 = 0; l_log2 <= kLog2Lmax; ++l_log2) {
    for (int m_log2 = 0; m_log2 < 3; ++m_log2) {
      for (int q = 1; q <= (1 << (1 << m_log2)); ++q) {
        run_candidate(l_log2, m_log2, q, static_cast<int>(rand_below(4)), 0.5, chance(0.3),
                      false, 1);
      }
    }
  }

  // Large update costs, towards sums of 8,190 and saturated PMs
  for (int l_log2 = 0; l_log2 <= kLog2Lmax; ++l_log2) {
    for (int m_log2 = 0; m_log2 < 3; ++m_log2) {
      run_candidate(l_log2, m_log2, 2, 2, 0.5, false, false, 2);
    }
  }

  // Offset saturation through node updates
  run_candidate(kLog2Lmax, 1, 4, 4, 0.5, true, true, 2);

  // Random with fast nodes
  for (int c = 0; c < candidates / 4; ++c) {
    const int l_log2 = static_cast<int>(rand_below(kLog2Lmax + 1));
    const int m_log2 = static_cast<int>(rand_below(3));
    const int q = 1 + static_cast<int>(rand_below(1u << (1 << m_log2)));
    const double density = 0.1 * static_cast<double>(rand_below(10));
    run_candidate(l_log2, m_log2, q, static_cast<int>(rand_below(4)), density, chance(0.2),
                  false, 1 + static_cast<int>(rand_below(2)));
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

  std::printf("node steps, cost_valid to surv_valid\n");
  std::printf("  %-4s %-12s %-8s %-8s\n", "L", "decision", "min", "max");
  for (const auto& [key, range] : stats_.node_latency) {
    std::printf("  %-4d %-12s %-8" PRIu64 " %-8" PRIu64 "\n", key.first,
                key.second ? "in release" : "later", range.first, range.second);
  }
  std::printf("node updates %" PRIu64 ", node decisions %" PRIu64 ", configurations %zu"
              ", exact L best checks %" PRIu64 ", sums above %d %" PRIu64
              ", saturated PMs %" PRIu64 " / %" PRIu64 "\n",
              stats_.node_updates, stats_.node_decisions, stats_.node_combos.size(),
              stats_.node_exact_checks, kWideSum, stats_.node_wide_sums, stats_.node_saturated,
              stats_.node_decision_saturated);
  std::printf("in the release cycle: decision after decision %" PRIu64
              ", update after decision %" PRIu64 ", step after symbol %" PRIu64
              ", symbol after decision %" PRIu64 ", decision after update %" PRIu64 "\n",
              stats_.node_late, stats_.update_after_decision, stats_.node_after_symbol,
              stats_.symbol_after_node, stats_.node_after_update);

  // Every corner must have been reached, or the run proves nothing about it
  // Each list size with every (M, q) pair: 2 + 4 + 16 of them
  const size_t combos = static_cast<size_t>(kLog2Lmax + 1) * 22;
  const bool covered = stats_.combos.size() == combos && stats_.frozen_back_to_back > 0 &&
                       stats_.info_after_frozen_next > 0 && stats_.exact_checks > 0 &&
                       stats_.sum_over_pm_max > 0 && stats_.saturated > 0 &&
                       stats_.sum_ties > 0 && stats_.growing > 0 && stats_.lookups > 0 &&
                       stats_.offset_saturated > 0;
  const bool node_covered =
      stats_.node_combos.size() == combos && stats_.node_exact_checks > 0 &&
      stats_.node_wide_sums > 0 && stats_.node_saturated > 0 &&
      stats_.node_decision_saturated > 0 && stats_.node_late > 0 &&
      stats_.update_after_decision > 0 && stats_.node_after_symbol > 0 &&
      stats_.symbol_after_node > 0 && stats_.node_after_update > 0;
  if (!covered) error("coverage goals not met");
  if (!node_covered) error("node coverage goals not met");
  std::printf("%s: %d errors in %" PRIu64 " cycles\n",
              errors_ || !covered || !node_covered ? "FAIL" : "PASS", errors_, cycle_);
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
