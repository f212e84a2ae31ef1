// ============================================================================
// core_int_tb.cpp : decode core end to end against direct decoding
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vcore_int_top.h"
#ifdef CORE_INT_ACCT
#include "Vcore_int_top___024root.h"
#endif
#include "cfy_model.h"
#include "verilated.h"

namespace {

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
// Reference decoding
// ============================================================================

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
    if (x[k] != (lambda[k] < 0 ? 1 : 0)) cost += std::abs(lambda[k]);
  }
  return cost;
}

// Single-path symbol decoding: the least (cost, hypothesis) among valid ones
std::vector<int> decode_single(const std::vector<int>& y, const std::vector<int>& frozen, int n,
                               int m, long* offset) {
  int N = 1 << n;
  int M = 1 << m;
  std::vector<int> u(N, 0);
  long total = 0;
  for (int s = 0; s < (N >> m); s++) {
    std::vector<int> lambda = leaf_llrs(y, u, n, m, s);
    int best = -1, best_cost = 0;
    for (int h = 0; h < (1 << M); h++) {
      bool valid = true;
      for (int j = 0; j < M; j++) valid = valid && !(frozen[s * M + j] && ((h >> j) & 1));
      if (!valid) continue;
      int c = symbol_cost(lambda, m, h);
      if (best < 0 || c < best_cost) {
        best = h;
        best_cost = c;
      }
    }
    for (int j = 0; j < M; j++) u[s * M + j] = (best >> j) & 1;
    total += best_cost;
  }
  *offset = std::min(total, 1048575L);
  return u;
}

std::vector<int> polar_frozen(int n, int k, std::mt19937_64& rng, bool random_set) {
  int N = 1 << n;
  std::vector<int> order(N);
  for (int i = 0; i < N; i++) order[i] = i;
  if (random_set) {
    std::shuffle(order.begin(), order.end(), rng);
  } else {
    std::vector<double> z(1, 0.5);
    for (int level = 0; level < n; level++) {
      std::vector<double> next(z.size() * 2);
      for (size_t i = 0; i < z.size(); i++) {
        next[2 * i] = 2 * z[i] - z[i] * z[i];
        next[2 * i + 1] = z[i] * z[i];
      }
      z.swap(next);
    }
    std::sort(order.begin(), order.end(), [&](int a, int b) { return z[a] < z[b]; });
  }
  std::vector<int> frozen(N, 1);
  for (int i = 0; i < k; i++) frozen[order[i]] = 0;
  return frozen;
}

// ============================================================================
// Candidates
// ============================================================================

struct Candidate {
  int n, l, m, q, k, tag;
  bool noisy;
  std::vector<int> frozen;
  std::vector<int> u;
  std::vector<int> y;
  std::vector<int> payload;
  long offset = 0;
  long et_threshold = 0;
  bool expect_et = false;
  bool directed = false;
  int fast = 0;
  cfy::Trace trace;
};

// Code and list parameters of a candidate for the reference model, with the
// identity sub-block map and E = N
void model_params(const Candidate& c, cfy::CodeParams& cp, cfy::ListParams& lp) {
  cp.n_log2 = c.n;
  cp.k = c.k;
  cp.e = 1 << c.n;
  cp.frozen.assign(c.frozen.begin(), c.frozen.end());
  for (int i = 0; i < 32; i++) cp.map[i] = uint8_t(i);
  lp.l = 1 << c.l;
  lp.m = 1 << c.m;
  lp.q = c.q;
  lp.fast = uint8_t(c.fast);
}

// List decoding of a noisy candidate by the reference model, at the
// candidate's own L, M and q. With early set, the threshold lies below the
// final offset, and the model says whether the candidate stops.
void model_expect(Candidate& c, std::mt19937_64& rng, bool early) {
  cfy::CodeParams cp;
  cfy::ListParams lp;
  model_params(c, cp, lp);
  cfy::DecResult r = cfy::decode_fixed(cp, lp, c.y);
  c.et_threshold = 0;
  if (early && r.offset >= 2) {
    c.et_threshold = 1 + rng() % (r.offset - 1);
    lp.et_threshold = uint32_t(c.et_threshold);
    r = cfy::decode_fixed(cp, lp, c.y);
  }
  c.trace.clear();
  cfy::decode_fixed(cp, lp, c.y, &c.trace);
  c.directed = true;
  c.expect_et = r.early_term;
  c.offset = r.offset;
  c.payload.assign(r.payload.begin(), r.payload.end());
}

