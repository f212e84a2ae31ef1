// ============================================================================
// tb_node.cpp : fast-node datapath unit testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <numeric>
#include <tuple>
#include <type_traits>
#include <vector>

#include "Vdut.h"
#include "../common/tb_common.h"
#include "verilated.h"

namespace {

// ============================================================================
// Sizes
// ============================================================================

#ifdef CFY_REDUCED
constexpr int kLog2Lmax = 2;
constexpr int kLanes = 64;
constexpr int kLog2Nmax = 8;
#else
constexpr int kLog2Lmax = 3;
constexpr int kLanes = 128;
constexpr int kLog2Nmax = 10;
#endif
constexpr int kLmax = 1 << kLog2Lmax;
constexpr int kSlotW = kLog2Lmax;
constexpr int kHypW = 4;
constexpr int kMsgW = 8;
constexpr int kPmW = 12;
constexpr int kCostW = 9;
constexpr int kPmMax = 4095;
constexpr int kCostMax = 511;
constexpr int kMsgMax = 127;
constexpr uint64_t kWatchdog = 200;

enum Kind { kRate0 = 1, kRate1 = 2, kRep = 3, kSpc = 4 };

// Cycles from the last capture to the first step, when the staging register
// of the node before does not hold it (Microarchitecture, Sections 6.4 and
// 6.6). The one update of a rate-1 node at L = 1 needs only the hard
// decisions, and a short-path update is held one cycle in its own register.
uint64_t first_step_cycles(int kind, bool short_path, int list) {
  if (short_path) return 4;
  return kind == kRate1 && list == 1 ? 2 : 3;
}

const char* kind_name(int kind) {
  switch (kind) {
    case kRate0: return "rate-0";
    case kRate1: return "rate-1";
    case kRep:   return "REP";
    default:     return "SPC";
  }
}

// ============================================================================
// Wide-port access
// ============================================================================

template <typename T>
uint64_t get_bits(const T& port, int lo, int width) {
  if constexpr (std::is_integral_v<T>) {
    return (static_cast<uint64_t>(port) >> lo) & tb::mask(width);
  } else {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      const int bit = lo + b;
      if ((port[bit / 32] >> (bit % 32)) & 1u) value |= 1ULL << b;
    }
    return value;
  }
}

template <typename T>
void set_bits(T& port, int lo, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t field = tb::mask(width) << lo;
    port = static_cast<T>((static_cast<uint64_t>(port) & ~field) | ((value << lo) & field));
  } else {
    for (int b = 0; b < width; ++b) {
      const int bit = lo + b;
      const uint32_t mask = 1u << (bit % 32);
      if ((value >> b) & 1) {
        port[bit / 32] |= mask;
      } else {
        port[bit / 32] &= ~mask;
      }
    }
  }
}

uint64_t get_narrow(uint64_t port, int lo, int width) { return (port >> lo) & tb::mask(width); }

// ============================================================================
// Reference of the node decoding (Specification, Section 4.9.1)
// ============================================================================

struct Path {
  bool active = false;
  int pm = 0;
  int origin = 0;
  std::vector<int> x;
  int value = 0;  // REP decision
};

struct StartData {
  std::vector<int> hard;
  std::vector<int> mag;
  std::vector<int> order;  // least-reliable positions, ascending (m, i)
  int sum0 = 0;
  int sum1 = 0;
  int parity = 0;
};

enum StepKind { kUpdate, kRepDecision, kSplit };

struct Step {
  StepKind kind = kUpdate;
  std::array<int, kLmax> update{};
  std::array<std::array<int, 2>, kLmax> cost{};
};

class NodeModel {
 public:
  NodeModel(int kind, int nu, int l_log2, const std::vector<std::vector<int>>& messages,
            const std::vector<Path>& paths)
      : kind_(kind), nv_(1 << nu), list_(1 << l_log2), paths_(paths) {
    for (int p = 0; p < kLmax; ++p) {
      StartData d;
      if (paths_[p].active) {
        d.hard.resize(nv_);
        d.mag.resize(nv_);
        for (int e = 0; e < nv_; ++e) {
          const int alpha = messages[p][e];
          d.hard[e] = alpha < 0;
          d.mag[e] = std::abs(alpha);
          if (d.hard[e]) {
            d.sum0 += d.mag[e];
          } else {
            d.sum1 += d.mag[e];
          }
          d.parity ^= d.hard[e];
        }
        d.sum0 = std::min(d.sum0, kPmMax);
        d.sum1 = std::min(d.sum1, kPmMax);
        d.order.resize(nv_);
        std::iota(d.order.begin(), d.order.end(), 0);
        std::stable_sort(d.order.begin(), d.order.end(), [&](int a, int b) {
          return std::make_tuple(d.mag[a], a) < std::make_tuple(d.mag[b], b);
        });
        paths_[p].origin = p;
        paths_[p].x = d.hard;
        if (kind_ == kSpc && d.parity) paths_[p].x[d.order[0]] ^= 1;
      }
      start_.push_back(d);
    }
    if (kind_ == kRate1) {
      splits_ = std::min(list_ - 1, nv_);
    } else if (kind_ == kSpc) {
      splits_ = std::min(list_, nv_) - 1;
    }
    switch (kind_) {
      case kRate0: steps_ = 1; break;
      case kRep:   steps_ = 2; break;
      case kRate1: steps_ = std::max(splits_, 1); break;
      default:     steps_ = splits_ + 1; break;
    }
  }

