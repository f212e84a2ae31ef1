// ============================================================================
// ptr_tb.cpp : slot table and read pointer unit testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vcfy_ptr.h"
#include "verilated.h"

namespace {

// ============================================================================
// Sizes
// ============================================================================

// Capacity of the RTL build, from the same define as the package
#ifdef CFY_REDUCED
constexpr int kSlotW = 2;
constexpr int kLevels = 9;
#else
constexpr int kSlotW = 3;
constexpr int kLevels = 11;
#endif
constexpr int kSlots = 1 << kSlotW;
constexpr unsigned kSlotMask = kSlots - 1;
constexpr int kEntryW = 1 + kSlotW + 4;
constexpr uint64_t kCyclesPerRun = 20000;

struct Survivor {
  bool active = false;
  int source = 0;
  int hyp = 0;
};

using SurvList = std::array<Survivor, kSlots>;
using SlotTable = std::array<int, kSlots>;
using PtrTable = std::array<std::array<int, kLevels>, kSlots>;

// ============================================================================
// Reference model
// ============================================================================

// Slot assignment: the first survivor of a source keeps the source's slot.
// The remaining new positions, in ascending order, take the slots of the old
// positions that are no source, also in ascending order.
struct Decision {
  SlotTable new_slot{};
  std::array<int, kSlots> copy_from{};  // by physical slot
  std::array<bool, kSlots> fork{};      // by physical slot
  std::array<int, kSlots> hyp{};        // by physical slot
  std::array<bool, kSlots> active{};    // by physical slot
};

Decision decide(const SlotTable& slot, const SurvList& surv) {
  Decision d;
  std::array<bool, kSlots> keeper{};
  std::array<bool, kSlots> is_source{};
  for (int i = 0; i < kSlots; i++) {
    if (!surv[i].active) continue;
    is_source[surv[i].source] = true;
    keeper[i] = true;
    for (int j = 0; j < i; j++) {
      if (surv[j].active && surv[j].source == surv[i].source) keeper[i] = false;
    }
  }
  std::vector<int> dropped;
  for (int p = 0; p < kSlots; p++) {
    if (!is_source[p]) dropped.push_back(p);
  }
  size_t next = 0;
  for (int i = 0; i < kSlots; i++) {
    int taken = keeper[i] ? surv[i].source : dropped.at(next++);
    int s = slot[taken];
    d.new_slot[i] = s;
    d.fork[s] = surv[i].active && !keeper[i];
    d.copy_from[s] = d.fork[s] ? slot[surv[i].source] : s;
    d.hyp[s] = surv[i].hyp;
    d.active[s] = surv[i].active;
  }
  return d;
}

struct Model {
  SlotTable slot{};
  PtrTable ptr{};
  bool pending = false;
  SurvList pending_surv{};

  // Physical level data, one fresh tag per slot and write, and the tag that
  // each list position must read through its slot and read pointer.
  std::array<std::array<uint32_t, kLevels>, kSlots> data{};
  std::array<std::array<uint32_t, kLevels>, kSlots> expect{};
  std::array<bool, kSlots> active{};
  uint32_t next_tag = 1;

  void restart() {
    for (int s = 0; s < kSlots; s++) {
      slot[s] = s;
      for (int l = 0; l < kLevels; l++) ptr[s][l] = s;
      active[s] = (s == 0);
    }
    for (int p = 0; p < kSlots; p++) expect[p] = data[p];
    pending = false;
  }

  // One rising edge with the inputs of the cycle before it.
  void clock(bool start, bool surv_valid, bool all_frozen, const SurvList& surv, bool written,
             int level) {
    if (start) {
      restart();
      return;
    }
    if (pending) {
      Decision d = decide(slot, pending_surv);
      PtrTable old = ptr;
      for (int s = 0; s < kSlots; s++) {
        if (d.fork[s]) ptr[s] = old[d.copy_from[s]];
      }
      std::array<std::array<uint32_t, kLevels>, kSlots> old_expect = expect;
      for (int i = 0; i < kSlots; i++) {
        active[i] = pending_surv[i].active;
        if (active[i]) expect[i] = old_expect[pending_surv[i].source];
      }
      slot = d.new_slot;
    }
    if (written && level < kLevels) {
      for (int s = 0; s < kSlots; s++) {
        ptr[s][level] = s;
        data[s][level] = next_tag++;
      }
      for (int p = 0; p < kSlots; p++) expect[p][level] = data[slot[p]][level];
    }
    pending = surv_valid && !all_frozen;
    pending_surv = surv;
  }