Candidate make_candidate(std::mt19937_64& rng, int n, int l, int m, int tag, bool noisy) {
  Candidate c;
  c.n = n;
  c.l = l;
  c.m = m;
  c.q = 1 + rng() % (1 << (1 << m));
  int N = 1 << n;
  c.k = 1 + rng() % N;
  c.tag = tag;
  c.noisy = noisy;
  c.frozen = polar_frozen(n, c.k, rng, rng() % 2);
  c.u.assign(N, 0);
  for (int i = 0; i < N; i++) {
    if (!c.frozen[i]) c.u[i] = rng() % 2;
  }
  std::vector<int> x = encode(c.u, 0, N);
  c.y.resize(N);
  int amplitude = 4 + rng() % 28;
  for (int i = 0; i < N; i++) {
    int v = x[i] ? -amplitude : amplitude;
    if (noisy) v += int(rng() % 41) - 20;
    c.y[i] = std::max(-31, std::min(31, noisy ? v : (x[i] ? -31 : 31)));
  }
  std::vector<int> decided = c.u;
  if (noisy) decided = decode_single(c.y, c.frozen, n, m, &c.offset);
  for (int i = 0; i < N; i++) {
    if (!c.frozen[i]) c.payload.push_back(decided[i]);
  }
  // The offset only grows at L = 1, so a threshold below the final offset
  // always ends the candidate early
  if (noisy && c.offset >= 2 && rng() % 3 == 0) {
    c.et_threshold = 1 + rng() % (c.offset - 1);
    c.expect_et = true;
  }
  return c;
}

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), top_(new Vcore_int_top) {}

  int failures() const { return failures_; }
  void set_ready_always(bool on) { ready_always_ = on; }
  void set_budget(int cycles) { budget_ = cycles; }

  void run(const std::vector<Candidate>& list) {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    clear();
    top_->res_ready_i = 0;
    top_->et_threshold_i = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    tick();

    size_t presented = 0;
    size_t checked = 0;
    int table_beat = 0;
    bool token_up = false;
    int pcms_left = -1, pcms_base = 0, pcms_delay = 0;
    std::vector<int> pcms_y;
    std::vector<uint32_t> beats;
    std::vector<int> cycles(list.size(), 0);
    std::vector<uint64_t> pcms_cycle(list.size(), 0);
    size_t ended = 0;
    uint64_t limit = 4000000;

    while (checked < list.size()) {
      if (cycle_ > limit) {
        fail("watchdog expired");
        return;
      }
      clear();

      // frozen table of the next candidate, then its tokens
      if (presented < list.size() && !token_up) {
        const Candidate& c = list[presented];
        top_->ftab_wr_valid_i = 1;
        top_->ftab_wr_half_i = presented % 2;
        top_->ftab_wr_addr_i = table_beat;
        for (int b = 0; b < 128; b++) {
          int i = table_beat * 128 + b;
          int bit = i < (1 << c.n) ? c.frozen[i] : 1;
          set_bits(top_->ftab_wr_data_i, b, 1, bit);
        }
      }
      if (presented < list.size() && token_up) {
        const Candidate& c = list[presented];
        top_->bank_valid_i = 1;
        top_->table_valid_i = 1;
        top_->bank_id_i = presented % 2;
        top_->table_half_i = presented % 2;
        top_->table_loaded_i = 1;
        top_->n_log2_i = c.n;
        top_->l_log2_i = c.l;
        top_->m_log2_i = c.m;
        top_->q_i = c.q;
        top_->k_i = c.k;
        top_->tag_i = c.tag;
        top_->index_i = presented % 64;
        top_->et_threshold_i = c.et_threshold;
        top_->fast_i = c.fast;
      }
      if (pcms_left > 0 && pcms_delay == 0) {
        top_->l1_wr_valid_i = 1;
        top_->l1_wr_base_i = pcms_base;
        int half = pcms_y.size() / 2;
        for (int p = 0; p < 16; p++) {
          int a = pcms_y[pcms_base + p];
          int b = pcms_y[pcms_base + p + half];
          set_bits(top_->l1_wr_f_i, p * 7, 7, uint32_t(f_node(a, b)) & 0x7f);
          set_bits(top_->l1_wr_g0_i, p * 7, 7, uint32_t(b + a) & 0x7f);
          set_bits(top_->l1_wr_g1_i, p * 7, 7, uint32_t(b - a) & 0x7f);
        }
      }
      if (pcms_left == 0 && pcms_delay == 0) top_->pcms_done_i = 1;
      top_->res_ready_i = ready_always_ || (rng_() % 3) != 0;

      top_->clk_i = 0;
      top_->eval();

#ifdef CORE_INT_FAST
      if (top_->cand_start_o) start_replay(list[started_ < list.size() ? started_ : 0]), started_++;
      // A node update may reach pruning with the costs of the symbol after it
      if (top_->step_valid_o) replay_step();
      if (top_->scr_valid_o) replay_symbol();
      meter(list[started_ > 0 ? started_ - 1 : 0]);
#endif
#ifdef CORE_INT_ACCT
      account_sample();
#endif

      if (presented < list.size() && !token_up) {
        if (++table_beat == 8) {
          table_beat = 0;
          token_up = true;
        }
      } else if (token_up && top_->bank_ready_o) {
        if (!top_->table_ready_o) fail("tokens popped apart");
        token_up = false;
        presented++;
      }
      if (top_->pcms_start_o) {
        size_t index = presented - (token_up ? 0 : 1);
        const Candidate& c = list[index];
        pcms_cycle[index] = cycle_;
        pcms_left = (1 << top_->pcms_start_n_log2_o) / 32;
        pcms_base = 0;
        pcms_delay = 1;
        pcms_y = c.y;
      } else if (pcms_delay > 0) {
        pcms_delay--;
      } else if (pcms_left > 0) {
        pcms_left--;
        pcms_base += 16;
        if (pcms_left == 0) pcms_delay = 2;
      } else if (pcms_left == 0) {
        pcms_left = -1;
      }
      if (top_->end_valid_o) {
        int want = list[ended < list.size() ? ended : 0].expect_et ? 1 : 0;
        if (top_->end_kind_o != want) fail("end kind " + std::to_string(top_->end_kind_o));
        if (ended < cycles.size()) cycles[ended] = top_->cycles_o;
        ended++;
      }
      if (top_->res_valid_o && top_->res_ready_i) {
        if (top_->res_record_o) beats.clear();
        for (int w = 0; w < 4; w++) beats.push_back(top_->res_data_o[w]);
        if (top_->res_last_o) {
          check(list[checked], beats, cycles[checked], int(cycle_ - pcms_cycle[checked]));
          checked++;
        }
      }

      top_->clk_i = 1;
      top_->eval();
      cycle_++;
    }
  }

 private:
  void clear() {
    top_->crc_len_i = 0;
    top_->crc_poly_i = 0;
    top_->crc_init_i = 0;
    top_->id_i = 0;
    top_->bank_valid_i = 0;
    top_->table_valid_i = 0;
    top_->abort_valid_i = 0;
    top_->ftab_wr_valid_i = 0;
    top_->pcms_done_i = 0;
    top_->l1_wr_valid_i = 0;
    top_->fast_i = 0;
    top_->lpn_surv_valid_i = 0;
  }

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void fail(const std::string& what) {
    if (failures_ < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    failures_++;
  }

  void check(const Candidate& c, const std::vector<uint32_t>& beats, int cycles, int latency) {
    auto rec = [&](int lsb, int width) { return get_bits(beats, lsb, width); };
    int status = rec(0, 4);
    int tag = rec(4, 8);
    int payload_bits = rec(18, 11);
    int best_pm = rec(35, 12);
    long offset = rec(47, 20);
    std::string where = "N=" + std::to_string(1 << c.n) + " L=" + std::to_string(1 << c.l) +
                        " M=" + std::to_string(1 << c.m) + " q=" + std::to_string(c.q) +
                        " K=" + std::to_string(c.k) + (c.noisy ? " noisy" : " clean") +
                        (c.fast ? " fast" : "");
    bool ok = true;
    if (c.expect_et) {
      int early = rec(30, 1);
      if (status != 2 || !early || tag != c.tag || payload_bits != 0 || beats.size() != 4 ||
          best_pm != 0 || offset <= c.et_threshold) {
        fail(where + ": early-termination record status " + std::to_string(status));
        ok = false;
      }
      if (printed_++ < 40 || !ok || c.directed) {
        std::printf("  %-44s %6d cycles %s (early termination)\n", where.c_str(), cycles,
                    ok ? "ok" : "FAIL");
      }
      return;
    }
    if (status != 0 || tag != c.tag || payload_bits != c.k) {
      fail(where + ": record status " + std::to_string(status) + " tag " + std::to_string(tag) +
           " bits " + std::to_string(payload_bits));
      ok = false;
    }
    if (best_pm != 0 || (c.noisy && offset != c.offset) || (!c.noisy && offset != 0)) {
      fail(where + ": best pm " + std::to_string(best_pm) + " offset " + std::to_string(offset) +
           " expected " + std::to_string(c.offset));
      ok = false;
    }
    int errors = 0;
    for (int i = 0; i < c.k && ok; i++) {
      int got = get_bits(beats, 128 + i, 1);
      errors += got != c.payload[i];
    }
    if (errors) {
      fail(where + ": " + std::to_string(errors) + " payload bit errors");
      ok = false;
    }
    // Pre-computation start to the last result beat, the core's share of
    // the latency from the last LLR to the result
    if (budget_ > 0 && c.n == 10 && c.l == 2 && c.m == 2 && c.k == 480 && latency > budget_) {
      fail(where + ": " + std::to_string(latency) + " cycles to the result, budget " +
           std::to_string(budget_));
      ok = false;
    }
    if (printed_++ < 40 || !ok || c.directed) {
      std::printf("  %-44s %6d cycles, %6d to the result %s\n", where.c_str(), cycles, latency,
                  ok ? "ok" : "FAIL");
    }
  }


#ifdef CORE_INT_FAST
  // --------------------------------------------------------------- pruning
  // Symbols and node steps are pruned by cfy_lpn. The costs that reach it
  // are checked in order against the reference model's trace.
  void start_replay(const Candidate& c) {
    replay_ = &c;
    symbol_next_ = 0;
    node_next_ = 0;
    step_next_ = 0;
  }

  // The next walked symbol or node in the trace, by first symbol
  bool next_is_node() const {
    const cfy::Trace& t = replay_->trace;
    if (node_next_ >= t.nodes.size()) return false;
    if (symbol_next_ >= t.symbols.size()) return true;
    return t.nodes[node_next_].symbol < t.symbols[symbol_next_].symbol;
  }

  void replay_symbol() {
    if (!replay_) return;
    const cfy::Trace& t = replay_->trace;
    int s = top_->scr_symbol_o;
    if (next_is_node()) {
      fail("symbol " + std::to_string(s) + " reached pruning, the model has a node first");
    } else if (symbol_next_ >= t.symbols.size()) {
      if (!replay_->expect_et) fail("symbol " + std::to_string(s) + " after the model's last");
    } else {
      const cfy::TraceSymbol& ts = t.symbols[symbol_next_++];
      if (ts.symbol != s) fail("symbol " + std::to_string(s) + " reached pruning, expected " +
                              std::to_string(ts.symbol));
      for (int p = 0; p < ts.active_in; p++) {
        for (int h = 0; h < 16; h++) {
          if (!get_bits(top_->scr_hyp_valid_o, p * 16 + h, 1)) continue;
          int got = int(get_bits(top_->scr_cost_o, (p * 16 + h) * 9, 9));
          if (got != ts.cost[p][h]) {
            fail("symbol " + std::to_string(s) + " position " + std::to_string(p) + " hyp " +
                 std::to_string(h) + ": cost " + std::to_string(got) + ", model " +
                 std::to_string(ts.cost[p][h]));
            break;
          }
        }
      }
      symbol_checks_++;
    }
  }

  void replay_step() {
    if (!replay_) return;
    const cfy::Trace& t = replay_->trace;
    bool all_frozen = top_->step_all_frozen_o;
    if (!next_is_node()) {
      if (!replay_->expect_et) fail("node step at symbol " + std::to_string(top_->step_symbol_o) +
                                    ", the model has a symbol next");
      return;
    }
    const cfy::TraceNode& tn = t.nodes[node_next_];
    if (tn.symbol != int(top_->step_symbol_o)) {
      fail("node step of symbol " + std::to_string(top_->step_symbol_o) + ", expected " +
           std::to_string(tn.symbol));
    }
    // A rate-1 node without a split ends on an update of cost 0, which the
    // trace does not list
    if (tn.steps.empty()) {
      node_next_++;
      return;
    }
    const cfy::TraceStep& st = tn.steps[step_next_];
    bool frozen_step = st.kind == cfy::StepKind::Frozen;
    if (frozen_step != all_frozen) fail("node step kind at symbol " + std::to_string(tn.symbol));
    for (int p = 0; p < st.active_in; p++) {
      int upd = int(get_bits(top_->step_upd_cost_o, p * 12, 12));
      int c0 = int(get_bits(top_->step_cost_o, (p * 2) * 9, 9));
      int c1 = int(get_bits(top_->step_cost_o, (p * 2 + 1) * 9, 9));
      bool ok = frozen_step ? upd == st.cost[p][0] : (c0 == st.cost[p][0] && c1 == st.cost[p][1]);
      if (!ok) {
        fail("node at symbol " + std::to_string(tn.symbol) + " class " +
             std::to_string(int(tn.cls)) + " step " + std::to_string(step_next_) + " position " +
             std::to_string(p) + ": costs " + std::to_string(upd) + "/" + std::to_string(c0) +
             "/" + std::to_string(c1) + ", model " + std::to_string(st.cost[p][0]) + "/" +
             std::to_string(st.cost[p][1]));
        break;
      }
    }
    step_checks_++;
    if (++step_next_ == tn.steps.size()) {
      step_next_ = 0;
      node_next_++;
    }
  }

  // ------------------------------------------------------------ node cycles
  // Each node is followed from its first capture, three cycles after the
  // issue of the op that computes it, to the first op issued after its last
  // capture op. Steps and survivors belong to the oldest node whose last
  // step has not come back, and held op slots to the latest node.
  struct NodeRec {
    int kind = 0, size_log2 = 0, l = 0, m = 0;
    bool last = false;
    int chunks = 0;
    uint64_t cap_last = 0;
    bool captured = false;
    int64_t next_issue = -1;
    int64_t first_step = -1, first_split = -1, end_surv = -1;
    int steps = 0, splits = 0, hold = 0, prune_max = 0, reform_max = 0;
    uint64_t sent = 0, released = 0;
    bool in_flight = false, released_once = false, split_in_flight = false;
  };

  struct NodeSum {
    int count = 0, chunks_max = 0;
    int extra_min = 1 << 30, extra_max = 0;
    int hold_max = 0, sums_max = 0, split_max = 0, prune_max = 0, reform_max = 0, end_max = 0;
  };

  void meter(const Candidate& c) {
    if (top_->cand_start_o) {
      for (NodeRec& r : open_) close(r);
      open_.clear();
      issues_.clear();
    }
    if (top_->probe_issue_o) {
      issues_.push_back(cycle_);
      if (issues_.size() > 8) issues_.pop_front();
      for (NodeRec& r : open_) {
        if (r.captured && r.next_issue < 0 && cycle_ + 3 > r.cap_last) r.next_issue = int64_t(cycle_);
      }
    }
    // Leaf ops issued to the costs of their symbol reaching pruning, by M
    if (top_->probe_leaf_o) leaves_.push_back(cycle_);
    if (top_->scr_valid_o && !leaves_.empty()) {
      int d = int(cycle_ - leaves_.front());
      leaves_.pop_front();
      if (!c.expect_et) leaf_min_[c.m] = std::min(leaf_min_[c.m], d);
    }
    if (top_->cand_start_o) leaves_.clear();
    if (top_->probe_cap_valid_o) {
      if (top_->node_start_o) {
        NodeRec r;
        r.kind = top_->probe_node_kind_o;
        r.size_log2 = top_->probe_node_size_log2_o;
        r.l = c.l;
        r.m = c.m;
        open_.push_back(r);
      }
      if (!open_.empty()) {
        NodeRec& r = open_.back();
        r.chunks++;
        if (top_->probe_cap_last_o) {
          r.captured = true;
          r.cap_last = cycle_;
          for (uint64_t t : issues_) {
            if (t + 3 > cycle_ && r.next_issue < 0) r.next_issue = int64_t(t);
          }
        }
      }
    }
    // Held op slots after the op stream has resumed; those before it are
    // already in the cycle of the first op after the node
    if (top_->probe_hold_o) {
      for (auto it = open_.rbegin(); it != open_.rend(); ++it) {
        if (it->captured) {
          if (it->next_issue >= 0) it->hold++;
          break;
        }
      }
      if (open_.empty() && !done_.empty()) done_.back().hold++;
    }
    // A rate-0 node sends one step, and a node captured behind it may send
    // its first step in the cycle of that step's survivors
    NodeRec* oldest = nullptr;
    NodeRec* sender = nullptr;
    for (NodeRec& r : open_) {
      if (r.end_surv < 0 && !oldest) oldest = &r;
      if (r.end_surv < 0 && !sender && !(r.kind == 1 && r.steps > 0)) sender = &r;
    }
    if (top_->step_valid_o && sender) {
      NodeRec& r = *sender;
      if (r.first_step < 0) r.first_step = int64_t(cycle_ - r.cap_last);
      if (!top_->step_all_frozen_o && r.first_split < 0) r.first_split = int64_t(cycle_ - r.cap_last);
      if (r.released_once) r.reform_max = std::max(r.reform_max, int(cycle_ - r.released));
      r.steps++;
      r.sent = cycle_;
      r.split_in_flight = !top_->step_all_frozen_o;
    }
    if (top_->probe_surv_valid_o && top_->probe_surv_node_o && oldest) {
      NodeRec& r = *oldest;
      if (r.split_in_flight) r.prune_max = std::max(r.prune_max, int(cycle_ - r.sent));
      r.released = cycle_;
      r.released_once = true;
      if (top_->probe_surv_node_end_o) r.end_surv = int64_t(cycle_);
    }
    while (!open_.empty()) {
      NodeRec& r = open_.front();
      bool finished = r.end_surv >= 0 && (r.next_issue >= 0 || top_->end_valid_o) &&
                      !top_->probe_stage_valid_o;
      if (!finished) break;
      close(r);
      done_.push_back(r);
      if (done_.size() > 4) done_.pop_front();
      open_.pop_front();
    }
  }

  void close(NodeRec& r) {
    if (!r.captured) return;
    r.last = r.next_issue < 0;
    char key[64];
    std::snprintf(key, sizeof key, "%d %d %d %d %d", r.kind, r.last ? 1 : 0, r.size_log2, r.l, r.m);
    NodeSum& s = sums_[key];
    s.count++;
    s.chunks_max = std::max(s.chunks_max, r.chunks);
    int extra = r.last ? 0 : int(r.next_issue - (int64_t(r.cap_last) - 3) - 1) + r.hold;
    s.extra_min = std::min(s.extra_min, extra);
    s.extra_max = std::max(s.extra_max, extra);
    s.hold_max = std::max(s.hold_max, r.hold);
    s.sums_max = std::max(s.sums_max, int(r.first_step) - 2);
    if (r.first_split >= 0) s.split_max = std::max(s.split_max, int(r.first_split) - 2);
    s.prune_max = std::max(s.prune_max, r.prune_max);
    s.reform_max = std::max(s.reform_max, r.reform_max);
    if (!r.last && r.end_surv >= 0) {
      s.end_max = std::max(s.end_max, int(r.next_issue - r.end_surv));
    }
  }

 public:
  // Cycles of every node by class, size and list shape: the chunks of the
  // op that computes it, the cycles by which the op stream resumes later
  // than the cycle after its last chunk (held op slots included), and the
  // steps through pruning
  void print_nodes() const {
    static const char* names[] = {"mixed", "rate-0", "rate-1", "REP", "SPC"};
    std::printf("  %-7s %4s %3s %3s %3s %6s %6s %8s %5s %5s %6s %6s %7s %5s\n", "class", "Nv", "L",
                "M", "end", "nodes", "chunks", "extra", "hold", "sums", "split", "prune", "reform",
                "end");
    for (int m = 0; m < 3; m++) {
      if (leaf_min_[m] < (1 << 30)) {
        std::printf("  M=%d: costs of a leaf op reach pruning at least %d cycles after its issue\n",
                    1 << m, leaf_min_[m]);
      }
    }
    for (const auto& kv : sums_) {
      int kind, last, size_log2, l, m;
      std::sscanf(kv.first.c_str(), "%d %d %d %d %d", &kind, &last, &size_log2, &l, &m);
      const NodeSum& s = kv.second;
      std::printf("  %-7s %4d %3d %3d %3s %6d %6d %3d..%-3d %5d %5d %6d %6d %7d %5d\n",
                  names[kind & 7], 1 << size_log2, 1 << l, 1 << m, last ? "yes" : "no", s.count,
                  s.chunks_max, s.extra_min, s.extra_max, s.hold_max, s.sums_max, s.split_max,
                  s.prune_max, s.reform_max, s.end_max);
    }
  }

 private:
  std::deque<NodeRec> open_;
  std::deque<NodeRec> done_;
  std::deque<uint64_t> issues_;
  std::deque<uint64_t> leaves_;
  int leaf_min_[3] = {1 << 30, 1 << 30, 1 << 30};
  std::map<std::string, NodeSum> sums_;

  const Candidate* replay_ = nullptr;
  size_t started_ = 0;
  size_t symbol_next_ = 0;
  size_t node_next_ = 0;
  size_t step_next_ = 0;

 public:
  uint64_t symbol_checks_ = 0;
  uint64_t step_checks_ = 0;

 private:
#endif

#ifdef CORE_INT_ACCT
  // ----------------------------------------------------------- cycle account
  // Each walked symbol and node is a segment of the walk, from the first op
  // that needs the decisions before it (an op issued ahead of them is left
  // out, and a look-ahead select counts) to the first such op of the next
  // segment, or to candidate end. The segments add up to the decode, and
  // each is set against its share of the per-unit budget of the top-level
  // parameter sweep.
 public:
  struct Issue {
    uint64_t cycle;
    int symbol;
  };
  struct Hold {
    uint64_t cycle;
    int cause;  // 0 partial sums after a node, 1 staging drain, 2 rate-0 update
  };
  struct Step {
    uint64_t cycle;
    int symbol;
    bool all_frozen;
  };
  struct Surv {
    uint64_t cycle;
    int symbol;
    bool node, node_end;
  };
  struct Record {
    uint64_t pcms_start = 0, end = 0, result = 0;
    bool pcms_seen = false, end_seen = false, result_seen = false;
    std::vector<Issue> issues;
    std::vector<Hold> holds;
    std::vector<uint64_t> cap_last;
    std::vector<Step> steps;
    std::vector<Surv> survs;
    std::vector<uint64_t> stage_waits;
  };

  void account_sample() {
    auto* root = top_->rootp;
    uint64_t t = cycle_;
    if (top_->pcms_start_o && !acct_.pcms_seen) {
      acct_.pcms_start = t;
      acct_.pcms_seen = true;
    }
    bool op = root->core_int_top__DOT__op_valid;
    bool pre = root->core_int_top__DOT__op_pre;
    bool sel = root->core_int_top__DOT__ahead_valid;
    int sym = int(root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__sym_q);
    if ((op && !pre) || sel) acct_.issues.push_back({t, sym});
    bool slot = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__issue_slot;
    bool hold = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__issue_hold;
    if (slot && hold) {
      bool leaf = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__is_leaf;
      bool zero = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__zero_here;
      bool drain = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__long_drain_q &&
                   root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__node_busy_i && (leaf || zero);
      bool psum = root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__psum_wait_q &&
                  !root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__node_done_i;
      acct_.holds.push_back({t, psum ? 0 : (drain ? 1 : 2)});
    }
    if (top_->probe_cap_valid_o && top_->probe_cap_last_o) acct_.cap_last.push_back(t);
    // A node step that is ready but waits for the staging register of the node before
    if (root->core_int_top__DOT__u_node__DOT__phase_q == kPhaseRun && root->core_int_top__DOT__u_node__DOT__more_steps &&
        root->core_int_top__DOT__u_node__DOT__next_ready && !root->core_int_top__DOT__u_node__DOT__dec_flight_q &&
        root->core_int_top__DOT__u_node__DOT__stage_valid) {
      acct_.stage_waits.push_back(t);
    }
    if (top_->step_valid_o) {
      acct_.steps.push_back({t, int(top_->step_symbol_o), bool(top_->step_all_frozen_o)});
    }
    // The scheduler sees the symbol of walked survivors only
    if (top_->probe_surv_valid_o) {
      acct_.survs.push_back({t, int(root->core_int_top__DOT__u_seq__DOT__u_sched__DOT__surv_symbol_i),
                             bool(top_->probe_surv_node_o), bool(top_->probe_surv_node_end_o)});
    }
    if (top_->end_valid_o && !acct_.end_seen) {
      acct_.end = t;
      acct_.end_seen = true;
    }
    if (top_->res_valid_o && top_->res_ready_i && top_->res_last_o && !acct_.result_seen) {
      acct_.result = t;
      acct_.result_seen = true;
    }
  }

  const Record& record() const { return acct_; }

  // Encoding of PHASE_RUN in cfy_node
  static constexpr int kPhaseRun = 1;

 private:
  Record acct_;
#endif

  std::mt19937_64 rng_;
  std::unique_ptr<Vcore_int_top> top_;
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int printed_ = 0;
  bool ready_always_ = false;
  int budget_ = 0;
};