  int steps() const { return steps_; }
  const std::vector<Path>& paths() const { return paths_; }
  std::vector<Path>& paths() { return paths_; }
  const StartData& start(int p) const { return start_[p]; }

  // Costs of step k for the list as it stands
  Step step(int k) const {
    Step s;
    if (kind_ == kRep && k == 1) {
      s.kind = kRepDecision;
    } else if (k == 0 && !(kind_ == kRate1 && splits_ > 0)) {
      s.kind = kUpdate;
    } else {
      s.kind = kSplit;
    }
    for (int p = 0; p < kLmax; ++p) {
      if (!paths_[p].active) continue;
      const StartData& d = start_[paths_[p].origin];
      const int least = std::min(d.sum0, d.sum1);
      switch (s.kind) {
        case kUpdate:
          if (kind_ == kRate0) {
            s.update[p] = d.sum0;
          } else if (kind_ == kRep) {
            s.update[p] = least;
          } else if (kind_ == kSpc) {
            s.update[p] = d.parity ? d.mag[d.order[0]] : 0;
          }
          break;
        case kRepDecision:
          s.cost[p][0] = std::min(d.sum0 - least, kCostMax);
          s.cost[p][1] = std::min(d.sum1 - least, kCostMax);
          break;
        case kSplit: {
          if (kind_ == kRate1) {
            s.cost[p][1] = d.mag[d.order[k]];
          } else {
            const int i1 = d.order[0];
            const int it = d.order[k];
            const bool same = paths_[p].x[i1] == d.hard[i1];
            s.cost[p][1] = same ? d.mag[it] + d.mag[i1] : d.mag[it] - d.mag[i1];
          }
          break;
        }
      }
    }
    return s;
  }

  // Apply the decision of step k: new position i takes source and hypothesis
  void decide(int k, const std::array<int, kLmax>& source, const std::array<int, kLmax>& hyp,
              const std::array<bool, kLmax>& active) {
    const Step s = step(k);
    std::vector<Path> next(kLmax);
    for (int i = 0; i < kLmax; ++i) {
      if (!active[i]) continue;
      next[i] = paths_[source[i]];
      next[i].active = true;
      if (s.kind == kRepDecision) {
        next[i].value = hyp[i];
      } else if (s.kind == kSplit && hyp[i]) {
        const StartData& d = start_[next[i].origin];
        next[i].x[d.order[k]] ^= 1;
        if (kind_ == kSpc) next[i].x[d.order[0]] ^= 1;
      }
    }
    paths_ = next;
  }

 private:
  int kind_;
  int nv_;
  int list_;
  int splits_ = 0;
  int steps_ = 1;
  std::vector<Path> paths_;
  std::vector<StartData> start_;
};

// u = x F^nu, F = [[1, 0], [1, 1]]
std::vector<int> polar_transform(std::vector<int> v) {
  const int n = static_cast<int>(v.size());
  for (int half = 1; half < n; half <<= 1) {
    for (int a = 0; a < n; ++a) {
      if (!(a & half)) v[a] ^= v[a + half];
    }
  }
  return v;
}

// ============================================================================
// Pruning of cfy_lpn (Specification, Sections 4.4, 4.5 and 4.9.1)
// ============================================================================

struct Pruned {
  std::array<bool, kLmax> active{};
  std::array<int, kLmax> source{};
  std::array<int, kLmax> hyp{};
  std::array<int, kLmax> pm{};
};