  // Active count after any decision still in flight
  int live_count() const {
    int n = 0;
    const std::array<bool, kSlots>* act = &active;
    std::array<bool, kSlots> next{};
    if (pending) {
      for (int i = 0; i < kSlots; i++) next[i] = pending_surv[i].active;
      act = &next;
    }
    for (int i = 0; i < kSlots; i++) n += (*act)[i] ? 1 : 0;
    return n;
  }
};

// ============================================================================
// Stimulus
// ============================================================================

class Stimulus {
 public:
  Stimulus(uint64_t seed, int l_size, int m_size) : gen_(seed), l_(l_size), m_(m_size) {}

  bool chance(unsigned pct) { return gen_() % 100 < pct; }
  int below(int n) { return n > 0 ? static_cast<int>(gen_() % static_cast<uint64_t>(n)) : 0; }

  // Survivors of a symbol with an information bit, as pruning would rank
  // them: a random set of distinct (source, hypothesis) pairs in random order.
  SurvList decision(int live) {
    int hyps = 1 << m_;
    std::vector<std::pair<int, int>> pool;
    for (int p = 0; p < live; p++) {
      for (int h = 0; h < hyps; h++) pool.emplace_back(p, h);
    }
    std::shuffle(pool.begin(), pool.end(), gen_);
    int count = 1 + below(std::min<int>(l_, static_cast<int>(pool.size())));
    if (chance(40)) count = std::min<int>(l_, static_cast<int>(pool.size()));
    SurvList s{};
    for (int i = 0; i < kSlots; i++) {
      if (i < count) {
        s[i] = {true, pool[i].first, pool[i].second};
      } else {
        s[i] = {false, below(kSlots), below(16)};
      }
    }
    return s;
  }

  SurvList frozen(int live) {
    SurvList s{};
    for (int i = 0; i < kSlots; i++) s[i] = {i < live, i, 0};
    return s;
  }