// Cycles from the last LLR to the result of the (1024, 480) code
constexpr int kLongCodewordBudget = 2000;

#ifdef CORE_INT_ACCT
// ============================================================================
// Cycle account of sweep candidates
// ============================================================================

// One candidate of the top-level parameter sweep, written by +dump_jobs=
struct SweepCase {
  int job = 0, n = 0, l = 0, m = 0, q = 1, k = 0, crc_len = 0, fast = 0;
  uint32_t et = 0;
  long measured = 0, budget = 0;
  std::vector<int> frozen, llr;
};

std::vector<SweepCase> read_cases(const std::string& path) {
  std::vector<SweepCase> cases;
  std::FILE* file = std::fopen(path.c_str(), "r");
  if (!file) {
    std::printf("FAIL cannot open %s\n", path.c_str());
    std::exit(1);
  }
  std::string line;
  int ch;
  while (true) {
    line.clear();
    while ((ch = std::fgetc(file)) != EOF && ch != '\n') line.push_back(char(ch));
    if (line.empty() && ch == EOF) break;
    if (line.empty() || line[0] == '#') continue;
    SweepCase c;
    size_t at = 0;
    int fields = 0;
    while (at < line.size()) {
      size_t end = line.find(' ', at);
      if (end == std::string::npos) end = line.size();
      std::string item = line.substr(at, end - at);
      at = end + 1;
      size_t eq = item.find('=');
      if (eq == std::string::npos) continue;
      std::string key = item.substr(0, eq), value = item.substr(eq + 1);
      fields++;
      if (key == "job") c.job = std::stoi(value);
      else if (key == "n_log2") c.n = std::stoi(value);
      else if (key == "l_log2") c.l = std::stoi(value);
      else if (key == "m_log2") c.m = std::stoi(value);
      else if (key == "q") c.q = std::stoi(value);
      else if (key == "k") c.k = std::stoi(value);
      else if (key == "crc_len") c.crc_len = std::stoi(value);
      else if (key == "et") c.et = uint32_t(std::stoul(value));
      else if (key == "fast") c.fast = std::stoi(value);
      else if (key == "measured") c.measured = std::stol(value);
      else if (key == "budget") c.budget = std::stol(value);
      else if (key == "frozen") {
        for (char b : value) c.frozen.push_back(b == '1');
      } else if (key == "llr") {
        size_t p = 0;
        while (p < value.size()) {
          size_t comma = value.find(',', p);
          if (comma == std::string::npos) comma = value.size();
          c.llr.push_back(std::stoi(value.substr(p, comma - p)));
          p = comma + 1;
        }
      } else {
        fields--;
      }
    }
    if (fields != 13 || int(c.frozen.size()) != (1 << c.n) || int(c.llr.size()) != (1 << c.n)) {
      std::printf("FAIL unparsed case line in %s: %.60s\n", path.c_str(), line.c_str());
      std::exit(1);
    }
    cases.push_back(c);
  }
  std::fclose(file);
  return cases;
}