Pruned prune(const std::vector<Path>& paths, const Step& s, int q, int list) {
  Pruned out;
  if (s.kind == kUpdate) {
    int least = 1 << 30;
    for (int p = 0; p < kLmax; ++p) {
      if (paths[p].active) least = std::min(least, paths[p].pm + s.update[p]);
    }
    for (int p = 0; p < kLmax; ++p) {
      out.active[p] = paths[p].active;
      out.source[p] = p;
      if (paths[p].active) out.pm[p] = std::min(paths[p].pm + s.update[p] - least, kPmMax);
    }
    return out;
  }
  struct Entry {
    int sum, pos, hyp;
  };
  std::vector<Entry> kept;
  for (int p = 0; p < kLmax; ++p) {
    if (!paths[p].active) continue;
    std::array<Entry, 2> own = {Entry{s.cost[p][0], p, 0}, Entry{s.cost[p][1], p, 1}};
    std::sort(own.begin(), own.end(), [](const Entry& a, const Entry& b) {
      return std::make_tuple(a.sum, a.hyp) < std::make_tuple(b.sum, b.hyp);
    });
    for (int i = 0; i < std::min(q, 2); ++i) {
      kept.push_back({paths[p].pm + own[i].sum, p, own[i].hyp});
    }
  }
  std::sort(kept.begin(), kept.end(), [](const Entry& a, const Entry& b) {
    return std::make_tuple(a.sum, a.pos, a.hyp) < std::make_tuple(b.sum, b.pos, b.hyp);
  });
  const int count = std::min<int>(list, static_cast<int>(kept.size()));
  const int least = kept.front().sum;
  for (int i = 0; i < count; ++i) {
    out.active[i] = true;
    out.source[i] = kept[i].pos;
    out.hyp[i] = kept[i].hyp;
    out.pm[i] = std::min(kept[i].sum - least, kPmMax);
  }
  return out;
}

// ============================================================================
// Testbench
// ============================================================================

struct Options {
  uint64_t nodes = 2000;
  int l_fixed = -1;
  int kind_fixed = 0;
  int lat_max = 8;
  bool real_latency = false;
  bool aborts = false;
  bool report = false;
};

struct Chunk {
  int elem = 0;
  int lane_lo = 0;
  int width_log2 = 0;
  std::vector<int> lanes;
  bool last = false;
};

struct Stats {
  uint64_t nodes[5] = {};
  uint64_t steps = 0;
  uint64_t splits = 0;
  uint64_t saturated = 0;
  uint64_t rep_clipped = 0;
  uint64_t ties = 0;
  uint64_t odd_parity = 0;
  uint64_t aborts = 0;
  uint64_t narrow = 0;
  uint64_t chunks = 0;
  uint64_t first_step_max = 0;
  uint64_t step_gap_max = 0;
  uint64_t step_gap[3] = {};  // steps 1, 2 and more cycles after the survivors before them
  uint64_t behind_update = 0;  // steps sent before the survivors of the update before them
  uint64_t behind_stage = 0;   // first steps held by the staging register of the node before
  // Cycles from the last capture to node_done, by class, log2 L and steps
  uint64_t node_min[5][4][kLmax + 1] = {};
  uint64_t node_max[5][4][kLmax + 1] = {};
  uint64_t node_count[5][4][kLmax + 1] = {};
};

class Bench {
 public:
  Bench(VerilatedContext& ctx, uint64_t seed, const Options& opt)
      : ctx_(ctx), seed(seed), rng_(seed), opt_(opt), dut_(new Vdut{&ctx}) {}

  ~Bench() { dut_->final(); }

  int run();

 private:
  // one clock cycle with the inputs as set
  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    ctx_.timeInc(1);
    ++cycle;
    clear_pulses();
  }

  void clear_pulses() {
    dut_->cand_start_i = 0;
    dut_->node_start_i = 0;
    dut_->cap_valid_i = 0;
    dut_->cap_last_i = 0;
    dut_->surv_valid_i = 0;
    dut_->stage_path_taken_i = 0;
    dut_->stage_crc_taken_i = 0;
    // Fields that only count with their valid carry noise otherwise
    dut_->surv_node_i = rng_.bits(1);
    dut_->surv_active_i = rng_.bits(kLmax);
    dut_->cap_lane_lo_i = rng_.bits(7) & (kLanes - 1);
  }

  void reset() {
    dut_->rst_ni = 0;
    clear_pulses();
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_ni = 1;
    tick();
  }

  void start_candidate();
  void run_node(bool last_of_candidate);
  std::vector<std::vector<int>> make_messages(int nu);
  std::vector<Chunk> make_chunks(int nu, bool whole, const std::vector<std::vector<int>>& messages,
                                 const std::array<int, kLmax>& slot_of_pos);
  void drive_chunk(const Chunk& c);
  void check_step(const NodeModel& model, int k, const Step& expect, bool last_node,
                  int nu_base_symbol);
  void check_stage(const NodeModel& model, int kind, int nu, int level, int base, bool last);
  void drain_stage();

  VerilatedContext& ctx_;

 public:
  uint64_t seed;
  uint64_t cycle = 0;

 private:
  tb::Rng rng_;
  Options opt_;
  std::unique_ptr<Vdut> dut_;
  Stats stats_;

  // candidate
  int l_log2_ = 0;
  int m_log2_ = 0;
  int q_ = 1;
  std::vector<Path> list_;
  // staging drain
  bool stage_pending_ = false;
  uint64_t path_take_at_ = 0;
  uint64_t crc_take_at_ = 0;
};

