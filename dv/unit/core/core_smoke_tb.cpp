// ============================================================================
// core_smoke_tb.cpp : decode-core datapath check against direct SC
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcore_smoke_top.h"
#include "cfy_fit.h"
#include "verilated.h"

namespace {

// ============================================================================
// Bit access on wide ports
// ============================================================================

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

template <typename W>
uint32_t get_bits(const W& word, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= ((word[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

// ============================================================================
// Reference arithmetic
// ============================================================================

constexpr int kLmax = 8;
constexpr int kLevels = 11;
constexpr int kLanes = 128;

int sat127(int v) { return v > 127 ? 127 : (v < -127 ? -127 : v); }

int f_node(int a, int b) {
  int m = std::min(std::abs(a), std::abs(b));
  return ((a < 0) != (b < 0)) ? -m : m;
}

std::vector<int> encode(const std::vector<int>& u, int start, int size) {
  std::vector<int> x(u.begin() + start, u.begin() + start + size);
  for (int h = 1; h < size; h *= 2) {
    for (int i = 0; i < size; i++) {
      if ((i & h) == 0) x[i] ^= x[i + h];
    }
  }
  return x;
}

// Leaf messages of symbol s along a path with decided bits u
std::vector<int> leaf_llrs(const std::vector<int>& y, const std::vector<int>& u, int n, int m,
                           int s) {
  int N = 1 << n;
  int M = 1 << m;
  std::vector<int> vec = y;
  for (int lvl = 1; lvl <= n - m; lvl++) {
    int S = N >> lvl;
    int j = (s * M) >> (n - lvl);
    std::vector<int> child(S);
    if ((j & 1) == 0) {
      for (int i = 0; i < S; i++) child[i] = f_node(vec[i], vec[i + S]);
    } else {
      std::vector<int> beta = encode(u, (j - 1) * S, S);
      for (int i = 0; i < S; i++) {
        int v = beta[i] ? vec[i + S] - vec[i] : vec[i + S] + vec[i];
        child[i] = (lvl >= 2) ? sat127(v) : v;
      }
    }
    vec.swap(child);
  }
  return vec;
}

int symbol_cost(const std::vector<int>& lambda, int m, int h) {
  int M = 1 << m;
  std::vector<int> u(M);
  for (int j = 0; j < M; j++) u[j] = (h >> j) & 1;
  std::vector<int> x = encode(u, 0, M);
  int cost = 0;
  for (int k = 0; k < M; k++) {
    int hard = lambda[k] < 0 ? 1 : 0;
    if (x[k] != hard) cost += std::abs(lambda[k]);
  }
  return cost;
}

// ============================================================================
// Fast nodes
// ============================================================================

enum NodeClass { kMixed = 0, kRate0 = 1, kRate1 = 2, kRep = 3, kSpc = 4 };

struct NodeRef {
  int first = 0;  // u index a
  int size = 0;   // Nv
  int level = 0;
  int cls = kMixed;
};

// Class of u_first .. u_first+size-1 by its frozen bits
int classify(const std::vector<int>& frozen, int first, int size) {
  int count = 0;
  for (int i = 0; i < size; i++) count += frozen[first + i];
  if (count == size) return kRate0;
  if (count == 0) return kRate1;
  if (count == size - 1 && !frozen[first + size - 1]) return kRep;
  if (size >= 4 && count == 1 && frozen[first]) return kSpc;
  return kMixed;
}

// Whether the walk decodes the node fast
bool node_fits(int cls, int first, int size, int n, int l, int m, int fast) {
  return cfy::fast_node_taken(static_cast<cfy::NodeClass>(cls), first, size, 1 << n, 1 << l, 1 << m, kLanes,
                              static_cast<uint8_t>(fast));
}

// The walk from the root, stopping at every fast node
void fast_walk(const std::vector<int>& frozen, int n, int l, int m, int fast, int level, int first,
               std::vector<NodeRef>* nodes) {
  int size = (1 << n) >> level;
  if (size <= (1 << m)) return;
  if (level >= 1) {
    int cls = classify(frozen, first, size);
    if (node_fits(cls, first, size, n, l, m, fast)) {
      nodes->push_back({first, size, level, cls});
      return;
    }
  }
  fast_walk(frozen, n, l, m, fast, level + 1, first, nodes);
  fast_walk(frozen, n, l, m, fast, level + 1, first + size / 2, nodes);
}

// Messages of the node of the given level that holds position first, along
// a path with decided bits u
std::vector<int> node_llrs(const std::vector<int>& y, const std::vector<int>& u, int n, int level,
                           int first) {
  int N = 1 << n;
  std::vector<int> vec = y;
  for (int lvl = 1; lvl <= level; lvl++) {
    int S = N >> lvl;
    int j = first >> (n - lvl);
    std::vector<int> child(S);
    if ((j & 1) == 0) {
      for (int i = 0; i < S; i++) child[i] = f_node(vec[i], vec[i + S]);
    } else {
      std::vector<int> beta = encode(u, (j - 1) * S, S);
      for (int i = 0; i < S; i++) {
        int v = beta[i] ? vec[i + S] - vec[i] : vec[i + S] + vec[i];
        child[i] = (lvl >= 2) ? sat127(v) : v;
      }
    }
    vec.swap(child);
  }
  return vec;
}

// ============================================================================
// Candidate description
// ============================================================================

enum class Event { kNone, kAbort, kEarlyTerm, kReset };

struct Candidate {
  int n = 5;
  int l = 0;
  int m = 0;
  int tag = 0;
  int table_status = 0;
  int bank_status = 0;
  bool table_loaded = true;
  Event event = Event::kNone;
  int event_symbol = 0;
  int fast = 0;
  std::vector<int> y;
  std::vector<int> frozen;
};

struct Survivor {
  int active;
  int source;
  int hyp;
};

struct PendingSurv {
  uint64_t cycle;
  int symbol;
  bool all_frozen;
  bool last;
  std::vector<Survivor> surv;
  bool early_term;
  // fast-node step: an all-frozen update or a one-bit decision, the last
  // with node_end
  bool node = false;
  bool node_end = false;
  bool zero = false;  // update of a rate-0 node that does not end the codeword
  int split = -1;     // node element flipped by decision 1, -1 for REP
};

// ============================================================================
// Testbench
// ============================================================================

class Bench {
 public:
  Bench(uint64_t seed) : rng_(seed), top_(new Vcore_smoke_top) {}

  // Fixed cost-to-survivor latency and no path stalls, for cycle counts
  void set_timing(int latency) { fixed_latency_ = latency; }

  int failures() const { return failures_; }
  size_t last_nodes() const { return nodes_.size(); }

  // A rate-0 node that does not end the codeword takes the short path
  bool zero_node(const NodeRef& nr) const { return nr.cls == kRate0 && nr.first + nr.size != N_; }

  // Cycles from a node's first capture to node_done, by class
  void print_node_cycles() const {
    static const char* names[] = {"mixed", "rate-0", "rate-1", "REP", "SPC"};
    for (int c = 1; c <= 4; c++) {
      if (node_count_[c] == 0) continue;
      std::printf("  perf %s nodes: %llu, %.1f cycles from the first capture to node_done, "
                  "sizes %d to %d\n",
                  names[c], (unsigned long long)node_count_[c],
                  double(node_cycles_[c]) / double(node_count_[c]), node_min_size_[c],
                  node_max_size_[c]);
    }
#ifdef CORE_SMOKE_NODE
    std::printf("  perf first step of a node: at most %llu cycles after the last capture\n",
                (unsigned long long)first_step_worst_);
#endif
  }

  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) tick_raw();
    top_->rst_ni = 1;
    tick_raw();
  }

  bool run(const Candidate& cand, int* cycles_out, int* end_kind_out) {
    cand_ = cand;
    N_ = 1 << cand.n;
    L_ = 1 << cand.l;
    M_ = 1 << cand.m;
    nsym_ = N_ >> cand.m;
    W_ = kLanes / L_;
    setup_path();
    setup_nodes();
    bool bank_sent = false;
    bool table_sent = false;
    bool started = false;
    bool ended = false;
    int frozen_pulses = 0;
    int cost_count = 0;
    std::deque<PendingSurv> lpn_queue;
    uint64_t last_emit = 0;
    bool psum_pending = false;
    bool psum_pre = false;
    int psum_level = 0;
    int psum_base = 0;
    bool l1_pending = false;
    int l1_lo_base = 0;
    int l1_hi_base = 0;
    bool sym_pending = false;
    int sym_symbol = 0;
    uint64_t limit = cycle_ + 200000;

    bool reset_now = false;
    while (!ended) {
      if (reset_now) {
        // Reset in mid-decode: every model returns to idle with the design
        top_->rst_ni = 0;
        clear_inputs();
        for (int i = 0; i < 3; i++) tick_raw();
        top_->rst_ni = 1;
        tick_raw();
        events_.clear();
        setup_nodes();
        pcms_left = -1;
        *cycles_out = 0;
        *end_kind_out = -1;
        return failures_ == 0;
      }
      if (cycle_ > limit) {
        fail("watchdog expired");
        return false;
      }
      apply_events();

      // ------------------------------------------------------------ inputs
      clear_inputs();
      top_->bank_valid_i = !bank_sent;
      top_->table_valid_i = !table_sent;
      top_->bank_id_i = cand.tag & 1;
      top_->bank_status_i = cand.bank_status;
      top_->table_half_i = (cand.tag >> 1) & 1;
      top_->table_loaded_i = cand.table_loaded;
      top_->table_status_i = cand.table_status;
      top_->n_log2_i = cand.n;
      top_->l_log2_i = cand.l;
      top_->m_log2_i = cand.m;
      top_->tag_i = cand.tag;
      top_->path_ready_i = fixed_latency_ > 0 || (rng_() % 4) != 0;

      if (pcms_left > 0 && pcms_delay == 0) {
        top_->l1_wr_valid_i = 1;
        top_->l1_wr_base_i = pcms_base;
        for (int p = 0; p < 16; p++) {
          int i = pcms_base + p;
          int a = pcms_y[i];
          int b = pcms_y[i + pcms_y.size() / 2];
          set_bits(top_->l1_wr_f_i, p * 7, 7, uint32_t(f_node(a, b)) & 0x7f);
          set_bits(top_->l1_wr_g0_i, p * 7, 7, uint32_t(b + a) & 0x7f);
          set_bits(top_->l1_wr_g1_i, p * 7, 7, uint32_t(b - a) & 0x7f);
        }
      }
      if (pcms_left == 0 && pcms_delay == 0) top_->pcms_done_i = 1;

      if (sym_pending) {
        int frozen = 0;
        for (int j = 0; j < M_; j++) frozen |= cand.frozen[sym_symbol * M_ + j] << j;
        top_->sym_frozen_i = frozen;
        top_->sym_all_frozen_i = (frozen == (1 << M_) - 1);
        if (cand.fast) drive_node_lookup(sym_symbol);
      }

#ifdef CORE_SMOKE_NODE
      // node_done is a register output. The node's partial sums are written
      // in its cycle, and a look-up of the cycle before selects its lanes
      // beside the write, so the node is taken before the lanes are driven.
      if (top_->node_done_o) on_node_done();
#endif
      if (psum_pending) drive_psum(top_->psum_lanes_i, psum_level, psum_base, psum_pre);
      if (l1_pending) {
        drive_psum(top_->psum_l1_lo_i, 1, l1_lo_base);
        drive_psum(top_->psum_l1_hi_i, 1, l1_hi_base);
      }
      drive_rd_ptr();
      drive_apply();

      PendingSurv* emit = nullptr;
      if (!lpn_queue.empty() && lpn_queue.front().cycle <= cycle_) {
        emit = &lpn_queue.front();
        if (emit->surv.empty()) choose_survivors(emit);
        top_->surv_valid_i = 1;
        uint32_t active = 0, source = 0, hyp = 0;
        for (int p = 0; p < kLmax; p++) {
          active |= uint32_t(emit->surv[p].active) << p;
          source |= uint32_t(emit->surv[p].source) << (3 * p);
          hyp |= uint32_t(emit->surv[p].hyp) << (4 * p);
        }
        top_->surv_active_i = active;
        top_->surv_source_i = source;
        top_->surv_hyp_i = hyp;
        top_->surv_symbol_i = emit->symbol;
        top_->surv_all_frozen_i = emit->all_frozen;
        top_->surv_last_i = emit->last;
        top_->surv_node_i = emit->node;
        top_->surv_node_end_i = emit->node_end;
        top_->early_term_i = emit->early_term;
      }
#ifndef CORE_SMOKE_NODE
      // cfy_node writes the staging register in the cycle after the last
      // survivors, and node_done follows, as the scheduler counts on
      if (emit && emit->node_end && !emit->zero) {
        node_done_at_ = cycle_ + 2;
        start_busy();
      }
#endif
      drive_node_flags();
      if (cand.event == Event::kAbort && started && abort_symbol_reached_) {
        top_->abort_valid_i = 1;
        top_->abort_tag_i = cand.tag;
      }

      // --------------------------------------------------------- evaluate
      top_->clk_i = 0;
      top_->eval();

      if (top_->bank_ready_o) bank_sent = true;
      if (top_->table_ready_o) table_sent = true;
      if (top_->pcms_start_o) {
        if (top_->pcms_start_n_log2_o != cand.n) fail("pcms size");
        pcms_left = N_ / 32;
        pcms_base = 0;
        pcms_y = cand.y;
        pcms_delay = 2;
      } else if (pcms_delay > 0) {
        pcms_delay--;
      } else if (pcms_left > 0) {
        pcms_left--;
        pcms_base += 16;
        if (pcms_left == 0) pcms_delay = 3;
      } else if (pcms_left == 0) {
        pcms_left = -1;
      }

      if (top_->cand_start_o) {
        if (!top_->path_ready_i) fail("start without path ready");
        if (top_->cfg_n_log2_o != cand.n || top_->cfg_l_log2_o != cand.l ||
            top_->cfg_m_log2_o != cand.m || top_->cfg_tag_o != cand.tag) {
          fail("core configuration");
        }
        started = true;
      }
      sym_pending = top_->sym_req_valid_o;
      sym_symbol = top_->sym_req_symbol_o;
      psum_pending = top_->psum_req_valid_o;
      psum_pre = top_->op_pre_o;
      if (top_->ahead_valid_o) ahead_count_++;
      if (psum_pending && (top_->psum_req_base_o % 16) != 0) fail("unaligned partial-sum base");
      psum_level = top_->psum_req_level_o;
      psum_base = top_->psum_req_base_o;
      l1_pending = top_->psum_l1_req_valid_o;
      if (l1_pending && (top_->psum_l1_lo_base_o % 16 != 0 || top_->psum_l1_hi_base_o % 16 != 0)) {
        fail("unaligned level-1 partial-sum base");
      }
      l1_lo_base = top_->psum_l1_lo_base_o;
      l1_hi_base = top_->psum_l1_hi_base_o;
      if (top_->level_written_o) {
        int lvl = top_->level_written_level_o;
        schedule(1, [this, lvl]() {
          for (int s = 0; s < kLmax; s++) rd_ptr_[s][lvl] = s;
        });
      }
      if (top_->frozen_valid_o) {
        int s = top_->frozen_symbol_o;
        frozen_pulses++;
        if (!all_frozen(s)) fail("frozen pulse on symbol " + std::to_string(s));
        int k = node_of_symbol_[s];
        if (k >= 0 && !(zero_node(nodes_[k]) && nodes_[k].first == s * M_)) {
          fail("frozen pulse inside a node, symbol " + std::to_string(s));
        }
        // A rate-0 node off the end of the codeword takes its partial sums
        // from a frozen pulse of its first symbol
        int span = k >= 0 ? nodes_[k].size : M_;
        schedule(2, [this, span]() { decided_ += span; });
      }
      if (top_->cap_valid_o) {
        on_capture(&lpn_queue, &last_emit, &reset_now);
      }
#ifdef CORE_SMOKE_NODE
      if (top_->step_valid_o) on_step(&lpn_queue, &last_emit);
#endif
      if (top_->cost_valid_o) {
        int s = top_->cost_symbol_o;
        if (cost_count >= int(walked_.size()) || s != walked_[cost_count]) fail("cost order");
        cost_count++;
        if (cand.event == Event::kAbort && s >= cand.event_symbol) abort_symbol_reached_ = true;
        if (cand.event == Event::kReset && s >= cand.event_symbol) reset_now = true;
        check_costs(s);
        PendingSurv ps;
        ps.symbol = s;
        ps.all_frozen = top_->cost_all_frozen_o;
        ps.last = top_->cost_last_o;
        if (ps.all_frozen != all_frozen(s)) fail("all-frozen flag");
        if (ps.last != (s == nsym_ - 1)) fail("last flag");
        ps.early_term = cand.event == Event::kEarlyTerm && !et_fired_ && s >= cand.event_symbol;
        et_fired_ = et_fired_ || ps.early_term;
#ifdef CORE_SMOKE_NODE
        // cfy_node counts on an all-frozen symbol's survivors coming one
        // cycle after its costs, as cfy_lpn releases them, so that they
        // never meet a node step in flight
        uint64_t at = cycle_ + (ps.all_frozen ? 1
                                : fixed_latency_ > 0 ? fixed_latency_ : 2 + rng_() % 5);
#else
        uint64_t at = cycle_ + (fixed_latency_ > 0 ? fixed_latency_ : 2 + rng_() % 5);
#endif
        if (at <= last_emit) at = last_emit + 1;
        last_emit = at;
        ps.cycle = at;
        lpn_queue.push_back(ps);
      }
      if (emit && emit->node) {
        node_emitted(*emit);
        lpn_queue.pop_front();
      } else if (emit) {
        if (!emit->all_frozen) {
          PendingSurv copy = *emit;
          schedule(1, [this, copy]() { apply_next_ = copy; apply_now_ = true; });
          schedule(2, [this, copy]() { apply_survivors(copy); });
        }
        lpn_queue.pop_front();
      }
      if (top_->end_valid_o) {
        ended = true;
        *cycles_out = top_->cycles_o;
        *end_kind_out = top_->end_kind_o;
        check_end(cost_count, frozen_pulses);
      }

      // ------------------------------------------------------------ clock
      top_->clk_i = 1;
      top_->eval();
      cycle_++;
    }
    // Let late survivors of a stopped candidate drain
    for (int i = 0; i < 4; i++) {
      clear_inputs();
      tick_raw();
    }
    return failures_ == 0;
  }

 private:
  void clear_inputs() {
    top_->bank_valid_i = 0;
    top_->table_valid_i = 0;
    top_->abort_valid_i = 0;
    top_->pcms_done_i = 0;
    top_->l1_wr_valid_i = 0;
    top_->sym_frozen_i = 0;
    top_->sym_all_frozen_i = 0;
    top_->surv_valid_i = 0;
    top_->surv_all_frozen_i = 0;
    top_->surv_last_i = 0;
    top_->early_term_i = 0;
    top_->path_ready_i = 1;
    top_->sym_node_fast_i = 0;
    top_->sym_node_class_i = 0;
    top_->surv_node_i = 0;
    top_->surv_node_end_i = 0;
    top_->pos_active_i = 1;
    top_->stage_path_taken_i = 0;
    top_->stage_crc_taken_i = 0;
    top_->node_done_i = 0;
    top_->node_psum_done_i = 0;
    top_->node_busy_i = 0;
    top_->surv_node_i = 0;
    top_->surv_node_end_i = 0;
    for (int w = 0; w < 4; w++) {
      top_->psum_lanes_i[w] = 0;
      top_->psum_l1_lo_i[w] = 0;
      top_->psum_l1_hi_i[w] = 0;
    }
  }

  void tick_raw() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void fail(const std::string& what) {
    if (failures_ < 20) {
      std::printf("FAIL cycle %llu N=%d L=%d M=%d: %s\n", (unsigned long long)cycle_, N_, L_, M_,
                  what.c_str());
    }
    failures_++;
  }

  bool all_frozen(int s) const {
    for (int j = 0; j < M_; j++) {
      if (!cand_.frozen[s * M_ + j]) return false;
    }
    return true;
  }


  // ------------------------------------------------------------ fast nodes
  void setup_nodes() {
    nodes_.clear();
    if (cand_.fast) fast_walk(cand_.frozen, cand_.n, cand_.l, cand_.m, cand_.fast, 0, 0, &nodes_);
    node_of_symbol_.assign(nsym_, -1);
    walked_.clear();
    for (size_t k = 0; k < nodes_.size(); k++) {
      for (int s = nodes_[k].first / M_; s < (nodes_[k].first + nodes_[k].size) / M_; s++) {
        node_of_symbol_[s] = int(k);
      }
    }
    for (int s = 0; s < nsym_; s++) {
      if (node_of_symbol_[s] < 0) walked_.push_back(s);
    }
    node_next_ = 0;
    node_live_ = false;
    node_done_at_ = 0;
    psum_done_at_ = 0;
    busy_from_ = 0;
    busy_until_ = 0;
    et_fired_ = false;
#ifdef CORE_SMOKE_NODE
    path_taken_at_ = 0;
    crc_taken_at_ = 0;
    zero_expect_.clear();
#endif
    for (int p = 0; p < kLmax; p++) node_x_[p].clear();
  }

  // Node look-up as cfy_mask answers it: every level whose node starts at
  // the symbol, is enabled and fits
  void drive_node_lookup(int s) {
    uint32_t bits = 0;
    uint64_t classes = 0;
    for (int level = 1; level < cand_.n; level++) {
      int size = N_ >> level;
      if ((s * M_) % size != 0) continue;
      int cls = classify(cand_.frozen, s * M_, size);
      if (!node_fits(cls, s * M_, size, cand_.n, cand_.l, cand_.m, cand_.fast)) continue;
      bits |= 1u << level;
      classes |= uint64_t(cls) << (3 * level);
    }
    top_->sym_node_fast_i = bits;
    top_->sym_node_class_i = classes;
  }

  void drive_node_flags() {
#ifdef CORE_SMOKE_NODE
    uint32_t active = 0;
    for (int p = 0; p < lpn_active_; p++) active |= 1u << p;
    top_->pos_active_i = active;
    top_->stage_path_taken_i = path_taken_at_ != 0 && cycle_ == path_taken_at_;
    top_->stage_crc_taken_i = crc_taken_at_ != 0 && cycle_ == crc_taken_at_;
#endif
    // cfy_path writes a node's partial sums in the cycle of node_done, so a
    // look-up from the cycle before on sees them, and node_psum_done follows
    if (node_done_at_ != 0 && cycle_ == node_done_at_) {
      top_->node_done_i = 1;
      decided_ += node_.size;
      psum_done_at_ = cycle_ + 1;
      node_count_[node_.cls]++;
      node_cycles_[node_.cls] += cycle_ - node_cap_first_;
      node_min_size_[node_.cls] = std::min(node_min_size_[node_.cls], node_.size);
      node_max_size_[node_.cls] = std::max(node_max_size_[node_.cls], node_.size);
      if (node_steps_ == 0) finish_node();
    }
    if (psum_done_at_ != 0 && cycle_ == psum_done_at_) top_->node_psum_done_i = 1;
    top_->node_busy_i = busy_from_ != 0 && cycle_ >= busy_from_ && cycle_ < busy_until_;
  }

  // Captured chunk: every element of the node exactly once, from the lanes
  // of every active position's slot
  void on_capture(std::deque<PendingSurv>* queue, uint64_t* last_emit, bool* reset_now) {
    if (top_->node_start_o) {
      if (node_live_ || node_next_ >= nodes_.size()) {
        fail("node start without an expected node");
        return;
      }
      node_ = nodes_[node_next_++];
      node_live_ = true;
      node_seen_.assign(node_.size, 0);
      node_cap_first_ = cycle_;
      int size_log2 = 0;
      while ((1 << size_log2) < node_.size) size_log2++;
      bool last = node_.first + node_.size == N_;
      if (int(top_->node_kind_o) != node_.cls || int(top_->node_level_o) != node_.level ||
          int(top_->node_size_log2_o) != size_log2 || int(top_->node_base_o) != node_.first ||
          int(top_->node_last_o) != int(last)) {
        fail("node descriptor at " + std::to_string(node_.first) + ": kind " +
             std::to_string(top_->node_kind_o) + " level " + std::to_string(top_->node_level_o) +
             " base " + std::to_string(top_->node_base_o));
      }
      int first_symbol = node_.first / M_;
      int last_symbol = first_symbol + node_.size / M_ - 1;
      if (cand_.event == Event::kAbort && last_symbol >= cand_.event_symbol) {
        abort_symbol_reached_ = true;
      }
      if (cand_.event == Event::kReset && last_symbol >= cand_.event_symbol) *reset_now = true;
      // Starting codewords: rate-1 any, SPC of even parity, zero otherwise
      for (int p = 0; p < kLmax; p++) {
        node_x_[p].assign(node_.size, 0);
        if (p >= active_ || (node_.cls != kRate1 && node_.cls != kSpc)) continue;
        int parity = 0;
        for (int& b : node_x_[p]) parity ^= (b = rng_() % 2);
        if (node_.cls == kSpc && parity) node_x_[p][0] ^= 1;
      }
      node_least_ = rng_() % node_.size;
#ifdef CORE_SMOKE_NODE
      start_reference();
#endif
    }
    if (!node_live_) {
      fail("capture outside a node");
      return;
    }
    int elem = top_->cap_elem_o;
    int lane_lo = top_->cap_lane_lo_o;
    int width = 1 << top_->cap_width_log2_o;
    if (lane_lo + width > W_) fail("capture lanes beyond the slot");
    for (int k = 0; k < width; k++) {
      int e = elem + k;
      if (e >= node_.size) continue;
      if (node_seen_[e]++) fail("node element " + std::to_string(e) + " captured twice");
    }
    if (node_.level == 1) {
      node_pass_caps_++;
    } else {
      for (int p = 0; p < active_; p++) {
        int slot = slot_of_pos_[p];
        std::vector<int> alpha = node_llrs(cand_.y, u_[p], cand_.n, node_.level, node_.first);
        for (int k = 0; k < width; k++) {
          int e = elem + k;
          if (e >= node_.size) continue;
          int got = int(int8_t(get_bits(top_->pu_out_o, (slot * W_ + lane_lo + k) * 8, 8)));
          if (got != alpha[e]) {
            fail("node at " + std::to_string(node_.first) + " element " + std::to_string(e) +
                 " position " + std::to_string(p) + ": captured " + std::to_string(got) +
                 ", expected " + std::to_string(alpha[e]));
            return;
          }
        }
      }
      node_caps_++;
    }
    if (!top_->cap_last_o) return;
    node_cap_last_ = cycle_;
    for (int e = 0; e < node_.size; e++) {
      if (!node_seen_[e]) fail("node element " + std::to_string(e) + " never captured");
    }
#ifdef CORE_SMOKE_NODE
    (void)queue;
    (void)last_emit;
    if (zero_node(node_)) {
      // The update of a short-path node is checked when it is sent, which
      // may be after the next node has started
      ZeroStep z;
      z.symbol = node_.first / M_;
      z.last_symbol = (node_.first + node_.size) / M_ - 1;
      z.checked = node_checked_;
      for (int p = 0; p < kLmax; p++) z.c0[p] = p < active_ ? origins_[p].c0 : 0;
      zero_expect_.push_back(z);
    }
#else
    schedule_steps(queue, last_emit);
#endif
    if (zero_node(node_)) {
      node_count_[node_.cls]++;
      node_cycles_[node_.cls] += cycle_ - node_cap_first_;
      node_min_size_[node_.cls] = std::min(node_min_size_[node_.cls], node_.size);
      node_max_size_[node_.cls] = std::max(node_max_size_[node_.cls], node_.size);
      node_live_ = false;
      nodes_done_++;
    }
  }

  // Steps as cfy_node and cfy_lpn would deliver them: rate-0 one update,
  // REP an update and one decision, rate-1 T splits, SPC the parity update
  // and T splits
  void schedule_steps(std::deque<PendingSurv>* queue, uint64_t* last_emit) {
    std::vector<int> splits;
    bool update = node_.cls != kRate1;
    if (node_.cls == kRep) splits.push_back(-1);
    int t = node_.cls == kRate1 ? std::min(L_ - 1, node_.size)
                                : node_.cls == kSpc ? std::min(L_, node_.size) - 1 : 0;
    std::vector<int> order(node_.size);
    for (int i = 0; i < node_.size; i++) order[i] = i;
    std::shuffle(order.begin(), order.end(), rng_);
    order.erase(std::remove(order.begin(), order.end(), node_least_), order.end());
    for (int i = 0; i < t; i++) splits.push_back(order[i]);
    node_steps_ = int(splits.size()) + (update ? 1 : 0);
    bool last = node_.first + node_.size == N_;
    int first_symbol = node_.first / M_;
    int last_symbol = first_symbol + node_.size / M_ - 1;
    static const int kBitLatency[] = {1, 2, 4, 7};
    uint64_t at = cycle_ + 2;
    bool released = false;
    for (int k = 0; k < node_steps_; k++) {
      PendingSurv ps;
      ps.node = true;
      ps.symbol = first_symbol;
      ps.all_frozen = update && k == 0;
      ps.split = ps.all_frozen ? -1 : splits[k - (update ? 1 : 0)];
      ps.node_end = k == node_steps_ - 1;
      ps.zero = zero_node(node_);
      ps.last = last && ps.node_end;
      ps.early_term = ps.node_end && cand_.event == Event::kEarlyTerm && !et_fired_ &&
                      last_symbol >= cand_.event_symbol;
      et_fired_ = et_fired_ || ps.early_term;
      if (fixed_latency_ > 0) {
        at += ps.all_frozen ? 1 : kBitLatency[cand_.l] + (released ? 1 : 0);
        released = true;
      } else {
        at += 1 + rng_() % 6;
      }
      if (at <= *last_emit) at = *last_emit + 1;
      *last_emit = at;
      ps.cycle = at;
      queue->push_back(ps);
    }
    if (node_steps_ == 0) {
      node_done_at_ = cycle_ + 2 + (fixed_latency_ > 0 ? 0 : rng_() % 3);
      start_busy();
    }
  }

  void start_busy() {
    bool perf = fixed_latency_ > 0;
    psum_done_at_ = node_done_at_ + 1;
    busy_from_ = node_done_at_;
    busy_until_ = node_done_at_ + (perf ? 0 : rng_() % (long_drain() ? 13 : 5));
  }

  // cfy_path and cfy_crc take a staging register within four cycles of
  // node_done, except that of a rate-1 or SPC node of 32 symbols or more or
  // of 128 positions, and the scheduler counts on it
  bool long_drain() const {
    return (node_.cls == kRate1 || node_.cls == kSpc) && (node_.size / M_ >= 32 || node_.size >= 128);
  }

  void node_emitted(const PendingSurv& ps) {
    if (!ps.all_frozen) {
      PendingSurv copy = ps;
      schedule(2, [this, copy]() { apply_survivors(copy); });
    }
#ifdef CORE_SMOKE_NODE
    follow_paths(ps);
#else
    if (!ps.node_end || ps.zero) return;
    schedule(2, [this]() { finish_node(); });
#endif
  }

#ifdef CORE_SMOKE_NODE
  // ------------------------------------------------- against cfy_node itself
  // Reference of Section 4.9.1 of the specification, from the node's
  // messages on every node-start position and the survivors the bench chose
  struct Origin {
    std::vector<int> hard, mag, order;
    int c0 = 0, c1 = 0, parity = 0;
  };
  struct NodePath {
    int origin = 0;
    int moved = 0;
    int rep = 0;
    std::vector<int> x;
  };

  void start_reference() {
    node_checked_ = node_.level != 1;
    node_steps_seen_ = 0;
    node_splits_ = 0;
    int t = node_.cls == kRate1 ? std::min(L_ - 1, node_.size)
                                : node_.cls == kSpc ? std::min(L_, node_.size) - 1 : 0;
    node_kinds_.clear();
    if (node_.cls != kRate1 || t == 0) node_kinds_.push_back('u');
    if (node_.cls == kRep) node_kinds_.push_back('r');
    for (int i = 0; i < t; i++) node_kinds_.push_back('s');
    origins_.assign(kLmax, Origin());
    for (int p = 0; p < kLmax; p++) {
      node_path_[p] = NodePath();
      if (p >= active_) continue;
      Origin& o = origins_[p];
      std::vector<int> alpha = node_llrs(cand_.y, u_[p], cand_.n, node_.level, node_.first);
      o.hard.resize(node_.size);
      o.mag.resize(node_.size);
      o.order.resize(node_.size);
      for (int i = 0; i < node_.size; i++) {
        o.hard[i] = alpha[i] < 0;
        o.mag[i] = std::abs(alpha[i]);
        o.c0 = std::min(4095, o.c0 + o.hard[i] * o.mag[i]);
        o.c1 = std::min(4095, o.c1 + (1 - o.hard[i]) * o.mag[i]);
        o.parity ^= o.hard[i];
        o.order[i] = i;
      }
      std::sort(o.order.begin(), o.order.end(), [&](int a, int b) {
        return o.mag[a] != o.mag[b] ? o.mag[a] < o.mag[b] : a < b;
      });
      NodePath& path = node_path_[p];
      path.origin = p;
      path.x = o.hard;
      if (node_.cls == kSpc && o.parity) {
        path.x[o.order[0]] ^= 1;
        path.moved = 1;
      }
    }
  }

  void on_step(std::deque<PendingSurv>* queue, uint64_t* last_emit) {
    if (!zero_expect_.empty()) {
      on_zero_step(queue, last_emit);
      return;
    }
    if (!node_live_ || node_steps_seen_ >= int(node_kinds_.size())) {
      fail("node step outside a node");
      return;
    }
    if (node_steps_seen_ == 0) {
      first_step_worst_ = std::max(first_step_worst_, cycle_ - node_cap_last_);
    }
    char kind = node_kinds_[node_steps_seen_++];
    bool end = node_steps_seen_ == int(node_kinds_.size());
    bool last = node_.first + node_.size == N_;
    int first_symbol = node_.first / M_;
    int last_symbol = first_symbol + node_.size / M_ - 1;
    if (int(top_->step_all_frozen_o) != (kind == 'u') || int(top_->step_end_o) != int(end) ||
        int(top_->step_last_o) != int(last && end) || int(top_->step_symbol_o) != first_symbol) {
      fail("node at " + std::to_string(node_.first) + " step " +
           std::to_string(node_steps_seen_ - 1) + ": flags");
    }
    if (node_checked_) check_step(kind);
    PendingSurv ps;
    ps.node = true;
    ps.symbol = first_symbol;
    ps.all_frozen = kind == 'u';
    ps.node_end = end;
    ps.last = last && end;
    ps.split = kind == 's' ? -2 : -1;
    ps.early_term = end && cand_.event == Event::kEarlyTerm && !et_fired_ &&
                    last_symbol >= cand_.event_symbol;
    et_fired_ = et_fired_ || ps.early_term;
    static const int kBitLatency[] = {1, 2, 4, 7};
    uint64_t at = cycle_ + (fixed_latency_ > 0 ? (kind == 'u' ? 1 : kBitLatency[cand_.l])
                                               : 1 + rng_() % 6);
    if (at <= *last_emit) at = *last_emit + 1;
    *last_emit = at;
    ps.cycle = at;
    queue->push_back(ps);
  }

  void on_zero_step(std::deque<PendingSurv>* queue, uint64_t* last_emit) {
    ZeroStep z = zero_expect_.front();
    zero_expect_.pop_front();
    if (!top_->step_all_frozen_o || !top_->step_end_o || top_->step_last_o ||
        int(top_->step_symbol_o) != z.symbol) {
      fail("rate-0 node at symbol " + std::to_string(z.symbol) + ": step flags");
    }
    for (int p = 0; p < lpn_active_ && z.checked; p++) {
      int got = int(get_bits(top_->step_upd_cost_o, p * 12, 12));
      if (got != z.c0[p]) {
        fail("rate-0 node at symbol " + std::to_string(z.symbol) + " position " +
             std::to_string(p) + ": update " + std::to_string(got) + ", expected " +
             std::to_string(z.c0[p]));
        break;
      }
    }
    if (z.checked) node_step_checks_++;
    PendingSurv ps;
    ps.node = true;
    ps.zero = true;
    ps.symbol = z.symbol;
    ps.all_frozen = true;
    ps.node_end = true;
    ps.last = false;
    ps.early_term = cand_.event == Event::kEarlyTerm && !et_fired_ &&
                    z.last_symbol >= cand_.event_symbol;
    et_fired_ = et_fired_ || ps.early_term;
    // cfy_lpn releases an update in the cycle after it
    uint64_t at = cycle_ + 1;
    if (at <= *last_emit) at = *last_emit + 1;
    *last_emit = at;
    ps.cycle = at;
    queue->push_back(ps);
  }

  void check_step(char kind) {
    for (int p = 0; p < lpn_active_; p++) {
      const NodePath& path = node_path_[p];
      const Origin& o = origins_[path.origin];
      int upd = 0, cost0 = 0, cost1 = 0;
      if (kind == 'u') {
        if (node_.cls == kRate0) upd = o.c0;
        if (node_.cls == kRep) upd = std::min(o.c0, o.c1);
        if (node_.cls == kSpc) upd = o.parity ? o.mag[o.order[0]] : 0;
      } else if (kind == 'r') {
        int least = std::min(o.c0, o.c1);
        cost0 = std::min(511, o.c0 - least);
        cost1 = std::min(511, o.c1 - least);
      } else if (node_.cls == kRate1) {
        cost1 = std::min(511, o.mag[o.order[node_splits_]]);
      } else {
        int m_t = o.mag[o.order[node_splits_ + 1]], m_1 = o.mag[o.order[0]];
        cost1 = std::min(511, path.moved ? m_t - m_1 : m_t + m_1);
      }
      int got_upd = int(get_bits(top_->step_upd_cost_o, p * 12, 12));
      int got0 = int(get_bits(top_->step_cost_o, (p * 2) * 9, 9));
      int got1 = int(get_bits(top_->step_cost_o, (p * 2 + 1) * 9, 9));
      bool ok = kind == 'u' ? got_upd == upd : (got0 == cost0 && got1 == cost1);
      if (!ok) {
        fail("node at " + std::to_string(node_.first) + " class " + std::to_string(node_.cls) +
             " step " + std::to_string(node_steps_seen_ - 1) + " position " + std::to_string(p) +
             ": costs " + std::to_string(got_upd) + "/" + std::to_string(got0) + "/" +
             std::to_string(got1) + ", expected " + std::to_string(upd) + "/" +
             std::to_string(cost0) + "/" + std::to_string(cost1));
        return;
      }
    }
    node_step_checks_++;
  }

  // The list state of the node in pruning order, as each step is released
  void follow_paths(const PendingSurv& ps) {
    if (ps.all_frozen) return;
    NodePath old[kLmax];
    for (int p = 0; p < kLmax; p++) old[p] = node_path_[p];
    for (int i = 0; i < kLmax; i++) {
      if (!ps.surv[i].active) continue;
      NodePath path = old[ps.surv[i].source];
      int v = ps.surv[i].hyp & 1;
      if (ps.split == -1) {
        path.rep = v;
      } else if (v) {
        const Origin& o = origins_[path.origin];
        int index = o.order[node_.cls == kSpc ? node_splits_ + 1 : node_splits_];
        path.x[index] ^= 1;
        if (node_.cls == kSpc) {
          path.x[o.order[0]] ^= 1;
          path.moved ^= 1;
        }
      }
      node_path_[i] = path;
    }
    if (ps.split == -2) node_splits_++;
  }

  // Staging register: every final position's origin, codeword and u bits
  void on_node_done() {
    if (!node_live_) {
      fail("node_done outside a node");
      return;
    }
    uint32_t active = 0;
    for (int p = 0; p < lpn_active_; p++) active |= 1u << p;
    if (top_->stage_active_o != active) fail("staged active positions");
    for (int p = 0; p < active_ && node_checked_; p++) {
      const NodePath& path = node_path_[p];
      int origin = int((top_->stage_origin_o >> (3 * p)) & 7);
      std::vector<int> want = path.x;
      if (node_.cls == kRate0) want.assign(node_.size, 0);
      if (node_.cls == kRep) want.assign(node_.size, path.rep);
      std::vector<int> want_u = encode(want, 0, node_.size);
      bool ok = origin == path.origin;
      for (int e = 0; e < node_.size && ok; e++) {
        int bit = p * kLanes + e;
        int got_x = int(get_bits(top_->stage_x_o, bit, 1));
        int got_u = int(get_bits(top_->stage_u_o, bit, 1));
        if (node_.cls == kRate0) continue;
        if (node_.cls == kRep) {
          if (e == 0) ok = got_x == path.rep && got_u == path.rep;
          continue;
        }
        ok = got_x == want[e] && got_u == want_u[e];
      }
      if (!ok) {
        fail("node at " + std::to_string(node_.first) + " class " + std::to_string(node_.cls) +
             ": staged position " + std::to_string(p) + " origin " + std::to_string(origin));
        break;
      }
    }
    // The codeword staged becomes the u bits of every final position
    for (int p = 0; p < active_; p++) {
      std::vector<int> x(node_.size, 0);
      for (int e = 0; e < node_.size; e++) {
        if (node_.cls == kRate1 || node_.cls == kSpc) {
          x[e] = int(get_bits(top_->stage_x_o, p * kLanes + e, 1));
        } else if (node_.cls == kRep) {
          x[e] = int(get_bits(top_->stage_x_o, p * kLanes, 1));
        }
      }
      std::vector<int> u = encode(x, 0, node_.size);
      for (int i = 0; i < node_.size; i++) u_[p][node_.first + i] = u[i];
    }
    node_count_[node_.cls]++;
    node_cycles_[node_.cls] += cycle_ - node_cap_first_;
    node_min_size_[node_.cls] = std::min(node_min_size_[node_.cls], node_.size);
    node_max_size_[node_.cls] = std::max(node_max_size_[node_.cls], node_.size);
    bool perf = fixed_latency_ > 0;
    decided_ += node_.size;
    psum_done_at_ = cycle_ + 1;
    path_taken_at_ = cycle_ + 1 + (perf ? 0 : rng_() % (long_drain() ? 6 : 4));
    crc_taken_at_ = cycle_ + 1 + (perf ? 0 : rng_() % (long_drain() ? 10 : 4));
    node_live_ = false;
    nodes_done_++;
  }

  struct ZeroStep {
    int symbol = 0;
    int last_symbol = 0;
    bool checked = true;
    int c0[kLmax] = {};
  };

  std::deque<ZeroStep> zero_expect_;
  std::vector<Origin> origins_;
  NodePath node_path_[kLmax];
  std::vector<char> node_kinds_;
  int node_steps_seen_ = 0;
  int node_splits_ = 0;
  bool node_checked_ = true;
  uint64_t path_taken_at_ = 0;
  uint64_t crc_taken_at_ = 0;

 public:
  uint64_t node_step_checks_ = 0;

 private:
#endif


  // The node's codeword becomes the u bits of every final position
  void finish_node() {
    if (!node_live_) return;
    for (int p = 0; p < active_; p++) {
      std::vector<int> u = encode(node_x_[p], 0, node_.size);
      for (int i = 0; i < node_.size; i++) u_[p][node_.first + i] = u[i];
    }
    node_live_ = false;
    nodes_done_++;
  }

  // ---------------------------------------------------------------- path model
  // Pruning sees the positions left by every earlier input at once, while
  // the slot table follows two cycles after each release
  void setup_path() {
    active_ = 1;
    lpn_active_ = 1;
    decided_ = 0;
    abort_symbol_reached_ = false;
    events_.clear();
    for (int p = 0; p < kLmax; p++) {
      slot_of_pos_[p] = p;
      u_[p].assign(N_, 0);
    }
    for (int s = 0; s < kLmax; s++) {
      for (int l = 0; l < kLevels; l++) rd_ptr_[s][l] = s;
    }
  }

  void schedule(int delay, std::function<void()> fn) {
    events_.push_back({cycle_ + delay, std::move(fn)});
  }

  void apply_events() {
    for (size_t i = 0; i < events_.size();) {
      if (events_[i].first <= cycle_) {
        events_[i].second();
        events_.erase(events_.begin() + i);
      } else {
        i++;
      }
    }
  }

  int pos_of_slot(int slot) const {
    for (int p = 0; p < active_; p++) {
      if (slot_of_pos_[p] == slot) return p;
    }
    return -1;
  }

  // Lanes as the partial sums stand in the response cycle. The look-ahead
  // asks for the next g's partial sums before the decision, without the
  // symbol being decided.
  template <typename W>
  void drive_psum(W& lanes, int level, int base, bool pre = false) {
    // A look-up selects its lanes beside the write of a node's partial sums
    // in the cycle of node_done
    int node_now = (node_done_at_ != 0 && cycle_ == node_done_at_) ? node_.size : 0;
    int S = N_ >> level;
    int done = (decided_ + node_now + (pre ? M_ : 0)) / S;
    int left = (done & 1) ? done - 1 : done - 2;
    for (int slot = 0; slot < L_; slot++) {
      int p = pos_of_slot(slot);
      if (p < 0 || left < 0) continue;
      std::vector<int> beta = encode(u_[p], left * S, S);
      for (int i = 0; i < W_; i++) {
        int e = base + i;
        int bit = (e < S) ? beta[e] : 0;
        set_bits(lanes, slot * W_ + i, 1, bit);
      }
    }
  }

  void drive_rd_ptr() {
    uint32_t table = 0;
    for (int p = 0; p < kLmax; p++) table |= uint32_t(slot_of_pos_[p]) << (3 * p);
    top_->slot_of_pos_i = table;
    for (int s = 0; s < kLmax; s++) {
      for (int l = 0; l < kLevels; l++) {
        set_bits(top_->rd_ptr_i, (s * kLevels + l) * 3, 3, rd_ptr_[s][l]);
      }
    }
  }

  // Decision as cfy_path presents it one cycle after the survivors: by new
  // slot, the slot whose values it takes, the hypothesis and the active flag
  void drive_apply() {
    top_->apply_valid_i = 0;
    top_->apply_source_i = 0;
    top_->apply_hyp_i = 0;
    top_->apply_active_i = 0;
    if (!apply_now_) return;
    apply_now_ = false;
    int new_slot[kLmax];
    assign_slots(apply_next_, new_slot);
    uint32_t source = 0, hyp = 0, active = 0;
    for (int s = 0; s < kLmax; s++) source |= uint32_t(s) << (3 * s);
    for (int i = 0; i < kLmax; i++) {
      if (!apply_next_.surv[i].active) continue;
      int slot = new_slot[i];
      int from = slot_of_pos_[apply_next_.surv[i].source];
      source = (source & ~(7u << (3 * slot))) | (uint32_t(from) << (3 * slot));
      hyp |= uint32_t(apply_next_.surv[i].hyp) << (4 * slot);
      active |= 1u << slot;
    }
    top_->apply_valid_i = 1;
    top_->apply_source_i = source;
    top_->apply_hyp_i = hyp;
    top_->apply_active_i = active;
  }

  // New slot of every position: a source's first survivor keeps its slot,
  // the others take free slots in ascending order
  void assign_slots(const PendingSurv& ps, int* new_slot) const {
    bool kept[kLmax] = {};
    bool slot_used[kLmax] = {};
    for (int i = 0; i < kLmax; i++) {
      new_slot[i] = -1;
      if (!ps.surv[i].active) continue;
      int src = ps.surv[i].source;
      if (!kept[src]) {
        kept[src] = true;
        new_slot[i] = slot_of_pos_[src];
        slot_used[slot_of_pos_[src]] = true;
      }
    }
    for (int i = 0; i < kLmax; i++) {
      if (!ps.surv[i].active || new_slot[i] >= 0) continue;
      for (int s = 0; s < L_; s++) {
        if (!slot_used[s]) {
          slot_used[s] = true;
          new_slot[i] = s;
          break;
        }
      }
    }
    for (int i = 0; i < kLmax; i++) {
      if (new_slot[i] >= 0) continue;
      for (int s = 0; s < kLmax; s++) {
        if (!slot_used[s]) {
          slot_used[s] = true;
          new_slot[i] = s;
          break;
        }
      }
    }
  }

  void choose_survivors(PendingSurv* ps) {
    ps->surv.assign(kLmax, {0, 0, 0});
    if (ps->all_frozen) {
      for (int p = 0; p < kLmax; p++) ps->surv[p] = {p < lpn_active_ ? 1 : 0, p, 0};
      return;
    }
    int frozen = 0;
    for (int j = 0; j < M_; j++) frozen |= cand_.frozen[ps->symbol * M_ + j] << j;
    std::vector<std::pair<int, int>> pool;
    for (int p = 0; p < lpn_active_; p++) {
      for (int h = 0; h < M_ * 0 + (1 << M_); h++) {
        if (ps->node ? h < 2 : (h & frozen) == 0) pool.push_back({p, h});
      }
    }
    std::shuffle(pool.begin(), pool.end(), rng_);
    int count = std::min<int>(L_, pool.size());
    if (count > 1 && rng_() % 4 == 0) count = 1 + rng_() % count;
    for (int i = 0; i < count; i++) ps->surv[i] = {1, pool[i].first, pool[i].second};
    lpn_active_ = count;
  }

  void apply_survivors(const PendingSurv& ps) {
    int old_slot[kLmax];
    std::vector<int> old_u[kLmax];
    for (int p = 0; p < kLmax; p++) {
      old_slot[p] = slot_of_pos_[p];
      old_u[p] = u_[p];
    }
    int old_ptr[kLmax][kLevels];
    for (int s = 0; s < kLmax; s++) {
      for (int l = 0; l < kLevels; l++) old_ptr[s][l] = rd_ptr_[s][l];
    }
    int new_slot[kLmax];
    assign_slots(ps, new_slot);
    int count = 0;
    for (int i = 0; i < kLmax; i++) {
      if (!ps.surv[i].active) continue;
      count++;
      int src_slot = old_slot[ps.surv[i].source];
      if (new_slot[i] != src_slot) {
        for (int l = 0; l < kLevels; l++) rd_ptr_[new_slot[i]][l] = old_ptr[src_slot][l];
      }
    }
    std::vector<int> old_x[kLmax];
    for (int p = 0; p < kLmax; p++) old_x[p] = node_x_[p];
    for (int i = 0; i < kLmax; i++) {
      slot_of_pos_[i] = new_slot[i];
      if (ps.surv[i].active) {
        u_[i] = old_u[ps.surv[i].source];
        if (!ps.node) {
          for (int j = 0; j < M_; j++) u_[i][ps.symbol * M_ + j] = (ps.surv[i].hyp >> j) & 1;
          continue;
        }
        // A REP decision repeats v, a split flips its element, and an SPC
        // split flips the least reliable element too
        node_x_[i] = old_x[ps.surv[i].source];
        int v = ps.surv[i].hyp & 1;
        if (ps.split < 0) {
          std::fill(node_x_[i].begin(), node_x_[i].end(), v);
        } else if (v) {
          node_x_[i][ps.split] ^= 1;
          if (node_.cls == kSpc) node_x_[i][node_least_] ^= 1;
        }
      }
    }
    active_ = count;
    if (!ps.node) decided_ += M_;
  }

  void check_costs(int s) {
    for (int p = 0; p < active_; p++) {
      int slot = slot_of_pos_[p];
      std::vector<int> lambda = leaf_llrs(cand_.y, u_[p], cand_.n, cand_.m, s);
      for (int h = 0; h < (1 << M_); h++) {
        if (all_frozen(s) && h != 0) continue;
        int want = symbol_cost(lambda, cand_.m, h);
        int got = get_bits(top_->cost_o, (slot * 16 + h) * 9, 9);
        if (want != got) {
          fail("symbol " + std::to_string(s) + " position " + std::to_string(p) + " slot " +
               std::to_string(slot) + " hyp " + std::to_string(h) + ": cost " +
               std::to_string(got) + " expected " + std::to_string(want));
          return;
        }
      }
    }
    checked_costs_++;
  }

  void check_end(int cost_count, int frozen_pulses) {
    int kind = top_->end_kind_o;
    bool skipped = cand_.table_status != 0 || cand_.bank_status != 0;
    if (skipped) {
      int want_status = cand_.table_status != 0 ? cand_.table_status : cand_.bank_status;
      if (kind != 3 || top_->end_status_o != want_status) fail("skip end");
      if (cost_count != 0) fail("skipped candidate decoded");
      return;
    }
    if (cand_.event == Event::kEarlyTerm && et_fired_) {
      if (kind != 1) fail("expected early-termination end, got " + std::to_string(kind));
      return;
    }
    if (cand_.event == Event::kAbort) {
      if (kind != 2) fail("expected aborted end, got " + std::to_string(kind));
      return;
    }
    if (kind != 0) fail("expected decoded end, got " + std::to_string(kind));
    if (cost_count != int(walked_.size())) fail("symbol count");
    if (node_next_ != nodes_.size()) fail("node count");
    int frozen_symbols = 0;
    for (int s : walked_) frozen_symbols += all_frozen(s);
    for (const NodeRef& nr : nodes_) frozen_symbols += zero_node(nr);
    if (frozen_pulses != frozen_symbols) fail("frozen pulse count");
  }

 public:
  uint64_t checked_costs_ = 0;
  uint64_t ahead_count_ = 0;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<Vcore_smoke_top> top_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  Candidate cand_;
  int N_ = 32, L_ = 1, M_ = 1, nsym_ = 32, W_ = 128;
  int active_ = 1;
  int lpn_active_ = 1;
  int decided_ = 0;
  bool abort_symbol_reached_ = false;
  int slot_of_pos_[kLmax];
  std::vector<int> u_[kLmax];
  int rd_ptr_[kLmax][kLevels];
  bool apply_now_ = false;
  PendingSurv apply_next_;
  std::vector<std::pair<uint64_t, std::function<void()>>> events_;
  int fixed_latency_ = 0;
  std::vector<NodeRef> nodes_;
  std::vector<int> node_of_symbol_;
  std::vector<int> walked_;
  size_t node_next_ = 0;
  bool node_live_ = false;
  NodeRef node_;
  std::vector<int> node_seen_;
  std::vector<int> node_x_[kLmax];
  int node_least_ = 0;
  int node_steps_ = 0;
  uint64_t node_cap_first_ = 0;
  uint64_t node_cap_last_ = 0;
  uint64_t first_step_worst_ = 0;
  uint64_t node_done_at_ = 0;
  uint64_t psum_done_at_ = 0;
  uint64_t busy_from_ = 0;
  uint64_t busy_until_ = 0;
  bool et_fired_ = false;
  uint64_t node_count_[5] = {};
  uint64_t node_cycles_[5] = {};
  int node_min_size_[5] = {1 << 20, 1 << 20, 1 << 20, 1 << 20, 1 << 20};
  int node_max_size_[5] = {};

 public:
  uint64_t node_caps_ = 0;
  uint64_t node_pass_caps_ = 0;
  uint64_t nodes_done_ = 0;

 private:
  int pcms_left = -1;
  int pcms_base = 0;
  int pcms_delay = 0;
  std::vector<int> pcms_y;
};

Candidate make_candidate(std::mt19937_64& rng, int n, int l, int m, int tag) {
  Candidate c;
  c.n = n;
  c.l = l;
  c.m = m;
  c.tag = tag;
  int N = 1 << n;
  c.y.resize(N);
  int spread = 1 + rng() % 31;
  for (int i = 0; i < N; i++) {
    int v = int(rng() % (2 * spread + 1)) - spread;
    c.y[i] = std::max(-31, std::min(31, v));
  }
  c.frozen.resize(N);
  int density = 20 + rng() % 60;
  for (int i = 0; i < N; i++) c.frozen[i] = (int(rng() % 100) < density) ? 1 : 0;
  return c;
}

// Frozen set from Bhattacharyya parameters, the K most reliable indices kept
std::vector<int> polar_frozen(int n, int k) {
  int N = 1 << n;
  std::vector<double> z(1, 0.5);
  for (int level = 0; level < n; level++) {
    std::vector<double> next(z.size() * 2);
    for (size_t i = 0; i < z.size(); i++) {
      next[2 * i] = 2 * z[i] - z[i] * z[i];
      next[2 * i + 1] = z[i] * z[i];
    }
    z.swap(next);
  }
  std::vector<int> order(N);
  for (int i = 0; i < N; i++) order[i] = i;
  std::sort(order.begin(), order.end(), [&](int a, int b) { return z[a] < z[b]; });
  std::vector<int> frozen(N, 1);
  for (int i = 0; i < k; i++) frozen[order[i]] = 0;
  return frozen;
}

// Frozen set built node by node, so that every class appears at every size
void node_frozen(std::vector<int>& frozen, int first, int size, std::mt19937_64& rng) {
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
    node_frozen(frozen, first, size / 2, rng);
    node_frozen(frozen, first + size / 2, size / 2, rng);
  }
}

// Fast-node candidates, drawn from their own generator so that the list
// with every kind off stays as it was
std::vector<Candidate> fast_candidates(uint64_t seed, int count, int tag) {
  std::mt19937_64 rng(seed ^ 0xfa57ULL);
  std::vector<Candidate> list;
  // Every shape with every kind on, a frozen set built from nodes
  for (int m = 0; m <= 2; m++) {
    for (int l = 0; l <= 3; l++) {
      for (int n : {5, 6, 7, 8, 10}) {
        Candidate c = make_candidate(rng, n, l, m, tag++ % 256);
        node_frozen(c.frozen, 0, 1 << n, rng);
        c.fast = 0xF;
        list.push_back(c);
      }
    }
  }
  // Codes built from channel reliabilities, and random kinds and events
  for (int i = 0; i < count; i++) {
    int n = 5 + rng() % 6;
    Candidate c = make_candidate(rng, n, rng() % 4, rng() % 3, tag++ % 256);
    if (rng() % 2) {
      c.frozen = polar_frozen(n, 1 + rng() % (1 << n));
    } else {
      node_frozen(c.frozen, 0, 1 << n, rng);
    }
    c.fast = rng() % 3 ? 0xF : 1 + rng() % 15;
    int kind = rng() % 8;
    int symbols = (1 << c.n) >> c.m;
    if (kind == 0) {
      c.event = Event::kAbort;
      c.event_symbol = rng() % symbols;
    }
    if (kind == 1) {
      c.event = Event::kEarlyTerm;
      c.event_symbol = rng() % symbols;
    }
    if (kind == 2) {
      c.event = Event::kReset;
      c.event_symbol = rng() % symbols;
    }
    list.push_back(c);
  }
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int count = 60;
  int fast_count = 60;
  int perf_latency = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--count=", 0) == 0) count = std::stoi(arg.substr(8));
    if (arg.rfind("--fast-count=", 0) == 0) fast_count = std::stoi(arg.substr(13));
    if (arg.rfind("--perf=", 0) == 0) perf_latency = std::stoi(arg.substr(7));
  }
  if (perf_latency > 0) {
    // Cycle counts of the budget workloads with a fixed pruning latency
    std::mt19937_64 prng(seed);
    Bench perf(seed);
    perf.set_timing(perf_latency);
    perf.reset();
    struct Shape {
      int n, l, m, k;
    };
    int failures = 0;
    for (Shape sh : {Shape{10, 2, 2, 480}, Shape{9, 3, 2, 140}, Shape{8, 3, 2, 80},
                     Shape{7, 3, 2, 40}, Shape{10, 0, 0, 512}}) {
     for (int fast : {0, 0xF}) {
      Candidate c = make_candidate(prng, sh.n, sh.l, sh.m, 1);
      c.frozen = polar_frozen(sh.n, sh.k);
      c.fast = fast;
      int frozen_symbols = 0;
      for (int s = 0; s < ((1 << sh.n) >> sh.m); s++) {
        bool all = true;
        for (int j = 0; j < (1 << sh.m); j++) all = all && c.frozen[(s << sh.m) + j];
        frozen_symbols += all;
      }
      int cycles = 0, kind = 0;
      bool ok = perf.run(c, &cycles, &kind);
      failures += !ok;
      std::printf("  perf N=%4d K=%3d L=%d M=%d fast %x latency %d: %d symbols (%d all-frozen), "
                  "%d cycles from start to end %s\n",
                  1 << sh.n, sh.k, 1 << sh.l, 1 << sh.m, fast, perf_latency, (1 << sh.n) >> sh.m,
                  frozen_symbols, cycles, ok ? "ok" : "FAIL");
     }
    }
    perf.print_node_cycles();
    std::printf(failures == 0 ? "PASS\n" : "FAIL\n");
    return failures == 0 ? 0 : 1;
  }
  std::printf("core smoke: seed %llu, %d random candidates\n", (unsigned long long)seed, count);
  std::mt19937_64 rng(seed);
  Bench bench(seed ^ 0x5eedULL);
  bench.reset();

  // Directed first: M=1, L=1, N=32, then every L and M at N=32 and N=1024
  std::vector<Candidate> list;
  int tag = 0;
  list.push_back(make_candidate(rng, 5, 0, 0, tag++));
  for (int m = 0; m <= 2; m++) {
    for (int l = 0; l <= 3; l++) {
      for (int n : {5, 6, 7, 10}) list.push_back(make_candidate(rng, n, l, m, tag++));
    }
  }
  // Every symbol decided, so that the first g after each decision comes at
  // every level: one chunk near the leaf, several chunks near the root
  for (int m = 0; m <= 2; m++) {
    for (int l = 0; l <= 3; l++) {
      for (int n : {5, 8}) {
        Candidate c = make_candidate(rng, n, l, m, tag++);
        std::fill(c.frozen.begin(), c.frozen.end(), 0);
        list.push_back(c);
      }
    }
  }
  for (int i = 0; i < count; i++) {
    Candidate c = make_candidate(rng, 5 + rng() % 6, rng() % 4, rng() % 3, tag++ % 256);
    int kind = rng() % 10;
    if (kind == 0) c.table_status = 3;
    if (kind == 1) c.bank_status = 5;
    if (kind == 2) {
      c.event = Event::kAbort;
      c.event_symbol = rng() % ((1 << c.n) >> c.m);
    }
    if (kind == 3) {
      c.event = Event::kEarlyTerm;
      c.event_symbol = rng() % ((1 << c.n) >> c.m);
    }
    if (kind == 4) c.table_loaded = false;
    if (kind == 5) {
      c.event = Event::kReset;
      c.event_symbol = rng() % ((1 << c.n) >> c.m);
    }
    list.push_back(c);
  }
  size_t walked_only = list.size();
  for (const Candidate& c : fast_candidates(seed, fast_count, tag)) list.push_back(c);

  int index = 0;
  for (const Candidate& c : list) {
    int cycles = 0;
    int kind = 0;
    bool ok = bench.run(c, &cycles, &kind);
    if (index < 73 || !ok || c.event != Event::kNone || size_t(index) >= walked_only) {
      std::printf("  cand %3d N=%4d L=%d M=%d event %d/%d status %d/%d end %d cycles %6d %s", index,
                  1 << c.n, 1 << c.l, 1 << c.m, int(c.event), c.event_symbol, c.table_status,
                  c.bank_status, kind, cycles, ok ? "ok" : "FAIL");
      if (c.fast) std::printf(" fast %x, %zu nodes", c.fast, bench.last_nodes());
      std::printf("\n");
    }
    index++;
    if (!ok) break;
  }
  std::printf("core smoke: %llu symbol cost checks, %llu look-ahead selects, %llu nodes, %llu "
              "node captures checked, %llu level-1 captures unchecked, %d failures\n",
              (unsigned long long)bench.checked_costs_, (unsigned long long)bench.ahead_count_,
              (unsigned long long)bench.nodes_done_, (unsigned long long)bench.node_caps_,
              (unsigned long long)bench.node_pass_caps_, bench.failures());
#ifdef CORE_SMOKE_NODE
  std::printf("core smoke: cfy_node in place, %llu node steps checked\n",
              (unsigned long long)bench.node_step_checks_);
#endif
  std::printf(bench.failures() == 0 ? "PASS\n" : "FAIL\n");
  return bench.failures() == 0 ? 0 : 1;
}