Candidate case_candidate(const SweepCase& sc) {
  Candidate c;
  c.n = sc.n;
  c.l = sc.l;
  c.m = sc.m;
  c.q = sc.q;
  c.k = sc.k;
  c.tag = sc.job % 256;
  c.noisy = true;
  c.fast = sc.fast;
  c.frozen = sc.frozen;
  c.y = sc.llr;
  c.u.assign(1 << sc.n, 0);
  cfy::CodeParams cp;
  cfy::ListParams lp;
  model_params(c, cp, lp);
  lp.et_threshold = sc.et;
  cfy::DecResult r = cfy::decode_fixed(cp, lp, c.y, &c.trace);
  c.et_threshold = sc.et;
  c.directed = true;
  c.expect_et = r.early_term;
  c.offset = r.offset;
  c.payload.assign(r.payload.begin(), r.payload.end());
  return c;
}

int floor_log2(int value) {
  int result = 0;
  while ((2 << result) <= value) ++result;
  return result;
}

// A walked symbol or a node, with its share of the per-unit budget: the
// chunks of its ops, and the per-symbol or per-node steps
struct Segment {
  int symbol = 0, count = 1, size = 0, level = 0, splits = 0;
  bool node = false, all_frozen = false, last = false;
  cfy::NodeClass cls = cfy::NodeClass::Mixed;
  int ops = 0, steps = 0;
  // cycles: first op, last op, last capture, first step, last survivors, next segment
  int64_t begin = -1, last_op = -1, capture = -1, decision = -1, survivors = -1, next = -1;
  int held[3] = {0, 0, 0};
  int stage_waits = 0;
};