void Bench::start_candidate() {
  l_log2_ = opt_.l_fixed >= 0 ? opt_.l_fixed : static_cast<int>(rng_.below(kLog2Lmax + 1));
  m_log2_ = static_cast<int>(rng_.below(3));
  q_ = 1 + static_cast<int>(rng_.below(16));
  dut_->cand_start_i = 1;
  dut_->l_log2_i = l_log2_;
  dut_->m_log2_i = m_log2_;
  tick();
  stage_pending_ = false;
  // A list part-way through a codeword: 1 to L active positions with PMs
  // that keep position 0 at the best
  list_.assign(kLmax, Path{});
  const int list = 1 << l_log2_;
  const int active = 1 + static_cast<int>(rng_.below(list));
  for (int p = 0; p < active; ++p) {
    list_[p].active = true;
    list_[p].pm = p == 0 ? 0 : static_cast<int>(rng_.below(rng_.chance(20) ? 4096 : 300));
  }
}

std::vector<std::vector<int>> Bench::make_messages(int nu) {
  const int nv = 1 << nu;
  // Message styles: uniform, small magnitudes (many ties), large (sums
  // saturate), and mostly zero
  const int style = static_cast<int>(rng_.below(4));
  std::vector<std::vector<int>> messages(kLmax, std::vector<int>(nv, 0));
  for (int p = 0; p < kLmax; ++p) {
    for (int e = 0; e < nv; ++e) {
      int value = 0;
      switch (style) {
        case 0: value = static_cast<int>(rng_.below(2 * kMsgMax + 1)) - kMsgMax; break;
        case 1: value = static_cast<int>(rng_.below(7)) - 3; break;
        case 2:
          value = kMsgMax - static_cast<int>(rng_.below(20));
          if (rng_.chance(50)) value = -value;
          break;
        default:
          value = rng_.chance(70) ? 0 : static_cast<int>(rng_.below(2 * kMsgMax + 1)) - kMsgMax;
          break;
      }
      messages[p][e] = value;
    }
  }
  return messages;
}

std::vector<Chunk> Bench::make_chunks(int nu, bool whole,
                                      const std::vector<std::vector<int>>& messages,
                                      const std::array<int, kLmax>& slot_of_pos) {
  const int list = 1 << l_log2_;
  const int wlog2 = __builtin_ctz(kLanes) - l_log2_;
  const int width = 1 << wlog2;
  const int lo_width = std::max(0, nu - 6);
  const int hi_width = std::min(nu, wlog2);
  const int width_log2 =
      whole ? nu : lo_width + static_cast<int>(rng_.below(hi_width - lo_width + 1));
  const int chunk = 1 << width_log2;
  const int count = (1 << nu) / chunk;
  std::vector<Chunk> chunks;
  for (int c = 0; c < count; ++c) {
    Chunk k;
    k.elem = c * chunk;
    k.width_log2 = width_log2;
    // Aligned to the chunk width most of the time, anywhere in the slice otherwise
    const int places = width - chunk + 1;
    if (rng_.chance(70)) {
      k.lane_lo = static_cast<int>(rng_.below(width / chunk)) * chunk;
    } else {
      k.lane_lo = static_cast<int>(rng_.below(places));
    }
    k.last = c == count - 1;
    k.lanes.resize(kLanes);
    for (int j = 0; j < kLanes; ++j) {
      k.lanes[j] = static_cast<int>(rng_.below(2 * kMsgMax + 1)) - kMsgMax;
    }
    for (int p = 0; p < list; ++p) {
      if (!list_[p].active) continue;
      for (int i = 0; i < chunk; ++i) {
        k.lanes[slot_of_pos[p] * width + k.lane_lo + i] = messages[p][k.elem + i];
      }
    }
    chunks.push_back(k);
  }
  if (chunk < width) ++stats_.narrow;
  stats_.chunks += chunks.size();
  return chunks;
}

void Bench::drive_chunk(const Chunk& c) {
  dut_->cap_valid_i = 1;
  dut_->cap_last_i = c.last;
  dut_->cap_elem_i = c.elem;
  dut_->cap_lane_lo_i = c.lane_lo;
  dut_->cap_width_log2_i = c.width_log2;
  for (int j = 0; j < kLanes; ++j) {
    set_bits(dut_->pu_out_i, j * kMsgW, kMsgW, static_cast<uint64_t>(c.lanes[j]) & 0xff);
  }
}

// Staging register: cfy_path and cfy_crc take it after their own delays
void Bench::drain_stage() {
  if (!stage_pending_) return;
  TB_CHECK(dut_->node_busy_o && dut_->stage_valid_o, "staging register dropped before it was taken");
  if (cycle == path_take_at_) dut_->stage_path_taken_i = 1;
  if (cycle == crc_take_at_) dut_->stage_crc_taken_i = 1;
  if (cycle >= path_take_at_ && cycle >= crc_take_at_) stage_pending_ = false;
}