 private:
  std::mt19937_64 gen_;
  int l_;
  int m_;
};

// ============================================================================
// Port access
// ============================================================================

template <size_t N>
uint32_t wide_bits(const VlWide<N>& w, int lsb, int width) {
  uint32_t v = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    v |= ((w[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return v;
}

int dut_slot(const Vcfy_ptr& dut, int p) {
  return static_cast<int>((dut.slot_of_pos_o >> (p * kSlotW)) & kSlotMask);
}

int dut_ptr(const Vcfy_ptr& dut, int s, int l) {
  return static_cast<int>(wide_bits(dut.rd_ptr_o, (s * kLevels + l) * kSlotW, kSlotW));
}

uint64_t pack(const SurvList& surv) {
  uint64_t v = 0;
  for (int i = 0; i < kSlots; i++) {
    uint64_t e = (surv[i].active ? 1u << (kEntryW - 1) : 0u) |
                 (static_cast<unsigned>(surv[i].source) << 4) |
                 static_cast<unsigned>(surv[i].hyp);
    v |= e << (i * kEntryW);
  }
  return v;
}

// ============================================================================
// Run
// ============================================================================

struct Counters {
  uint64_t decisions = 0;
  uint64_t forks = 0;
  uint64_t writes = 0;
  uint64_t starts = 0;
  uint64_t back_to_back = 0;
  uint64_t write_after_decision = 0;
};

bool run(uint64_t seed, int l_size, int m_size, Counters& count) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->randReset(2);
  ctx->randSeed(static_cast<int>(seed & 0x7fffffff));
  auto dut = std::make_unique<Vcfy_ptr>(ctx.get());
  Stimulus stim(seed * 7919 + static_cast<uint64_t>(l_size * 16 + m_size), l_size, m_size);
  Model model;
  uint64_t cycle = 0;
  bool ok = true;

  auto fail = [&](const char* what, int a, int b) {
    if (ok) {
      std::printf("FAIL seed=%" PRIu64 " L=%d M=%d cycle=%" PRIu64 ": %s (%d, %d)\n", seed, l_size,
                  1 << m_size, cycle, what, a, b);
    }
    ok = false;
  };

  // Reset
  dut->clk_i = 0;
  dut->rst_ni = 0;
  dut->cand_start_i = 0;
  dut->surv_valid_i = 0;
  dut->surv_i = 0;
  dut->surv_all_frozen_i = 0;
  dut->level_written_i = 0;
  dut->level_written_level_i = 0;
  dut->eval();
  for (int i = 0; i < 2; i++) {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  }
  dut->rst_ni = 1;
  dut->eval();
  model.restart();

  bool prev_decision = false;
  for (cycle = 0; cycle < kCyclesPerRun && ok; cycle++) {
    // Inputs of this cycle
    bool start = cycle == 0 || stim.chance(1);
    int live = model.live_count();
    bool surv_valid = !start && stim.chance(35);
    bool all_frozen = surv_valid && stim.chance(30);
    SurvList surv = all_frozen ? stim.frozen(live) : stim.decision(live);
    if (!surv_valid && stim.chance(50)) surv = SurvList{};
    bool written = !start && stim.chance(35);
    int level = stim.chance(5) ? kLevels + stim.below(16 - kLevels) : stim.below(kLevels);

    dut->cand_start_i = start;
    dut->surv_valid_i = surv_valid;
    dut->surv_all_frozen_i = all_frozen;
    dut->surv_i = pack(surv);
    dut->level_written_i = written;
    dut->level_written_level_i = static_cast<uint8_t>(level);
    dut->eval();

    // Decision being applied in this cycle, as seen by the partial sums
    if (model.pending && !start) {
      Decision d = decide(model.slot, model.pending_surv);
      if (!dut->apply_valid_o) fail("apply_valid_o low while a decision is due", 0, 0);
      for (int s = 0; s < kSlots; s++) {
        int src = static_cast<int>((dut->apply_source_o >> (s * kSlotW)) & kSlotMask);
        int hyp = static_cast<int>((dut->apply_hyp_o >> (s * 4)) & 15u);
        bool act = (dut->apply_active_o >> s) & 1u;
        if (act != d.active[s]) fail("apply_active_o", s, act);
        if (d.active[s] && src != d.copy_from[s]) fail("apply_source_o", s, src);
        if (d.active[s] && hyp != d.hyp[s]) fail("apply_hyp_o", s, hyp);
        if (d.fork[s]) count.forks++;
      }
    } else if (dut->apply_valid_o && !start) {
      fail("apply_valid_o without a decision", 0, 0);
    }
    if (written && prev_decision) count.write_after_decision++;
    if (surv_valid && !all_frozen && model.pending) count.back_to_back++;
    prev_decision = surv_valid && !all_frozen;
    count.decisions += (surv_valid && !all_frozen) ? 1 : 0;
    count.writes += written ? 1 : 0;
    count.starts += start ? 1 : 0;

    dut->clk_i = 1;
    dut->eval();
    model.clock(start, surv_valid, all_frozen, surv, written, level);
    dut->clk_i = 0;
    dut->eval();

    // Slot table against the model, and a permutation that keeps the
    // positions below L on the slots below L
    std::array<int, kSlots> seen{};
    for (int p = 0; p < kSlots; p++) {
      int s = dut_slot(*dut, p);
      if (s != model.slot[p]) fail("slot_of_pos differs from the model", p, s);
      seen[s]++;
      if (p < l_size && s >= l_size) fail("position below L on a slot at or above L", p, s);
    }
    for (int s = 0; s < kSlots; s++) {
      if (seen[s] != 1) fail("slot table is not a permutation", s, seen[s]);
    }

    // Read pointers against the model
    for (int s = 0; s < kSlots; s++) {
      for (int l = 0; l < kLevels; l++) {
        int got = dut_ptr(*dut, s, l);
        if (got != model.ptr[s][l]) fail("rd_ptr differs from the model", s * 100 + l, got);
      }
    }

    // Every live path reads its own data through the design's own tables
    for (int p = 0; p < kSlots; p++) {
      if (!model.active[p]) continue;
      int s = dut_slot(*dut, p);
      for (int l = 0; l < kLevels; l++) {
        int from = dut_ptr(*dut, s, l);
        if (model.data[from][l] != model.expect[p][l]) fail("path reads data of another path", p, l);
      }
    }

    // No live path lost or duplicated
    std::array<int, kSlots> owners{};
    for (int p = 0; p < kSlots; p++) {
      if (model.active[p]) owners[dut_slot(*dut, p)]++;
    }
    for (int s = 0; s < kSlots; s++) {
      if (owners[s] > 1) fail("two live paths share a slot", s, owners[s]);
    }
  }

  dut->final();
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
  }
  std::printf("SEED=%" PRIu64 "\n", seed);

  Counters count;
  bool ok = true;
  const int m_logs[] = {0, 1, 2};
  for (int l_size = 1; l_size <= kSlots; l_size *= 2) {
    for (int m_log : m_logs) {
      ok = run(seed, l_size, m_log, count) && ok;
    }
  }

  std::printf("decisions %" PRIu64 ", forks %" PRIu64 ", level writes %" PRIu64
              ", starts %" PRIu64 ", back-to-back %" PRIu64 ", write after decision %" PRIu64
              "\n",
              count.decisions, count.forks, count.writes, count.starts, count.back_to_back,
              count.write_after_decision);
  if (count.forks == 0 || count.back_to_back == 0 || count.write_after_decision == 0) {
    std::printf("FAIL coverage: a stimulus class was never produced\n");
    ok = false;
  }
  std::printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