// Totals of one row of the account
struct Tally {
  int count = 0;
  long budget = 0, measured = 0, ops = 0, capture = 0, sums = 0, decisions = 0, end = 0, walk = 0, stage = 0;
  long held[3] = {0, 0, 0};
  long excess() const { return measured - budget; }
};

const char* class_name(cfy::NodeClass cls) {
  switch (cls) {
    case cfy::NodeClass::Rate0: return "rate-0";
    case cfy::NodeClass::Rate1: return "rate-1";
    case cfy::NodeClass::Rep: return "REP";
    case cfy::NodeClass::Spc: return "SPC";
    default: return "walked";
  }
}

// Returns the number of checks of the account that failed
int account(const SweepCase& sc, const Candidate& c, const Bench::Record& rec, bool detail) {
  const int second[] = {0, 1, 3, 6};
  const int scombs[] = {0, 1, 2};
  int n = 1 << c.n, l = 1 << c.l, leaf = c.n - c.m;
  int width = 128 >> c.l, read = std::min(width, 32), one_bit = 1 + second[c.l] + 1;
  int failed = 0;
  auto check = [&](bool ok, const std::string& what) {
    if (!ok) {
      std::printf("  FAIL account of job %d: %s\n", sc.job, what.c_str());
      failed++;
    }
  };

  // Segments in walk order, from the model's trace
  std::vector<Segment> segs;
  size_t si = 0, ni = 0;
  const cfy::Trace& t = c.trace;
  while (si < t.symbols.size() || ni < t.nodes.size()) {
    Segment g;
    if (ni < t.nodes.size() && (si >= t.symbols.size() || t.nodes[ni].symbol < t.symbols[si].symbol)) {
      const cfy::TraceNode& tn = t.nodes[ni++];
      g.node = true;
      g.symbol = tn.symbol;
      g.count = tn.symbols;
      g.size = tn.size;
      g.level = tn.level;
      g.cls = tn.cls;
      g.last = tn.last_subtree;
    } else {
      const cfy::TraceSymbol& ts = t.symbols[si++];
      g.symbol = ts.symbol;
      g.level = leaf;
      g.all_frozen = ts.all_frozen;
      g.last = ts.symbol == (n >> c.m) - 1;
    }
    int first = g.symbol > 0 ? leaf - floor_log2(g.symbol ^ (g.symbol - 1)) : 1;
    for (int at = std::max(2, first); at <= g.level; ++at) {
      int chunk = at == 2 ? read : width;
      g.ops += ((n >> at) + chunk - 1) / chunk;
    }
    if (g.node && g.level == 1) g.ops += (g.size + read - 1) / read;
    if (!g.node) {
      g.steps = g.all_frozen ? 0 : scombs[c.m] + 2 + second[c.l] + 1;
    } else if (g.cls == cfy::NodeClass::Rep) {
      g.steps = 2 + one_bit;
    } else if (g.cls == cfy::NodeClass::Rate1) {
      g.splits = std::min(l - 1, g.size);
      g.steps = 4 + g.splits * one_bit;
    } else if (g.cls == cfy::NodeClass::Spc) {
      g.splits = std::min(l, g.size) - 1;
      g.steps = 4 + g.splits * one_bit;
    }
    segs.push_back(g);
  }
  std::vector<int> seg_of(n >> c.m, -1);
  for (size_t i = 0; i < segs.size(); i++) {
    for (int s = 0; s < segs[i].count; s++) seg_of[segs[i].symbol + s] = int(i);
  }

  // Events onto segments
  for (const auto& is : rec.issues) {
    if (is.symbol >= int(seg_of.size()) || seg_of[is.symbol] < 0) continue;
    Segment& g = segs[seg_of[is.symbol]];
    if (g.begin < 0) g.begin = int64_t(is.cycle);
    g.last_op = int64_t(is.cycle);
  }
  size_t capture_index = 0;
  for (Segment& g : segs) {
    if (!g.node || capture_index >= rec.cap_last.size()) continue;
    g.capture = int64_t(rec.cap_last[capture_index++]);
  }
  for (const auto& st : rec.steps) {
    if (st.symbol >= int(seg_of.size()) || seg_of[st.symbol] < 0) continue;
    Segment& g = segs[seg_of[st.symbol]];
    if (g.decision < 0 && !st.all_frozen) g.decision = int64_t(st.cycle);
  }
  // Node ends come back in walk order, short-path updates included
  size_t node_index = 0;
  for (const auto& sv : rec.survs) {
    if (!sv.node || !sv.node_end) continue;
    while (node_index < segs.size() && !segs[node_index].node) node_index++;
    if (node_index == segs.size()) break;
    segs[node_index++].survivors = int64_t(sv.cycle);
  }
  check(rec.pcms_seen && rec.end_seen && rec.result_seen, "no PCMS start, candidate end or result");
  check(!c.expect_et, "the candidate stopped early, which the sweep does not measure");
  for (size_t i = 0; i < segs.size(); i++) {
    check(segs[i].begin >= 0, "segment at symbol " + std::to_string(segs[i].symbol) + " issued no op");
    segs[i].next = i + 1 < segs.size() ? segs[i + 1].begin : int64_t(rec.end);
    check(segs[i].next > segs[i].begin, "segment at symbol " + std::to_string(segs[i].symbol) +
                                            " does not come before the next");
  }
  for (const Segment& g : segs) {
    if (!g.node) continue;
    bool short_zero = g.cls == cfy::NodeClass::Rate0 && !g.last;
    check(g.capture > g.last_op && g.survivors > g.capture && (short_zero || g.survivors < g.next),
          "node at symbol " + std::to_string(g.symbol) + " has its capture or end out of order");
  }
  if (failed) return failed;
  for (Segment& g : segs) {
    if (!g.node || g.capture < 0) continue;
    for (uint64_t w : rec.stage_waits) {
      if (int64_t(w) > g.capture && int64_t(w) <= g.survivors) g.stage_waits++;
    }
  }
  size_t hold_index = 0;
  for (Segment& g : segs) {
    while (hold_index < rec.holds.size() && int64_t(rec.holds[hold_index].cycle) < g.next) {
      if (int64_t(rec.holds[hold_index].cycle) >= g.begin) g.held[rec.holds[hold_index].cause]++;
      hold_index++;
    }
  }

  // Rows: nodes by class, size and path, walked symbols by kind and the
  // segment before them
  std::map<std::string, Tally> rows;
  long decode = 0, budget_steps = 0;
  std::string previous = "start";
  for (Segment& g : segs) {
    long measured = long(g.next - g.begin);
    long budget = g.ops + g.steps;
    decode += measured;
    budget_steps += budget;
    bool short_zero = g.node && g.cls == cfy::NodeClass::Rate0 && !g.last;
    char key[96];
    if (g.node) {
      std::snprintf(key, sizeof key, "1 %-6s %4d %s", class_name(g.cls), g.size,
                    short_zero ? "short" : (g.last ? "last" : "long"));
    } else {
      std::snprintf(key, sizeof key, "2 %-6s after %s", g.all_frozen ? "frozen" : "info", previous.c_str());
    }
    Tally& r = rows[key];
    r.count++;
    r.budget += budget;
    r.measured += measured;
    for (int h = 0; h < 3; h++) r.held[h] += g.held[h];
    if (g.node) {
      // Phases: the ops down to the node, the capture, the sums up to the
      // first one-bit decision (an update ahead of it included), the
      // decisions to the last survivors, and the cycles from the cycle after
      // the survivors to the next op. The sums are allowed 2 cycles (REP) or
      // 4 (rate-1 and SPC), every decision its one-bit pruning, and the
      // capture and the node end nothing.
      long ops = (g.last_op + 1 - g.begin) - g.ops;
      r.ops += ops;
      if (short_zero) {
        r.end += measured - budget - ops;
      } else {
        check(g.capture >= 0 && g.survivors >= 0, "node at symbol " + std::to_string(g.symbol) +
                                                      " has no capture or last survivors");
        int allowance = g.cls == cfy::NodeClass::Rep ? 2 : (g.cls == cfy::NodeClass::Rate0 ? 0 : 4);
        int decisions = g.cls == cfy::NodeClass::Rep ? 1 : g.splits;
        int64_t decision = decisions > 0 ? g.decision : g.survivors + 1;
        check(decisions == 0 || (g.decision > g.capture && g.decision <= g.survivors),
              "node at symbol " + std::to_string(g.symbol) + " has its first decision out of order");
        r.capture += g.capture - g.last_op;
        r.stage += g.stage_waits;
        r.sums += (decision - 1 - g.capture) - allowance - g.stage_waits;
        r.decisions += (g.survivors + 1 - decision) - long(decisions) * one_bit;
        r.end += g.next - g.survivors - 1;
      }
      if (detail) {
        std::printf("    node %-6s Nv %4d at symbol %4d: cycles %4ld budget %4ld (ops %d, steps %d), first op %lld, "
                    "last op %+lld, capture %+lld, first decision %+lld, last survivors %+lld, next op %+lld\n",
                    class_name(g.cls), g.size, g.symbol, measured, budget, g.ops, g.steps, (long long)g.begin,
                    (long long)(g.last_op - g.begin), (long long)(g.capture - g.last_op),
                    (long long)(g.decision - g.capture), (long long)(g.survivors - g.capture),
                    (long long)(g.next - g.survivors));
      }
    } else {
      r.walk += measured - budget - g.held[0] - g.held[1] - g.held[2];
    }
    previous = g.node ? std::string(short_zero ? "rate-0 short" : class_name(g.cls)) : "walked";
  }

  for (const auto& kv : rows) {
    const Tally& r = kv.second;
    check(r.ops + r.capture + r.sums + r.stage + r.decisions + r.end + r.held[0] + r.held[1] + r.held[2] + r.walk ==
              r.excess() + (kv.first[0] == '1' ? r.held[0] + r.held[1] + r.held[2] : 0),
          "the parts of row " + kv.first.substr(2) + " do not add up to its excess");
  }
  long head = long(segs.front().begin) - long(rec.pcms_start);
  long tail = long(rec.result) - long(rec.end);
  long pcms_budget = n / 32 + 8;
  long budget = pcms_budget + budget_steps + 100;
  long measured = head + decode + tail;
  check(budget == sc.budget, "budget " + std::to_string(budget) + " against the sweep's " + std::to_string(sc.budget));

  std::printf("job %d: N %d, L %d, M %d, q %d, K %d, kinds %d, %zu walked symbols and %zu nodes\n", sc.job, n, l,
              1 << c.m, c.q, c.k, c.fast, t.symbols.size(), t.nodes.size());
  std::printf("  %-28s %5s %7s %8s %7s %6s %7s %6s %6s %9s %6s %6s %6s %6s %6s\n", "segment", "count",
              "budget", "measured", "excess", "ops", "capture", "sums", "stage", "decisions", "end", "held-0",
              "held-d", "held-p", "walk");
  for (const auto& kv : rows) {
    const Tally& r = kv.second;
    std::printf("  %-28s %5d %7ld %8ld %+7ld %+6ld %+7ld %+6ld %+6ld %+9ld %+6ld %6ld %6ld %6ld %+6ld\n",
                kv.first.c_str() + 2, r.count, r.budget, r.measured, r.excess(), r.ops, r.capture, r.sums, r.stage,
                r.decisions, r.end, r.held[2], r.held[1], r.held[0], r.walk);
  }
  std::printf("  %-32s %6s %8ld %8ld %+7ld\n", "head (PCMS start to first op)", "", pcms_budget, head,
              head - pcms_budget);
  std::printf("  %-32s %6s %8ld %8ld %+7ld\n", "walk (first op to candidate end)", "", budget_steps, decode,
              decode - budget_steps);
  std::printf("  %-32s %6s %8ld %8ld %+7ld\n", "tail (candidate end to result)", "", 100L, tail, tail - 100);
  std::printf("  %-32s %6s %8ld %8ld %+7ld\n", "decode core", "", budget, measured, measured - budget);
  std::printf("  %-32s %6s %8ld %8ld %+7ld\n", "top-level sweep", "", sc.budget, sc.measured,
              sc.measured - sc.budget);
  std::printf("  job %d: excess %+ld in the sweep, %+ld in the decode core, %+ld outside it\n", sc.job,
              sc.measured - sc.budget, measured - budget, sc.measured - measured);
  return failed;
}
#endif

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int count = 40;
  int fast_count = 80;
  bool perf = false;
  bool print_nodes = false;