void Bench::run_node(bool last_node) {
  const int list = 1 << l_log2_;
  const int wlog2 = __builtin_ctz(kLanes) - l_log2_;
  const int n_log2 = 5 + static_cast<int>(rng_.below(kLog2Nmax - 4));

  // Kind and size. Rate-1 and SPC nodes fit one slot; rate-0 and REP nodes
  // go up to N/2 over several chunks.
  int kind = opt_.kind_fixed ? opt_.kind_fixed : 1 + static_cast<int>(rng_.below(4));
  int nu = 1;
  if (kind == kRate0 || kind == kRep) {
    nu = 1 + static_cast<int>(rng_.below(n_log2 - 1));
  } else {
    const int least = kind == kSpc ? 2 : 1;
    const int most = std::min(wlog2, n_log2 - 1);
    if (most < least) {
      kind = kRep;
      nu = 1 + static_cast<int>(rng_.below(n_log2 - 1));
    } else {
      nu = least + static_cast<int>(rng_.below(most - least + 1));
    }
  }
  const int level = n_log2 - nu;
  const int base = static_cast<int>(rng_.below((1 << n_log2) >> nu)) << nu;
  ++stats_.nodes[kind];

  // Slot table: a random permutation of the L slots
  std::array<int, kLmax> slot_of_pos{};
  std::iota(slot_of_pos.begin(), slot_of_pos.begin() + list, 0);
  for (int i = list - 1; i > 0; --i) std::swap(slot_of_pos[i], slot_of_pos[rng_.below(i + 1)]);
  for (int i = list; i < kLmax; ++i) slot_of_pos[i] = static_cast<int>(rng_.below(kLmax));

  const auto messages = make_messages(nu);
  NodeModel model(kind, nu, l_log2_, messages, list_);
  for (int p = 0; p < kLmax; ++p) {
    if (!list_[p].active) continue;
    const StartData& d = model.start(p);
    if (d.sum0 == kPmMax || d.sum1 == kPmMax) ++stats_.saturated;
    if (d.parity && kind == kSpc) ++stats_.odd_parity;
    if (kind == kRep && std::abs(d.sum0 - d.sum1) > kCostMax) ++stats_.rep_clipped;
    for (size_t i = 1; i < d.order.size(); ++i) {
      if (d.mag[d.order[i]] == d.mag[d.order[i - 1]] && static_cast<int>(i) <= list) {
        ++stats_.ties;
        break;
      }
    }
  }
  const auto chunks = make_chunks(nu, kind == kRate1 || kind == kSpc, messages, slot_of_pos);

  // Node start, with the first capture
  dut_->node_kind_i = kind;
  dut_->node_level_i = level;
  dut_->node_size_log2_i = nu;
  dut_->node_base_i = base;
  dut_->node_last_i = last_node;
  dut_->slot_of_pos_i = 0;
  dut_->pos_active_i = 0;
  for (int p = 0; p < kLmax; ++p) {
    dut_->slot_of_pos_i |= static_cast<uint64_t>(slot_of_pos[p]) << (p * kSlotW);
    if (list_[p].active) dut_->pos_active_i |= 1u << p;
  }
  bool node_started = false;
  uint64_t capture_from = 0;
  const bool abort_node = opt_.aborts && rng_.chance(10);
  const uint64_t abort_at = cycle + rng_.below(40);

  // Chunks, steps and the staging register of the node before
  size_t next_chunk = 0;
  uint64_t last_capture = 0;
  int sent = 0;
  int updates_out = 0;
  bool decision_out = false;
  bool stage_blocked = false;
  uint64_t release_cycle = 0;
  uint64_t last_progress = cycle;
  struct Release {
    uint64_t at;
    Pruned pruned;
    int step;
    bool all_frozen;
    bool node_end;
  };
  std::deque<Release> releases;
  bool done = false;
  bool started = false;
  const bool zero = kind == kRate0 && !last_node;
  Step expect;
  int symbol = base >> m_log2_;

  while (!done) {
    // outputs of this cycle
    if (dut_->step_valid_o) {
      TB_CHECK(started, "step before the node's last capture");
      TB_CHECK(!stage_pending_, "step beside the staging register of the node before");
      TB_CHECK(!decision_out, "step %d while the survivors of a decision are outstanding", sent);
      TB_CHECK(sent < model.steps(), "%s node sent more than %d steps", kind_name(kind),
               model.steps());
      if (sent == 0 && stage_blocked) {
        ++stats_.behind_stage;
      } else if (sent == 0) {
        TB_CHECK(cycle - last_capture == first_step_cycles(kind, zero, list),
                 "%s node (L %d): first step %" PRIu64 " cycles after the last capture, expected %" PRIu64,
                 kind_name(kind), list, cycle - last_capture, first_step_cycles(kind, zero, list));
        stats_.first_step_max = std::max(stats_.first_step_max, cycle - last_capture);
      } else if (updates_out == 0) {
        TB_CHECK(cycle > release_cycle, "step %d before the release of step %d", sent, sent - 1);
        stats_.step_gap_max = std::max(stats_.step_gap_max, cycle - release_cycle);
        ++stats_.step_gap[std::min<uint64_t>(cycle - release_cycle, 3) - 1];
      } else {
        // A step may follow an update before the update's survivors
        ++stats_.behind_update;
      }
      expect = model.step(sent);
      check_step(model, sent, expect, last_node, symbol);
      // cfy_lpn's part
      Release r;
      r.step = sent;
      r.all_frozen = expect.kind == kUpdate;
      r.node_end = sent + 1 == model.steps();
      r.pruned = prune(model.paths(), expect, q_, list);
      if (expect.kind != kUpdate) {
        model.decide(sent, r.pruned.source, r.pruned.hyp, r.pruned.active);
        ++stats_.splits;
      }
      for (int p = 0; p < kLmax; ++p) model.paths()[p].pm = r.pruned.pm[p];
      uint64_t latency;
      if (opt_.real_latency) {
        static const int kBit[4] = {1, 2, 4, 7};
        latency = expect.kind == kUpdate ? 1 : kBit[l_log2_];
      } else {
        latency = 1 + rng_.below(opt_.lat_max);
      }
      r.at = std::max(cycle + latency, releases.empty() ? 0 : releases.back().at + 1);
      releases.push_back(r);
      if (r.all_frozen) {
        ++updates_out;
      } else {
        decision_out = true;
      }
      ++sent;
      ++stats_.steps;
      last_progress = cycle;
    }
    if (dut_->node_done_o) {
      TB_CHECK(!zero, "node_done of a rate-0 node that does not end the codeword");
      TB_CHECK(!decision_out && updates_out == 0 && sent == model.steps(),
               "node_done before the last step's survivors");
      TB_CHECK(dut_->stage_valid_o && dut_->node_busy_o, "node_done without the staging register");
      check_stage(model, kind, nu, level, base, last_node);
      stage_pending_ = true;
      path_take_at_ = cycle + rng_.below(6);
      crc_take_at_ = rng_.chance(30) ? path_take_at_ : cycle + rng_.below(6);
      const uint64_t took = cycle - last_capture;
      uint64_t& count = stats_.node_count[kind][l_log2_][model.steps()];
      uint64_t& least = stats_.node_min[kind][l_log2_][model.steps()];
      uint64_t& most = stats_.node_max[kind][l_log2_][model.steps()];
      least = count ? std::min(least, took) : took;
      most = count ? std::max(most, took) : took;
      ++count;
      done = true;
    }
    TB_CHECK(!(dut_->stage_valid_o && !dut_->node_busy_o), "node_busy_o low with the staging register full");

    // inputs of this cycle
    if (abort_node && cycle == abort_at && !done) {
      ++stats_.aborts;
      dut_->cand_start_i = 1;
      dut_->l_log2_i = l_log2_;
      tick();
      stage_pending_ = false;
      // Nothing of the node may come out after the candidate start
      for (int i = 0; i < 12; ++i) {
        TB_CHECK(!dut_->step_valid_o && !dut_->node_done_o && !dut_->node_busy_o,
                 "output of an aborted node");
        tick();
      }
      start_candidate();
      return;
    }
    if (!node_started) {
      node_started = true;
      capture_from = cycle + rng_.below(3);
    }
    // A node of the long path may be captured beside the staging register of
    // the node before, and a short-path rate-0 node only once it is taken
    if (cycle >= capture_from && next_chunk < chunks.size() && (!dut_->node_busy_o || !zero) &&
        rng_.chance(80)) {
      if (next_chunk == 0) dut_->node_start_i = 1;
      drive_chunk(chunks[next_chunk]);
      if (chunks[next_chunk].last) {
        last_capture = cycle;
        started = true;
      }
      ++next_chunk;
      last_progress = cycle;
    }
    if (!releases.empty() && releases.front().at == cycle) {
      const Release& r = releases.front();
      dut_->surv_valid_i = 1;
      dut_->surv_node_i = 1;
      dut_->surv_node_end_i = r.node_end;
      dut_->surv_all_frozen_i = r.all_frozen;
      dut_->surv_frozen_i = r.all_frozen ? 0xf : 0xe;
      dut_->surv_symbol_i = symbol;
      dut_->surv_last_i = r.node_end && last_node;
      dut_->surv_active_i = 0;
      dut_->surv_source_i = 0;
      dut_->surv_hyp_i = 0;
      for (int i = 0; i < kLmax; ++i) {
        int source = r.pruned.source[i];
        int hyp = r.pruned.hyp[i];
        // inactive positions carry noise
        if (!r.pruned.active[i] && rng_.chance(50)) {
          source = static_cast<int>(rng_.below(kLmax));
          hyp = static_cast<int>(rng_.below(2));
        }
        if (r.pruned.active[i]) dut_->surv_active_i |= 1u << i;
        dut_->surv_source_i |= static_cast<uint64_t>(source) << (i * kSlotW);
        dut_->surv_hyp_i |= static_cast<uint64_t>(hyp) << (i * kHypW);
      }
      release_cycle = cycle;
      if (r.all_frozen) {
        --updates_out;
      } else {
        decision_out = false;
      }
      // A rate-0 node off the end of the codeword ends with its update's
      // survivors, and writes no staging register. It is listed as 0 steps.
      if (zero && r.node_end) {
        const uint64_t took = cycle - last_capture;
        uint64_t& count = stats_.node_count[kind][l_log2_][0];
        uint64_t& least = stats_.node_min[kind][l_log2_][0];
        uint64_t& most = stats_.node_max[kind][l_log2_][0];
        least = count ? std::min(least, took) : took;
        most = count ? std::max(most, took) : took;
        ++count;
        done = true;
      }
      releases.pop_front();
      last_progress = cycle;
    }
    if (started && sent == 0 && stage_pending_) stage_blocked = true;
    drain_stage();
    TB_CHECK(cycle - last_progress < kWatchdog, "%s node (nu %d, L %d) stalled after %d steps",
             kind_name(kind), nu, list, sent);
    tick();
  }
  if (zero) {
    for (int i = 0; i < 3; ++i) {
      TB_CHECK(!dut_->node_done_o && !dut_->stage_valid_o && !dut_->step_valid_o,
               "output of a rate-0 node after its update");
      tick();
    }
  }

  // The list after the node
  list_ = model.paths();
}