#ifdef CORE_INT_ACCT
  std::string cases_path;
  bool detail = false;
#endif
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--count=", 0) == 0) count = std::stoi(arg.substr(8));
    if (arg == "--perf") perf = true;
    if (arg == "--nodes") print_nodes = true;
    if (arg.rfind("--fast-count=", 0) == 0) fast_count = std::stoi(arg.substr(13));
#ifdef CORE_INT_ACCT
    if (arg.rfind("--cases=", 0) == 0) cases_path = arg.substr(8);
    if (arg == "--detail") detail = true;
#endif
  }
#ifdef CORE_INT_ACCT
  // Sweep candidates, each on its own bench as the sweep runs one job at a time
  if (!cases_path.empty()) {
    int failed = 0;
    std::vector<SweepCase> cases = read_cases(cases_path);
    for (const SweepCase& sc : cases) {
      Candidate c = case_candidate(sc);
      Bench bench(seed ^ 0x77);
      bench.set_ready_always(true);
      bench.run({c});
      failed += bench.failures() + account(sc, c, bench.record(), detail);
    }
    std::printf("core integration: %zu sweep candidates accounted, %d failures\n%s\n", cases.size(), failed,
                failed == 0 && !cases.empty() ? "PASS" : "FAIL");
    return failed == 0 && !cases.empty() ? 0 : 1;
  }
#endif
  std::printf("core integration: seed %llu\n", (unsigned long long)seed);
  std::mt19937_64 rng(seed);
  std::vector<Candidate> list;
  int tag = 0;
  for (int m = 0; m <= 2; m++) {
    for (int n : {5, 7, 10}) list.push_back(make_candidate(rng, n, 0, m, tag++, true));
  }
  for (int m = 0; m <= 2; m++) {
    for (int l = 1; l <= 3; l++) list.push_back(make_candidate(rng, 5 + rng() % 6, l, m, tag++, false));
  }
  for (int i = 0; i < count; i++) {
    int l = rng() % 4;
    list.push_back(make_candidate(rng, 5 + rng() % 6, l, rng() % 3, tag++ % 256, l == 0));
  }
  if (perf) {
    // Budget workloads: cycles from candidate start to candidate end
    list.clear();
    struct Shape {
      int n, l, m, q, k;
    };
    for (Shape sh : {Shape{10, 2, 2, 4, 480}, Shape{9, 3, 2, 8, 140}, Shape{8, 3, 2, 8, 80},
                     Shape{10, 0, 0, 1, 512}}) {
      Candidate c = make_candidate(rng, sh.n, sh.l, sh.m, tag++, false);
      c.q = sh.q;
      c.k = sh.k;
      c.frozen = polar_frozen(sh.n, sh.k, rng, false);
      c.u.assign(1 << sh.n, 0);
      c.payload.clear();
      for (int i = 0; i < (1 << sh.n); i++) {
        if (!c.frozen[i]) {
          c.u[i] = rng() % 2;
          c.payload.push_back(c.u[i]);
        }
      }
      std::vector<int> x = encode(c.u, 0, 1 << sh.n);
      for (int i = 0; i < (1 << sh.n); i++) c.y[i] = x[i] ? -31 : 31;
#ifdef CORE_INT_FAST
      // Every workload with every kind off and on, pruned from the model
      for (int fast : {0, 0xF}) {
        c.fast = fast;
        model_expect(c, rng, false);
        list.push_back(c);
      }
      continue;
#endif
      list.push_back(c);
    }
  }
  // Look-ahead cases checked against the model: every L and M, sizes where
  // the g after a decision is a leaf, one chunk or several chunks, forks
  // from shared sources and dying paths at L > 1, and early termination
  // while the next g is computed ahead
  if (!perf) {
    for (int m = 0; m <= 2; m++) {
      for (int l = 0; l <= 3; l++) {
        for (int n : {6, 10}) {
          Candidate c = make_candidate(rng, n, l, m, tag++ % 256, true);
          model_expect(c, rng, false);
          list.push_back(c);
        }
        // A clean channel ends with an offset too small for a threshold
        // below it, so draw again until the model stops early
        Candidate c;
        for (int tries = 0; tries < 16 && !c.expect_et; tries++) {
          c = make_candidate(rng, 8, l, m, tag % 256, true);
          model_expect(c, rng, true);
        }
        tag++;
        list.push_back(c);
      }
    }
  }