void Bench::check_step(const NodeModel& model, int k, const Step& expect, bool last_node,
                       int symbol) {
  const bool node_end = k + 1 == model.steps();
  TB_CHECK(dut_->step_node_o == 1, "step %d: node flag clear", k);
  TB_CHECK(dut_->step_node_end_o == node_end, "step %d: node_end %d", k, dut_->step_node_end_o);
  TB_CHECK(dut_->step_last_o == (node_end && last_node), "step %d: last %d", k, dut_->step_last_o);
  TB_CHECK(static_cast<int>(dut_->step_symbol_o) == symbol, "step %d: symbol %d, expected %d", k,
           dut_->step_symbol_o, symbol);
  const bool update = expect.kind == kUpdate;
  TB_CHECK(dut_->step_all_frozen_o == update, "step %d: all_frozen %d", k, dut_->step_all_frozen_o);
  TB_CHECK(dut_->step_frozen_o == (update ? 0xfu : 0xeu), "step %d: frozen %x", k,
           dut_->step_frozen_o);
  for (int p = 0; p < kLmax; ++p) {
    if (!model.paths()[p].active) continue;
    const int upd = static_cast<int>(get_bits(dut_->step_upd_cost_o, p * kPmW, kPmW));
    if (update) {
      TB_CHECK(upd == expect.update[p], "step %d position %d: update cost %d, expected %d", k, p,
               upd, expect.update[p]);
    } else {
      for (int h = 0; h < 2; ++h) {
        const int cost = static_cast<int>(get_bits(dut_->step_cost_o, (p * 2 + h) * kCostW, kCostW));
        TB_CHECK(cost == expect.cost[p][h], "step %d position %d: cost %d of hypothesis %d, expected %d",
                 k, p, cost, h, expect.cost[p][h]);
      }
    }
  }
}