#ifdef CORE_INT_FAST
  // Fast-node candidates against the model, every kind on or a random set.
  // A node of level 1 needs the pass op of cfy_mpu, so codes with one are
  // drawn again and counted.
  if (!perf) {
    list.clear();
    std::mt19937_64 frng(seed ^ 0xfa57ULL);
    int level1 = 0;
    auto draw = [&](int n, int l, int m, int fast, bool early) {
      for (int tries = 0; tries < 64; tries++) {
        Candidate c = make_candidate(frng, n, l, m, tag % 256, true);
        if (frng() % 2) c.frozen = polar_frozen(n, c.k, frng, false);
        c.fast = fast;
        model_expect(c, frng, early);
        bool pass_node = false;
        for (const cfy::TraceNode& tn : c.trace.nodes) pass_node |= tn.level == 1;
        if (pass_node) {
          level1++;
          continue;
        }
        if (early && !c.expect_et && tries < 63) continue;
        tag++;
        return c;
      }
      Candidate c = make_candidate(frng, n, l, m, tag++ % 256, true);
      model_expect(c, frng, false);
      return c;
    };
    for (int m = 0; m <= 2; m++) {
      for (int l = 0; l <= 3; l++) {
        for (int n : {6, 7, 8, 10}) list.push_back(draw(n, l, m, 0xF, false));
        list.push_back(draw(8, l, m, 0xF, true));
      }
    }
    for (int i = 0; i < fast_count; i++) {
      int fast = frng() % 3 ? 0xF : int(frng() % 16);
      list.push_back(draw(5 + frng() % 6, frng() % 4, frng() % 3, fast, frng() % 4 == 0));
    }
    size_t nodes = 0;
    for (const Candidate& c : list) nodes += c.trace.nodes.size();
    std::printf("core integration: %zu fast-node candidates, %zu nodes in the model, %d codes with "
                "a level-1 node drawn again\n",
                list.size(), nodes, level1);
  }
#else
  (void)fast_count;
#endif
  Bench bench(seed ^ 0x77);
  bench.set_ready_always(perf);
  if (perf) bench.set_budget(kLongCodewordBudget);
  bench.run(list);
#ifdef CORE_INT_FAST
  if (perf || print_nodes) bench.print_nodes();
  std::printf("core integration: %llu symbols and %llu node steps checked against the model\n",
              (unsigned long long)bench.symbol_checks_, (unsigned long long)bench.step_checks_);
#endif
  std::printf("core integration: %zu candidates, %d failures\n%s\n", list.size(), bench.failures(),
              bench.failures() == 0 ? "PASS" : "FAIL");
  return bench.failures() == 0 ? 0 : 1;
}