void Bench::check_stage(const NodeModel& model, int kind, int nu, int level, int base,
                        bool last) {
  const int nv = 1 << nu;
  TB_CHECK(static_cast<int>(dut_->stage_kind_o) == kind, "stage kind %d", dut_->stage_kind_o);
  TB_CHECK(static_cast<int>(dut_->stage_size_log2_o) == nu, "stage size %d", dut_->stage_size_log2_o);
  TB_CHECK(static_cast<int>(dut_->stage_level_o) == level, "stage level %d", dut_->stage_level_o);
  TB_CHECK(static_cast<int>(dut_->stage_base_o) == base, "stage base %d", dut_->stage_base_o);
  TB_CHECK(dut_->stage_last_o == last, "stage last %d", dut_->stage_last_o);
  for (int p = 0; p < kLmax; ++p) {
    const Path& path = model.paths()[p];
    const bool active = (dut_->stage_active_o >> p) & 1;
    TB_CHECK(active == path.active, "stage position %d: active %d", p, active);
    if (!path.active) continue;
    const int origin = static_cast<int>(get_narrow(dut_->stage_origin_o, p * kSlotW, kSlotW));
    TB_CHECK(origin == path.origin, "stage position %d: origin %d, expected %d", p, origin,
             path.origin);
    std::vector<int> x(kLanes, 0);
    std::vector<int> u(kLanes, 0);
    if (kind == kRate1 || kind == kSpc) {
      const auto ux = polar_transform(path.x);
      int parity = 0;
      for (int e = 0; e < nv; ++e) {
        x[e] = path.x[e];
        u[e] = ux[e];
        parity ^= x[e];
      }
      if (kind == kSpc) TB_CHECK(parity == 0, "reference SPC codeword with odd parity");
    } else if (kind == kRep) {
      x[0] = path.value;
      u[0] = path.value;
    }
    for (int e = 0; e < kLanes; ++e) {
      const int got_x = static_cast<int>(get_bits(dut_->stage_x_o, p * kLanes + e, 1));
      const int got_u = static_cast<int>(get_bits(dut_->stage_u_o, p * kLanes + e, 1));
      TB_CHECK(got_x == x[e], "stage position %d: x[%d] = %d, expected %d (%s, Nv %d, L %d)", p, e,
               got_x, x[e], kind_name(kind), nv, 1 << l_log2_);
      TB_CHECK(got_u == u[e], "stage position %d: u[%d] = %d, expected %d (%s, Nv %d, L %d)", p, e,
               got_u, u[e], kind_name(kind), nv, 1 << l_log2_);
    }
  }
}

int Bench::run() {
  reset();
  start_candidate();
  for (uint64_t n = 0; n < opt_.nodes; ++n) {
    const bool last_node = rng_.chance(15);
    run_node(last_node);
    // A new candidate after some nodes, the staging register drained first
    // unless the node ended the codeword
    if (last_node || rng_.chance(5)) {
      while (stage_pending_) {
        drain_stage();
        tick();
      }
      for (int i = 0; i < 2; ++i) tick();
      TB_CHECK(!dut_->node_busy_o, "node_busy_o high after both units took the staging register");
      start_candidate();
    } else {
      // Gap before the next node start, with the staging register draining
      const int gap = static_cast<int>(rng_.below(4));
      for (int i = 0; i < gap; ++i) {
        drain_stage();
        tick();
      }
    }
  }
  while (stage_pending_) {
    drain_stage();
    tick();
  }
  tick();
  TB_CHECK(!dut_->node_busy_o, "node_busy_o high at the end");

  std::printf("nodes: rate-0 %" PRIu64 ", rate-1 %" PRIu64 ", REP %" PRIu64 ", SPC %" PRIu64
              "; steps %" PRIu64 ", decisions %" PRIu64 ", chunks %" PRIu64 "\n",
              stats_.nodes[kRate0], stats_.nodes[kRate1], stats_.nodes[kRep], stats_.nodes[kSpc],
              stats_.steps, stats_.splits, stats_.chunks);
  std::printf("saturated sums %" PRIu64 ", REP costs clipped %" PRIu64 ", ties %" PRIu64
              ", odd SPC parity %" PRIu64 ", narrow chunks %" PRIu64 ", aborts %" PRIu64 "\n",
              stats_.saturated, stats_.rep_clipped, stats_.ties, stats_.odd_parity, stats_.narrow,
              stats_.aborts);
  std::printf("first step at most %" PRIu64 " cycles after the last capture, a later step at most %"
              PRIu64 " after the survivors (1: %" PRIu64 ", 2: %" PRIu64 ", more: %" PRIu64
              "), %" PRIu64 " behind an update, %" PRIu64 " first steps held by a staging register\n",
              stats_.first_step_max, stats_.step_gap_max, stats_.step_gap[0], stats_.step_gap[1],
              stats_.step_gap[2], stats_.behind_update, stats_.behind_stage);
  if (opt_.report) {
    std::printf("cycles from the last capture to node_done, or to the survivors of a rate-0 node "
                "off the end of the codeword, listed with 0 steps (class, L, steps: least, most, nodes)\n");
    for (int kind = 1; kind <= 4; ++kind) {
      for (int l = 0; l <= kLog2Lmax; ++l) {
        for (int steps = 0; steps <= kLmax; ++steps) {
          if (!stats_.node_count[kind][l][steps]) continue;
          std::printf("  %-6s L=%d steps=%d: %" PRIu64 ", %" PRIu64 ", %" PRIu64 "\n", kind_name(kind),
                      1 << l, steps, stats_.node_min[kind][l][steps],
                      stats_.node_max[kind][l][steps], stats_.node_count[kind][l][steps]);
        }
      }
    }
  }
  std::printf("PASS (%" PRIu64 " cycles, SEED=%" PRIu64 ")\n", cycle, seed);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  Options opt;
  opt.nodes = tb::plusarg_u64(*ctx, "nodes", opt.nodes);
  opt.l_fixed = static_cast<int>(tb::plusarg_u64(*ctx, "l_log2", static_cast<uint64_t>(-1)));
  opt.kind_fixed = static_cast<int>(tb::plusarg_u64(*ctx, "kind", 0));
  opt.lat_max = static_cast<int>(tb::plusarg_u64(*ctx, "lat_max", opt.lat_max));
  opt.real_latency = tb::plusarg_u64(*ctx, "real_latency", 0) != 0;
  opt.aborts = tb::plusarg_u64(*ctx, "aborts", 0) != 0;
  opt.report = tb::plusarg_u64(*ctx, "report", 0) != 0;
  Bench bench(*ctx, seed, opt);
  return bench.run();
}
