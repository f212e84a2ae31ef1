// ============================================================================
// path_tb.cpp : partial sums, CRC, selection and result stream testbench
// ============================================================================

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vpath_tb_top.h"
#include "verilated.h"

namespace {

// ============================================================================
// Sizes and encodings
// ============================================================================

// Capacity of the RTL build, from the same define as the package
#ifdef CFY_REDUCED
constexpr int kSlotW = 2;
constexpr int kLanes = 64;
constexpr int kLog2Nmax = 8;
#else
constexpr int kSlotW = 3;
constexpr int kLanes = 128;
constexpr int kLog2Nmax = 10;
#endif
constexpr int kLmax = 1 << kSlotW;
constexpr unsigned kSlotMask = kLmax - 1;
constexpr int kEntryW = 1 + kSlotW + 4;
constexpr unsigned kEntryActive = 1u << (kEntryW - 1);
constexpr int kBeatBits = 128;

// Single bits of a port, narrow or wide
template <size_t N>
int port_bit(const VlWide<N>& word, int bit) {
  return static_cast<int>((word[bit / 32] >> (bit % 32)) & 1u);
}
int port_bit(uint64_t word, int bit) { return static_cast<int>((word >> bit) & 1u); }

template <size_t N>
void clear_port(VlWide<N>& word) {
  for (size_t w = 0; w < N; w++) word[w] = 0;
}
void clear_port(uint64_t& word) { word = 0; }

template <size_t N>
void set_port_bit(VlWide<N>& word, int bit) {
  word[bit / 32] |= 1u << (bit % 32);
}
void set_port_bit(uint64_t& word, int bit) { word |= 1ull << bit; }
constexpr int kPmW = 12;
constexpr uint64_t kWaitLimit = 200000;
constexpr int kCrcW = 32;

// Fast-node classes, as node_class_e
enum NodeKind { kRate0 = 1, kRate1 = 2, kRep = 3, kSpc = 4 };

struct Node {
  int kind = kRate0;
  int base = 0;
  int log2 = 1;
};

enum EndKind { kDecoded = 0, kEarlyTerm = 1, kAborted = 2, kSkipped = 3 };
enum Status { kCrcPass = 0, kCrcFail = 1, kStEarlyTerm = 2, kMalformed = 3, kStAborted = 7 };

struct Config {
  int n_log2 = 5;
  int l_log2 = 0;
  int m_log2 = 0;
  int k = 1;
  int crc_len = 0;
  uint32_t poly = 0;
  uint32_t init = 0;
  uint32_t id = 0;
  uint32_t et = 0;
  int tag = 0;
  int index = 0;
  bool comb = false;
};

struct Record {
  int status = 0;
  int tag = 0;
  int index = 0;
  int payload_bits = 0;
  int crc_pass = 0;
  int early_term = 0;
  int comb = 0;
  int position = 0;
  int best_pm = 0;
  uint32_t offset = 0;
  std::vector<uint8_t> payload;
};

// ============================================================================
// Code arithmetic
// ============================================================================

// x = u F^{(x)n} in natural order
std::vector<uint8_t> polar(std::vector<uint8_t> v) {
  for (size_t h = 1; h < v.size(); h <<= 1) {
    for (size_t i = 0; i < v.size(); i++) {
      if ((i & h) == 0) v[i] ^= v[i + h];
    }
  }
  return v;
}

int id_bit(uint32_t id, int t) { return t < 16 ? static_cast<int>((id >> t) & 1u) : 0; }

// CRC register after all K information bits, CRC bits unmasked by the identifier
uint32_t crc_check(const Config& c, const std::vector<uint8_t>& info) {
  if (c.crc_len == 0) return 0;
  uint64_t mask = (1ull << c.crc_len) - 1;
  uint64_t r = c.init & mask;
  uint64_t poly = c.poly & mask;
  int k = static_cast<int>(info.size());
  for (int i = 0; i < k; i++) {
    int b = info[i];
    if (i >= k - c.crc_len) b ^= id_bit(c.id, k - 1 - i);
    int t = b ^ static_cast<int>((r >> (c.crc_len - 1)) & 1u);
    r = (r << 1) & mask;
    if (t) r ^= poly;
  }
  return static_cast<uint32_t>(r);
}

// MSB-aligned CRC register after the first bits of the K information bits,
// as the RTL keeps it
uint32_t crc_prefix(const Config& c, const std::vector<uint8_t>& bits) {
  if (c.crc_len == 0) return 0;
  uint64_t mask = (1ull << c.crc_len) - 1;
  uint64_t r = c.init & mask;
  uint64_t poly = c.poly & mask;
  for (size_t i = 0; i < bits.size(); i++) {
    int b = bits[i];
    int a = static_cast<int>(i);
    if (a >= c.k - c.crc_len) b ^= id_bit(c.id, c.k - 1 - a);
    int t = b ^ static_cast<int>((r >> (c.crc_len - 1)) & 1u);
    r = (r << 1) & mask;
    if (t) r ^= poly;
  }
  return static_cast<uint32_t>(r << (kCrcW - c.crc_len));
}

// Information bits of a valid frame: payload, then the CRC with the identifier
std::vector<uint8_t> make_frame(const Config& c, std::mt19937_64& gen) {
  int p = c.k - c.crc_len;
  std::vector<uint8_t> a(c.k, 0);
  for (int i = 0; i < p; i++) a[i] = gen() & 1u;
  if (c.crc_len > 0) {
    uint64_t mask = (1ull << c.crc_len) - 1;
    uint64_t r = c.init & mask;
    uint64_t poly = c.poly & mask;
    for (int i = 0; i < p; i++) {
      int t = a[i] ^ static_cast<int>((r >> (c.crc_len - 1)) & 1u);
      r = (r << 1) & mask;
      if (t) r ^= poly;
    }
    for (int j = 0; j < c.crc_len; j++) {
      a[p + j] = static_cast<uint8_t>(((r >> (c.crc_len - 1 - j)) & 1u) ^ id_bit(c.id, c.crc_len - 1 - j));
    }
  }
  return a;
}

// ============================================================================
// Testbench
// ============================================================================

class Bench {
 public:
  Bench(uint64_t seed) : seed_(seed), gen_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(seed & 0x7fffffff));
    dut_ = std::make_unique<Vpath_tb_top>(ctx_.get());
  }

  bool chance(unsigned pct) { return gen_() % 100 < pct; }
  int below(int n) { return n > 0 ? static_cast<int>(gen_() % static_cast<uint64_t>(n)) : 0; }

  void fail(const char* what, long a = 0, long b = 0) {
    if (ok_) {
      std::printf("FAIL seed=%" PRIu64 " cycle=%" PRIu64 " candidate=%d: %s (%ld, %ld)\n", seed_,
                  cycle_, cand_count_, what, a, b);
      std::printf("  config N=%d L=%d M=%d K=%d c=%d\n", 1 << cfg_.n_log2, 1 << cfg_.l_log2,
                  1 << cfg_.m_log2, cfg_.k, cfg_.crc_len);
    }
    ok_ = false;
  }

  bool ok() const { return ok_; }

  // --------------------------------------------------------------------------
  // Clocking
  // --------------------------------------------------------------------------

  void reset() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    clear_pulses();
    dut_->res_ready_i = 0;
    dut_->stage_valid_i = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
  }

  void clear_pulses() {
    dut_->cand_start_i = 0;
    dut_->surv_valid_i = 0;
    dut_->surv_node_i = 0;
    dut_->surv_node_end_i = 0;
    dut_->frozen_valid_i = 0;
    dut_->level_written_i = 0;
    dut_->psum_req_valid_i = 0;
    dut_->psum_l1_req_valid_i = 0;
    dut_->end_valid_i = 0;
  }

  void tick() {
    dut_->res_ready_i = chance(ready_pct_);
    dut_->level_written_i = chance(20);
    dut_->level_written_level_i = static_cast<uint8_t>(below(11));
    dut_->eval();

    if (psum_pending_) check_lanes(dut_->psum_lanes_o, pend_[0]);
    if (l1_pending_) {
      check_lanes(dut_->psum_l1_lo_o, pend_[1]);
      check_lanes(dut_->psum_l1_hi_o, pend_[2]);
    }
    psum_pending_ = dut_->psum_req_valid_i;
    l1_pending_ = dut_->psum_l1_req_valid_i;
    pend_ = req_;
    if (dut_->early_term_o) {
      early_term_cycle_ = cycle_;
      early_term_count_++;
    }
    if (dut_->sel_valid_o) sel_count_++;
    if (dut_->res_valid_o && dut_->res_ready_i) collect_beat();
    bool release = watch_stage();

    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
    if (release) {
      dut_->stage_valid_i = 0;
      stage_on_ = false;
    }
    clear_pulses();
  }

  // --------------------------------------------------------------------------
  // Node staging register, held as cfy_node holds it
  // --------------------------------------------------------------------------

  // Samples the handshake of the current cycle. Returns whether the staging
  // register is free from the next cycle: both units have taken it, or a
  // candidate start clears it.
  bool watch_stage() {
    bool path = dut_->stage_path_taken_o;
    bool crc = dut_->stage_crc_taken_o;
    if (dut_->node_psum_done_o) {
      if (!psum_done_due_) fail("node_psum_done_o without a node end");
      psum_done_due_ = false;
      psum_done_cycle_ = cycle_;
      psum_done_count_++;
    }
    if (!stage_on_) {
      if (path || crc) fail("stage taken while no stage is held", path, crc);
      return false;
    }
    if (path) {
      if (path_taken_) fail("stage_path_taken_o twice");
      path_taken_ = true;
      path_cycle_ = cycle_;
    }
    if (crc) {
      if (crc_taken_) fail("stage_crc_taken_o twice");
      crc_taken_ = true;
      crc_cycle_ = cycle_;
    }
    if (dut_->cand_start_i) {
      psum_done_due_ = false;
      return true;
    }
    return path_taken_ && crc_taken_;
  }

  template <size_t N>
  static void set_wide_bit(VlWide<N>& word, int bit, int value) {
    if (value) word[bit / 32] |= 1u << (bit % 32);
  }

  // Drives the staging register from the next edge on
  void start_stage(const Node& nd, bool last, const std::vector<uint8_t>& active,
                   const std::vector<int>& origin, const std::vector<std::vector<uint8_t>>& u,
                   const std::vector<std::vector<uint8_t>>& x) {
    dut_->stage_valid_i = 1;
    dut_->stage_kind_i = static_cast<uint8_t>(nd.kind);
    dut_->stage_level_i = static_cast<uint8_t>(cfg_.n_log2 - nd.log2);
    dut_->stage_size_log2_i = static_cast<uint8_t>(nd.log2);
    dut_->stage_base_i = static_cast<uint16_t>(nd.base);
    dut_->stage_last_i = last;
    uint32_t act = 0;
    uint32_t org = 0;
    for (int p = 0; p < kLmax; p++) {
      act |= static_cast<uint32_t>(active[p] ? 1 : 0) << p;
      org |= static_cast<uint32_t>(origin[p]) << (p * kSlotW);
    }
    dut_->stage_active_i = act;
    dut_->stage_origin_i = org;
    clear_port(dut_->stage_u_i);
    clear_port(dut_->stage_x_i);
    for (int p = 0; p < kLmax; p++) {
      for (int e = 0; e < kLanes; e++) {
        set_wide_bit(dut_->stage_u_i, p * kLanes + e, u[p][e]);
        set_wide_bit(dut_->stage_x_i, p * kLanes + e, x[p][e]);
      }
    }
    stage_on_ = true;
    path_taken_ = false;
    crc_taken_ = false;
    psum_done_due_ = true;
    psum_done_count_ = 0;
    stage_cycle_ = cycle_;
  }

  uint32_t dut_crc(int p) const { return dut_->crc_state_o[p]; }

  void wait_ready() {
    uint64_t n = 0;
    while (!dut_->path_ready_o) {
      tick();
      if (++n > kWaitLimit) {
        fail("path_ready_o never rose");
        return;
      }
    }
  }

  // --------------------------------------------------------------------------
  // Result stream
  // --------------------------------------------------------------------------

  static uint64_t field(const VlWide<4>& w, int lsb, int width) {
    uint64_t v = 0;
    for (int b = 0; b < width; b++) {
      int bit = lsb + b;
      v |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return v;
  }

  void collect_beat() {
    const VlWide<4>& d = dut_->res_data_o;
    bool record = dut_->res_record_o;
    bool last = dut_->res_last_o;
    if (record) {
      if (in_payload_) fail("record beat inside a payload");
      current_ = Record{};
      current_.status = static_cast<int>(field(d, 0, 4));
      current_.tag = static_cast<int>(field(d, 4, 8));
      current_.index = static_cast<int>(field(d, 12, 6));
      current_.payload_bits = static_cast<int>(field(d, 18, 11));
      current_.crc_pass = static_cast<int>(field(d, 29, 1));
      current_.early_term = static_cast<int>(field(d, 30, 1));
      current_.comb = static_cast<int>(field(d, 31, 1));
      current_.position = static_cast<int>(field(d, 32, 3));
      current_.best_pm = static_cast<int>(field(d, 35, 12));
      current_.offset = static_cast<uint32_t>(field(d, 47, 20));
      if (field(d, 67, 61) != 0) fail("record bits above the record");
      in_payload_ = !last;
    } else {
      if (!in_payload_) fail("payload beat without a record");
      for (int b = 0; b < kBeatBits; b++) current_.payload.push_back(static_cast<uint8_t>(field(d, b, 1)));
      in_payload_ = !last;
    }
    if (last) finish_record();
  }

  void finish_record() {
    if (expected_.empty()) {
      fail("unexpected result record");
      return;
    }
    Record e = expected_.front();
    expected_.pop_front();
    const Record& g = current_;
    if (g.status != e.status) fail("record status", g.status, e.status);
    if (g.tag != e.tag) fail("record tag", g.tag, e.tag);
    if (g.index != e.index) fail("record index", g.index, e.index);
    if (g.payload_bits != e.payload_bits) fail("record payload_bits", g.payload_bits, e.payload_bits);
    if (g.crc_pass != e.crc_pass) fail("record crc_pass", g.crc_pass, e.crc_pass);
    if (g.early_term != e.early_term) fail("record early_term", g.early_term, e.early_term);
    if (g.comb != e.comb) fail("record comb_updated", g.comb, e.comb);
    if (g.position != e.position) fail("record position", g.position, e.position);
    if (g.best_pm != e.best_pm) fail("record best_pm", g.best_pm, e.best_pm);
    if (g.offset != e.offset) fail("record offset", g.offset, e.offset);
    size_t beats = (e.payload_bits + kBeatBits - 1) / kBeatBits;
    if (g.payload.size() != beats * kBeatBits) fail("payload beat count", g.payload.size() / kBeatBits, beats);
    for (size_t i = 0; i < g.payload.size() && i < beats * kBeatBits; i++) {
      int want = i < e.payload.size() ? e.payload[i] : 0;
      if (g.payload[i] != want) {
        fail("payload bit", static_cast<long>(i), want);
        break;
      }
    }
    records_++;
  }

  // --------------------------------------------------------------------------
  // Partial sums
  // --------------------------------------------------------------------------

  int dut_slot(int p) const { return static_cast<int>((dut_->slot_of_pos_o >> (p * kSlotW)) & kSlotMask); }

  // Left-sibling partial sums of level l for the path at position p, seen by
  // the symbol that follows the decided ones
  std::vector<uint8_t> beta(int p, int level, int next_symbol) const {
    int n = 1 << cfg_.n_log2;
    int size = n >> level;
    int node = (next_symbol << cfg_.m_log2) / size;
    std::vector<uint8_t> u(u_[p].begin() + (node - 1) * size, u_[p].begin() + node * size);
    return polar(u);
  }

  // Partial sums by position, taken at the request, and placed on the slot
  // table of the response cycle
  struct Lookup {
    int level = 0;
    int base = 0;
    std::vector<std::vector<int>> by_position;
  };

  Lookup lookup(int level, int base, int next_symbol) {
    int width = kLanes >> cfg_.l_log2;
    int size = (1 << cfg_.n_log2) >> level;
    Lookup look;
    look.level = level;
    look.base = base;
    look.by_position.assign(kLmax, {});
    for (int p = 0; p < (1 << cfg_.l_log2); p++) {
      if (!active_[p]) continue;
      std::vector<uint8_t> b = beta(p, level, next_symbol);
      for (int j = 0; j < width; j++) {
        int e = base + j;
        look.by_position[p].push_back(e < size ? b[e] : 0);
      }
    }
    return look;
  }

  // Level 1 also goes through the level-1 port, its upper base a random
  // aligned block of the node
  void request(int level, int base, int next_symbol, int hi = -1) {
    req_[0] = lookup(level, base, next_symbol);
    dut_->psum_req_valid_i = 1;
    dut_->psum_req_level_i = static_cast<uint8_t>(level);
    dut_->psum_req_base_i = static_cast<uint16_t>(base);
    if (level == 1) {
      int blocks = std::max(1, ((1 << cfg_.n_log2) >> 1) / 16);
      if (hi < 0) hi = 16 * below(blocks);
      req_[1] = lookup(1, base, next_symbol);
      req_[2] = lookup(1, hi, next_symbol);
      dut_->psum_l1_req_valid_i = 1;
      dut_->psum_l1_lo_base_i = static_cast<uint16_t>(base);
      dut_->psum_l1_hi_base_i = static_cast<uint16_t>(hi);
    }
    tick();
    requests_++;
  }

  template <typename W>
  void check_lanes(const W& lanes, const Lookup& look) {
    int width = kLanes >> cfg_.l_log2;
    std::vector<int> expect(kLanes, 0);
    std::vector<int> care(kLanes, 0);
    for (int p = 0; p < kLmax; p++) {
      if (look.by_position[p].empty()) continue;
      int s = dut_slot(p);
      if (s >= (1 << cfg_.l_log2)) {
        fail("live position on a slot without lanes", p, s);
        continue;
      }
      for (int j = 0; j < width; j++) {
        expect[s * width + j] = look.by_position[p][j];
        care[s * width + j] = 1;
      }
    }
    for (int j = 0; j < kLanes; j++) {
      if (!care[j]) continue;
      int got = port_bit(lanes, j);
      if (got != expect[j]) {
        std::printf("  lanes got/expected:\n  ");
        for (int i = 0; i < kLanes; i++) {
          std::printf("%d", port_bit(lanes, i));
        }
        std::printf("\n  ");
        for (int i = 0; i < kLanes; i++) std::printf("%c", care[i] ? '0' + expect[i] : '.');
        std::printf("\n");
        fail("psum lane", j, look.level * 10000 + look.base);
        return;
      }
    }
  }

  // One look-up of the left sibling that a node ending at next_symbol
  // completes, its block picked by the cycle count and not drawn, so that
  // the rest of the run sees the same random stream
  void request_sibling(int next_symbol) {
    int leaf = cfg_.n_log2 - cfg_.m_log2;
    int level = leaf - __builtin_ctz(static_cast<unsigned>(next_symbol));
    int width = kLanes >> cfg_.l_log2;
    int size = (1 << cfg_.n_log2) >> level;
    int chunk = std::min(size, width);
    int base = chunk * static_cast<int>(cycle_ % static_cast<uint64_t>(size / chunk));
    request(level, base, next_symbol, base);
  }

  void check_psums(int next_symbol) {
    int leaf = cfg_.n_log2 - cfg_.m_log2;
    int width = kLanes >> cfg_.l_log2;
    for (int level = 1; level <= leaf; level++) {
      int d = leaf - level;
      if (((next_symbol >> d) & 1) == 0) continue;
      int size = (1 << cfg_.n_log2) >> level;
      int chunk = size <= width ? size : width;
      if (chunk > 32 && chunk < size && chance(30)) chunk = 32;
      for (int base = 0; base < size; base += chunk) request(level, base, next_symbol);
    }
  }

  // --------------------------------------------------------------------------
  // Fast nodes
  // --------------------------------------------------------------------------

  // Disjoint nodes of 2M to N/2 positions on their aligned grid, with the
  // frozen set forced to their class
  std::vector<Node> plan_nodes(const Config& c, std::vector<uint8_t>& frozen) {
    std::vector<Node> nodes;
    int n = 1 << c.n_log2;
    int lo = c.m_log2 + 1;
    int hi = c.n_log2 - 1;
    if (lo > hi) return nodes;
    std::vector<uint8_t> used(n, 0);
    int want = 1 + below(4);
    for (int t = 0; t < 4 * want && static_cast<int>(nodes.size()) < want; t++) {
      Node nd;
      nd.log2 = lo + below(hi - lo + 1);
      int size = 1 << nd.log2;
      nd.base = size * below(n / size);
      bool clash = false;
      for (int i = 0; i < size; i++) clash = clash || used[nd.base + i];
      if (clash) continue;
      nd.kind = 1 + below(4);
      if ((nd.kind == kRate1 || nd.kind == kSpc) && size > kLanes) nd.kind = chance(50) ? kRate0 : kRep;
      if (nd.kind == kSpc && size < 4) nd.kind = kRate1;
      for (int i = 0; i < size; i++) {
        used[nd.base + i] = 1;
        int f = 0;
        if (nd.kind == kRate0) f = 1;
        if (nd.kind == kRep) f = i != size - 1;
        if (nd.kind == kSpc) f = i == 0;
        frozen[nd.base + i] = static_cast<uint8_t>(f);
      }
      nodes.push_back(nd);
    }
    return nodes;
  }

  // CRC registers of the live paths against the bit-serial reference over
  // their information bits before position end
  void check_crc(const std::vector<uint8_t>& frozen, int end) {
    for (int p = 0; p < kLmax; p++) {
      if (!active_[p]) continue;
      std::vector<uint8_t> bits;
      for (int i = 0; i < end; i++) {
        if (!frozen[i]) bits.push_back(u_[p][i]);
      }
      uint32_t want = crc_prefix(cfg_, bits);
      if (dut_crc(p) != want) {
        fail("CRC register", p, static_cast<long>(bits.size()));
        std::printf("  got %08x expected %08x\n", dut_crc(p), want);
      }
    }
    crc_checks_++;
  }

  void wait_stage_free() {
    uint64_t n = 0;
    while (stage_on_ && ok_) {
      tick();
      if (++n > kWaitLimit) {
        fail("staging register never taken", path_taken_, crc_taken_);
        return;
      }
    }
  }

  struct NodeFigure {
    int kind = 0;
    int size = 0;
    int m = 0;
    int l = 0;
    int first_entry = 0;
    int path = 0;
    int crc = 0;
    int psum = 0;
  };

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------

  void drive_config(const Config& c) {
    dut_->cfg_n_log2_i = static_cast<uint8_t>(c.n_log2);
    dut_->cfg_l_log2_i = static_cast<uint8_t>(c.l_log2);
    dut_->cfg_m_log2_i = static_cast<uint8_t>(c.m_log2);
    dut_->cfg_k_i = static_cast<uint16_t>(c.k);
    dut_->cfg_crc_len_i = static_cast<uint8_t>(c.crc_len);
    dut_->cfg_crc_poly_i = c.poly;
    dut_->cfg_crc_init_i = c.init;
    dut_->cfg_id_i = static_cast<uint16_t>(c.id);
    dut_->cfg_et_threshold_i = c.et;
    dut_->cfg_tag_i = static_cast<uint8_t>(c.tag);
    dut_->cfg_index_i = static_cast<uint8_t>(c.index);
    dut_->cfg_comb_updated_i = c.comb;
  }

  Config random_config() {
    Config c;
    const int sizes[] = {5, 5, 6, 6, 7, 8, 9, 10};
    c.n_log2 = std::min(sizes[below(8)], kLog2Nmax);
    c.l_log2 = below(kSlotW + 1);
    c.m_log2 = below(3);
    int n = 1 << c.n_log2;
    c.crc_len = chance(20) ? 0 : (chance(50) ? 1 + below(8) : 1 + below(32));
    c.crc_len = std::min(c.crc_len, n / 2);
    c.k = c.crc_len + 1 + below(std::min(n - c.crc_len, 200));
    c.poly = static_cast<uint32_t>(gen_());
    c.init = chance(50) ? 0 : static_cast<uint32_t>(gen_());
    c.id = static_cast<uint32_t>(gen_() & 0xffff);
    c.tag = below(256);
    c.index = below(64);
    c.comb = chance(50);
    return c;
  }

  void push_simple(const Config& c, int status) {
    Record r;
    r.status = status;
    r.tag = c.tag;
    r.index = c.index;
    r.comb = c.comb;
    expected_.push_back(r);
  }

  void skipped() {
    Config c = random_config();
    wait_ready();
    drive_config(c);
    dut_->end_valid_i = 1;
    dut_->end_kind_i = kSkipped;
    dut_->end_status_i = kMalformed;
    push_simple(c, kMalformed);
    tick();
  }

  void candidate(int plan, const Config* forced = nullptr, const std::vector<uint8_t>* forced_frozen = nullptr,
                 const std::vector<Node>* forced_nodes = nullptr) {
    Config c = forced ? *forced : random_config();
    cfg_ = c;
    int n = 1 << c.n_log2;
    int m = 1 << c.m_log2;
    int symbols = n / m;
    int lsize = 1 << c.l_log2;

    // Frozen set, fast nodes and the transmitted frame
    std::vector<uint8_t> frozen(n, 1);
    std::vector<Node> nodes;
    if (forced_frozen) {
      frozen = *forced_frozen;
      nodes = *forced_nodes;
    } else {
      std::vector<int> positions(n);
      for (int i = 0; i < n; i++) positions[i] = i;
      std::shuffle(positions.begin(), positions.end(), gen_);
      for (int i = 0; i < c.k; i++) frozen[positions[i]] = 0;
      if (nodes_enabled_ && chance(60)) {
        std::vector<uint8_t> kept = frozen;
        nodes = plan_nodes(c, frozen);
        int k = static_cast<int>(std::count(frozen.begin(), frozen.end(), 0));
        if (k < 2) {
          frozen = kept;
          nodes.clear();
        } else {
          c.k = k;
          c.crc_len = std::min(c.crc_len, k - 1);
        }
      }
    }
    std::vector<uint8_t> info = make_frame(c, gen_);
    std::vector<uint8_t> truth(n, 0);
    for (int i = 0, a = 0; i < n; i++) {
      if (!frozen[i]) truth[i] = info[a++];
    }
    std::vector<int> node_at(n, -1);
    for (size_t i = 0; i < nodes.size(); i++) node_at[nodes[i].base] = static_cast<int>(i);

    // Offset growth and early termination. Most aborts of a candidate with
    // nodes come inside one.
    int abort_at = plan == kAborted ? below(symbols) : -1;
    if (plan == kAborted && !nodes.empty() && chance(75)) {
      const Node& nd = nodes[below(static_cast<int>(nodes.size()))];
      abort_at = nd.base / m;
    }
    if (plan == kEarlyTerm) c.et = 1 + below(2 * symbols);
    cfg_ = c;

    wait_ready();
    drive_config(c);
    dut_->cand_start_i = 1;
    tick();
    cand_count_++;

    // The level-1 pre-computation keeps the first survivors at least N/32 + 4
    // cycles from the start
    if (nodes_enabled_) {
      for (int g = 0; g < (n >> 5) + 4; g++) tick();
    }

    u_.assign(kLmax, std::vector<uint8_t>(n, 0));
    active_.assign(kLmax, 0);
    active_[0] = 1;
    std::array<int, kLmax> pm{};
    uint32_t offset = 0;
    int true_pos = 0;
    bool et_fired = false;
    bool check_all = n <= 128 || chance(20);
    bool keep_truth = chance(70);
    int end_kind = kDecoded;
    int entries = 0;

    auto drive_pm = [&]() {
      for (int i = 0; i < kLmax; i++) pm[i] = chance(10) ? 4095 : below(6);
      offset += static_cast<uint32_t>(below(4));
      clear_port(dut_->pm_i);
      for (int i = 0; i < kLmax; i++) {
        for (int b = 0; b < kPmW; b++) {
          int bit = i * kPmW + b;
          if ((pm[i] >> b) & 1) set_port_bit(dut_->pm_i, bit);
        }
      }
      dut_->offset_i = offset;
    };

    // A fast node: its steps, then its staging register. Returns true when
    // the candidate ends inside the node.
    auto run_node = [&](const Node& nd) -> bool {
      int size = 1 << nd.log2;
      int first = nd.base / m;
      int next = (nd.base + size) / m;
      bool node_last = next == symbols;

      // Steps: 0 for an all-frozen update, 1 for a one-bit split
      std::vector<int> steps;
      if (nd.kind == kRate0) steps = {0};
      if (nd.kind == kRep) steps = {0, 1};
      if (nd.kind == kRate1) {
        int splits = std::min(lsize - 1, size);
        if (splits == 0) steps = {0};
        else steps.assign(splits, 1);
      }
      if (nd.kind == kSpc) {
        steps.assign(1, 0);
        for (int t = std::min(lsize, size) - 1; t > 0; t--) steps.push_back(1);
      }
      int nsteps = static_cast<int>(steps.size());

      // An abort inside the node comes before a step, while the staging
      // register is held, or after it
      int cut = (abort_at >= first && abort_at < next) ? below(nsteps + 2) : -1;

      std::vector<int> origin(kLmax);
      std::vector<int> decision(kLmax, 0);
      for (int p = 0; p < kLmax; p++) origin[p] = p;
      int et_before = early_term_count_;
      uint64_t end_cycle = 0;
      bool et_due = false;

      for (int k = 0; k < nsteps; k++) {
        if (k == cut) {
          end_kind = kAborted;
          node_cut_++;
          return true;
        }
        bool end = k == nsteps - 1;
        uint64_t surv_bits = 0;
        if (steps[k] == 0) {
          for (int i = 0; i < kLmax; i++) {
            uint64_t e = (active_[i] ? kEntryActive : 0u) | (static_cast<unsigned>(i) << 4);
            surv_bits |= e << (kEntryW * i);
          }
        } else {
          int true_hyp = nd.kind == kRep ? truth[nd.base + size - 1] : below(2);
          std::vector<std::pair<int, int>> pool;
          for (int p = 0; p < kLmax; p++) {
            if (!active_[p]) continue;
            for (int h = 0; h < 2; h++) {
              if (!(keep_truth && p == true_pos && h == true_hyp)) pool.emplace_back(p, h);
            }
          }
          std::shuffle(pool.begin(), pool.end(), gen_);
          int extra = keep_truth ? 1 : 0;
          int count = 1 + below(std::min<int>(lsize, static_cast<int>(pool.size()) + extra));
          if (chance(50)) count = std::min<int>(lsize, static_cast<int>(pool.size()) + extra);
          int true_rank = keep_truth ? below(count) : -1;
          std::vector<std::pair<int, int>> chosen;
          for (int i = 0, q = 0; i < count; i++) {
            chosen.push_back(i == true_rank ? std::make_pair(true_pos, true_hyp) : pool[q++]);
          }
          std::vector<std::vector<uint8_t>> next_u(kLmax, std::vector<uint8_t>(n, 0));
          std::vector<uint8_t> next_active(kLmax, 0);
          std::vector<int> next_origin(kLmax, 0);
          std::vector<int> next_decision(kLmax, 0);
          for (int i = 0; i < count; i++) {
            next_u[i] = u_[chosen[i].first];
            next_active[i] = 1;
            next_origin[i] = origin[chosen[i].first];
            next_decision[i] = chosen[i].second;
            uint64_t e = kEntryActive | (static_cast<unsigned>(chosen[i].first) << 4) |
                         static_cast<unsigned>(chosen[i].second);
            surv_bits |= e << (kEntryW * i);
          }
          for (int i = count; i < kLmax; i++) {
            uint64_t e = (static_cast<unsigned>(below(kLmax)) << 4) | static_cast<unsigned>(below(16));
            surv_bits |= e << (kEntryW * i);
          }
          u_ = next_u;
          active_ = next_active;
          origin = next_origin;
          decision = next_decision;
          true_pos = true_rank;
          node_splits_++;
        }

        drive_pm();
        dut_->surv_valid_i = 1;
        dut_->surv_i = surv_bits;
        dut_->surv_symbol_i = static_cast<uint16_t>(first);
        dut_->surv_frozen_i = static_cast<uint8_t>(steps[k] == 0 ? 0xf : 0xe);
        dut_->surv_all_frozen_i = steps[k] == 0;
        dut_->surv_last_i = node_last && end;
        dut_->surv_node_i = 1;
        dut_->surv_node_end_i = end;
        uint64_t surv_cycle = cycle_;
        tick();
        if (end) {
          end_cycle = surv_cycle;
          et_due = c.et != 0 && offset > c.et && !et_fired;
        }

        // A look-up from the cycle after a split sees its forks. Steps may
        // follow back to back.
        if (steps[k] == 1 && check_all && chance(30)) {
          check_psums(first);
        } else {
          for (int g = below(3); g > 0; g--) tick();
        }
      }

      // Codewords and u bits of the final positions
      std::vector<std::vector<uint8_t>> stage_u(kLmax, std::vector<uint8_t>(kLanes, 0));
      std::vector<std::vector<uint8_t>> stage_x(kLmax, std::vector<uint8_t>(kLanes, 0));
      for (int p = 0; p < kLmax; p++) {
        std::vector<uint8_t> nu(size, 0);
        if (nd.kind == kRep) nu[size - 1] = static_cast<uint8_t>(decision[p]);
        if (nd.kind == kRate1 || nd.kind == kSpc) {
          for (int i = 0; i < size; i++) nu[i] = gen_() & 1u;
          if (keep_truth && p == true_pos) {
            for (int i = 0; i < size; i++) nu[i] = truth[nd.base + i];
          }
          if (nd.kind == kSpc) nu[0] = 0;
        }
        std::vector<uint8_t> nx = polar(nu);
        if (nd.kind == kRate1 || nd.kind == kSpc) {
          for (int i = 0; i < size; i++) {
            stage_u[p][i] = nu[i];
            stage_x[p][i] = nx[i];
          }
        }
        if (nd.kind == kRep) {
          stage_u[p][0] = static_cast<uint8_t>(decision[p]);
          stage_x[p][0] = static_cast<uint8_t>(decision[p]);
        }
        if (active_[p]) {
          for (int i = 0; i < size; i++) u_[p][nd.base + i] = nu[i];
        } else {
          origin[p] = below(kLmax);
          for (int i = 0; i < kLanes; i++) {
            stage_u[p][i] = gen_() & 1u;
            stage_x[p][i] = gen_() & 1u;
          }
        }
      }
      int node_entries = 0;
      if (nd.kind == kRate1) node_entries = size / m;
      if (nd.kind == kSpc) node_entries = size / m - (m == 1 ? 1 : 0);
      if (nd.kind == kRep) node_entries = 1;

      // The staging register from the cycle after the last survivors on, or
      // two cycles after them as cfy_node writes it
      if (stage_timing_) {
        while (cycle_ < end_cycle + 2) tick();
      } else {
        // A look-up in the cycle before the staging register has its lanes
        // selected while cfy_path writes the node's codeword
        for (int g = below(4); g > 0; g--) {
          if (g == 1 && !node_last && !et_due) {
            request_sibling(next);
          } else {
            tick();
          }
        }
      }
      NodeFigure figure;
      figure.kind = nd.kind;
      figure.size = size;
      figure.m = m;
      figure.l = lsize;
      figure.first_entry = entries % 8;
      start_stage(nd, node_last, active_, origin, stage_u, stage_x);
      entries += node_entries;
      while (cycle_ <= end_cycle + 1) tick();
      if (early_term_count_ - et_before != (et_due ? 1 : 0) ||
          (et_due && early_term_cycle_ != end_cycle + 1)) {
        fail("early_term_o at a node", early_term_count_ - et_before, et_due);
      }
      if (et_due) {
        et_fired = true;
        end_kind = kEarlyTerm;
        return true;
      }
      if (cut == nsteps) {
        for (int g = below(6); g > 0; g--) tick();
        end_kind = kAborted;
        node_cut_++;
        return true;
      }

      // Look-ups as soon as node_psum_done_o is seen, beside the rest of
      // the node end
      if (!node_last && (check_all || chance(10))) {
        uint64_t w = 0;
        while (psum_done_count_ == 0 && !dut_->node_psum_done_o && ok_) {
          tick();
          if (++w > kWaitLimit) fail("node_psum_done_o never rose");
        }
        check_psums(next);
      }
      wait_stage_free();
      tick();
      tick();
      if (psum_done_count_ != 1) fail("node_psum_done_o pulses", psum_done_count_, 1);
      check_crc(frozen, nd.base + size);
      figure.path = static_cast<int>(path_cycle_ - stage_cycle_ + 1);
      figure.crc = static_cast<int>(crc_cycle_ - stage_cycle_ + 1);
      figure.psum = static_cast<int>(psum_done_cycle_ - stage_cycle_);
      figures_.push_back(figure);
      if (verbose_) {
        std::printf("node kind=%d Nv=%d M=%d L=%d first_entry=%d: path %d, CRC %d, psum_done %d\n",
                    figure.kind, figure.size, figure.m, figure.l, figure.first_entry, figure.path,
                    figure.crc, figure.psum);
      }
      nodes_done_++;
      node_kinds_[nd.kind]++;
      if (cut == nsteps + 1) {
        end_kind = kAborted;
        node_cut_++;
        return true;
      }
      return false;
    };

    for (int s = 0; s < symbols; s++) {
      int node_index = node_at[s * m];
      if (node_index >= 0) {
        const Node& nd = nodes[node_index];
        if (run_node(nd)) break;
        s = (nd.base + (1 << nd.log2)) / m - 1;
        continue;
      }
      if (s == abort_at) {
        end_kind = kAborted;
        break;
      }
      int fmask = 0;
      for (int j = 0; j < m; j++) fmask |= frozen[s * m + j] << j;
      bool all_frozen = fmask == (1 << m) - 1;
      bool last = s == symbols - 1;

      uint64_t surv_bits = 0;
      if (all_frozen) {
        dut_->frozen_valid_i = 1;
        dut_->frozen_symbol_i = static_cast<uint16_t>(s);
        tick();
        for (int g = below(2); g > 0; g--) tick();
        for (int i = 0; i < kLmax; i++) {
          uint64_t e = (active_[i] ? kEntryActive : 0u) | (static_cast<unsigned>(i) << 4);
          surv_bits |= e << (kEntryW * i);
        }
      } else {
        // Distinct survivors drawn from live paths, the true path among them
        int true_hyp = 0;
        for (int j = 0; j < m; j++) true_hyp |= truth[s * m + j] << j;
        std::vector<std::pair<int, int>> pool;
        for (int p = 0; p < kLmax; p++) {
          if (!active_[p]) continue;
          for (int h = 0; h < (1 << m); h++) {
            if ((h & fmask) == 0 && !(keep_truth && p == true_pos && h == true_hyp)) {
              pool.emplace_back(p, h);
            }
          }
        }
        std::shuffle(pool.begin(), pool.end(), gen_);
        int extra = keep_truth ? 1 : 0;
        int count = 1 + below(std::min<int>(lsize, static_cast<int>(pool.size()) + extra));
        if (chance(50)) count = std::min<int>(lsize, static_cast<int>(pool.size()) + extra);
        int true_rank = keep_truth ? below(count) : -1;
        std::vector<std::pair<int, int>> chosen;
        for (int i = 0, q = 0; i < count; i++) {
          chosen.push_back(i == true_rank ? std::make_pair(true_pos, true_hyp) : pool[q++]);
        }
        std::vector<std::vector<uint8_t>> next_u(kLmax, std::vector<uint8_t>(n, 0));
        std::vector<uint8_t> next_active(kLmax, 0);
        for (int i = 0; i < count; i++) {
          next_u[i] = u_[chosen[i].first];
          for (int j = 0; j < m; j++) next_u[i][s * m + j] = (chosen[i].second >> j) & 1;
          next_active[i] = 1;
          uint64_t e = kEntryActive | (static_cast<unsigned>(chosen[i].first) << 4) |
                       static_cast<unsigned>(chosen[i].second);
          surv_bits |= e << (kEntryW * i);
        }
        for (int i = count; i < kLmax; i++) {
          uint64_t e = (static_cast<unsigned>(below(kLmax)) << 4) | static_cast<unsigned>(below(16));
          surv_bits |= e << (kEntryW * i);
        }
        u_ = next_u;
        active_ = next_active;
        true_pos = true_rank;
        entries++;
      }

      // Path metrics with frequent ties, and a growing offset
      for (int i = 0; i < kLmax; i++) pm[i] = chance(10) ? 4095 : below(6);
      offset += static_cast<uint32_t>(below(4));
      dut_->surv_valid_i = 1;
      dut_->surv_i = surv_bits;
      dut_->surv_symbol_i = static_cast<uint16_t>(s);
      dut_->surv_frozen_i = static_cast<uint8_t>(fmask);
      dut_->surv_all_frozen_i = all_frozen;
      dut_->surv_last_i = last;
      clear_port(dut_->pm_i);
      for (int i = 0; i < kLmax; i++) {
        for (int b = 0; b < kPmW; b++) {
          int bit = i * kPmW + b;
          if ((pm[i] >> b) & 1) set_port_bit(dut_->pm_i, bit);
        }
      }
      dut_->offset_i = offset;
      uint64_t surv_cycle = cycle_;
      early_term_cycle_ = 0;
      tick();

      // Look-ups may start in the first cycle after the decision
      bool et_due = c.et != 0 && offset > c.et && !et_fired;
      bool look = !et_due && !last && (check_all || chance(10));
      if (look && chance(50)) {
        check_psums(s + 1);
        look = false;
      }
      tick();
      bool et_seen = early_term_cycle_ == surv_cycle + 1;
      if (et_seen != et_due) fail("early_term_o", et_seen, et_due);
      if (et_due) {
        et_fired = true;
        end_kind = kEarlyTerm;
        break;
      }
      tick();
      if (look) check_psums(s + 1);
      if (nodes_enabled_ && chance(5)) check_crc(frozen, (s + 1) * m);
    }

    // Candidate end
    for (int g = below(3); g > 0; g--) tick();
    dut_->end_valid_i = 1;
    dut_->end_kind_i = static_cast<uint8_t>(end_kind);
    dut_->end_status_i = 0;

    Record r;
    r.tag = c.tag;
    r.index = c.index;
    r.comb = c.comb;
    if (end_kind == kDecoded) {
      int best = -1;
      bool best_pass = false;
      for (int p = 0; p < kLmax; p++) {
        if (!active_[p]) continue;
        std::vector<uint8_t> a;
        for (int i = 0; i < n; i++) {
          if (!frozen[i]) a.push_back(u_[p][i]);
        }
        bool pass = crc_check(c, a) == 0;
        if (best < 0 || (pass && !best_pass) || (pass == best_pass && pm[p] < pm[best])) {
          best = p;
          best_pass = pass;
          r.payload.assign(a.begin(), a.begin() + (c.k - c.crc_len));
        }
      }
      r.status = best_pass ? kCrcPass : kCrcFail;
      r.crc_pass = best_pass;
      r.position = best;
      r.best_pm = pm[best];
      r.offset = offset;
      r.payload_bits = c.k - c.crc_len;
      passes_ += best_pass ? 1 : 0;
      fails_ += best_pass ? 0 : 1;
      decoded_++;
    } else if (end_kind == kEarlyTerm) {
      r.status = kStEarlyTerm;
      r.early_term = 1;
      r.best_pm = 0;
      r.offset = offset;
      early_terms_++;
    } else {
      r.status = kStAborted;
      aborts_++;
    }
    expected_.push_back(r);
    tick();

    // A node end that meets the candidate end is still taken, unless the
    // next candidate start clears it first
    if (stage_on_ && chance(50)) wait_stage_free();
  }

  void drain() {
    uint64_t n = 0;
    ready_pct_ = 70;
    while (!expected_.empty() && ok_) {
      tick();
      if (++n > kWaitLimit) {
        fail("result stream stalled", static_cast<long>(expected_.size()));
        return;
      }
    }
    for (int i = 0; i < 20; i++) tick();
    if (in_payload_) fail("result stream ended inside a payload");
  }

  void summary() const {
    std::printf("candidates %d, decoded %d (CRC pass %d, fail %d), early terminated %d, aborted %d, records %d, "
                "psum requests %" PRIu64 ", cycles %" PRIu64 "\n",
                cand_count_, decoded_, passes_, fails_, early_terms_, aborts_, records_, requests_, cycle_);
    if (nodes_enabled_) {
      std::printf("nodes %d (rate-0 %d, rate-1 %d, REP %d, SPC %d), splits %d, ended inside a node %d, "
                  "CRC register checks %d\n",
                  nodes_done_, node_kinds_[kRate0], node_kinds_[kRate1], node_kinds_[kRep], node_kinds_[kSpc],
                  node_splits_, node_cut_, crc_checks_);
    }
  }

  bool node_coverage() const {
    return !nodes_enabled_ || (node_kinds_[kRate0] > 0 && node_kinds_[kRate1] > 0 && node_kinds_[kRep] > 0 &&
                               node_kinds_[kSpc] > 0 && node_splits_ > 0 && node_cut_ > 0);
  }

  void set_nodes(bool on) { nodes_enabled_ = on; }
  void set_verbose(bool on) { verbose_ = on; }

  // Rate-1 node of the full lane width closing a codeword of twice its size,
  // after a walked first half, at each M and L = 1, 2, with the survivor
  // memory row empty or part full at the node
  void measure() {
    stage_timing_ = true;
    int size = std::min(128, kLanes);
    int nu = size == 128 ? 7 : 6;
    for (int l_log2 = 0; l_log2 <= 1; l_log2++) {
      for (int m_log2 = 0; m_log2 <= 2; m_log2++) {
        for (int part : {0, 3}) {
          Config c = random_config();
          c.n_log2 = nu + 1;
          c.l_log2 = l_log2;
          c.m_log2 = m_log2;
          int n = 1 << c.n_log2;
          int m = 1 << m_log2;
          std::vector<uint8_t> frozen(n, 1);
          std::vector<int> lead(size / m);
          for (int i = 0; i < size / m; i++) lead[i] = i;
          std::shuffle(lead.begin(), lead.end(), gen_);
          int walked = 8 * (1 + below(2)) + part;
          for (int i = 0; i < walked; i++) {
            for (int j = 0; j < m; j++) frozen[lead[i] * m + j] = 0;
          }
          for (int i = size; i < n; i++) frozen[i] = 0;
          c.k = static_cast<int>(std::count(frozen.begin(), frozen.end(), 0));
          c.crc_len = 16;
          c.et = 0;
          std::vector<Node> nodes = {Node{kRate1, size, nu}};
          size_t before = figures_.size();
          candidate(kDecoded, &c, &frozen, &nodes);
          if (figures_.size() != before + 1) {
            fail("measured node missing");
            return;
          }
        }
      }
    }
    for (const NodeFigure& f : figures_) {
      std::printf("rate-1 node of %d, M=%d L=%d, survivor row at entry %d: path %d cycles, CRC %d cycles, "
                  "node_psum_done %d cycles after the staging register\n",
                  f.size, f.m, f.l, f.first_entry, f.path, f.crc, f.psum);
    }
  }

  void set_ready(unsigned pct) { ready_pct_ = pct; }
  int passes() const { return passes_; }
  int fails() const { return fails_; }
  int early_terms() const { return early_terms_; }

  void finish() { dut_->final(); }

 private:
  uint64_t seed_;
  std::mt19937_64 gen_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vpath_tb_top> dut_;
  bool ok_ = true;
  uint64_t cycle_ = 0;
  unsigned ready_pct_ = 70;

  Config cfg_;
  std::vector<std::vector<uint8_t>> u_;
  std::vector<uint8_t> active_;

  bool psum_pending_ = false;
  bool l1_pending_ = false;
  std::array<Lookup, 3> req_;
  std::array<Lookup, 3> pend_;

  uint64_t early_term_cycle_ = 0;
  int early_term_count_ = 0;
  uint64_t sel_count_ = 0;

  bool stage_on_ = false;
  bool path_taken_ = false;
  bool crc_taken_ = false;
  bool psum_done_due_ = false;
  int psum_done_count_ = 0;
  uint64_t stage_cycle_ = 0;
  uint64_t path_cycle_ = 0;
  uint64_t crc_cycle_ = 0;
  uint64_t psum_done_cycle_ = 0;

  bool nodes_enabled_ = true;
  bool stage_timing_ = false;
  bool verbose_ = false;
  int nodes_done_ = 0;
  int node_kinds_[5] = {0, 0, 0, 0, 0};
  int node_splits_ = 0;
  int node_cut_ = 0;
  int crc_checks_ = 0;
  std::vector<NodeFigure> figures_;

  bool in_payload_ = false;
  Record current_;
  std::deque<Record> expected_;

  int cand_count_ = 0;
  int decoded_ = 0;
  int passes_ = 0;
  int fails_ = 0;
  int early_terms_ = 0;
  int aborts_ = 0;
  int records_ = 0;
  uint64_t requests_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int count = 80;
  bool nodes = true;
  bool verbose = false;
  bool measure = false;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+candidates=", 12) == 0) count = std::atoi(argv[i] + 12);
    if (std::strncmp(argv[i], "+nodes=", 7) == 0) nodes = std::atoi(argv[i] + 7) != 0;
    if (std::strcmp(argv[i], "+verbose") == 0) verbose = true;
    if (std::strcmp(argv[i], "+measure") == 0) measure = true;
  }
  std::printf("SEED=%" PRIu64 "\n", seed);

  Bench bench(seed);
  bench.set_nodes(nodes);
  bench.set_verbose(verbose);
  bench.reset();
  if (measure) {
    bench.measure();
    bench.drain();
    bool ok = bench.ok();
    bench.finish();
    std::printf("%s\n", ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }
  for (int i = 0; i < count && bench.ok(); i++) {
    bench.set_ready(i % 4 == 3 ? 20 : 85);
    int roll = bench.below(20);
    if (roll == 0) bench.skipped();
    else if (roll == 1) bench.candidate(kAborted);
    else if (roll < 5) bench.candidate(kEarlyTerm);
    else bench.candidate(kDecoded);
  }
  bench.drain();
  bench.summary();
  bool ok = bench.ok();
  if (ok && (bench.passes() == 0 || bench.fails() == 0 || bench.early_terms() == 0)) {
    std::printf("FAIL coverage: no CRC pass, no CRC failure or no early termination\n");
    ok = false;
  }
  if (ok && !bench.node_coverage()) {
    std::printf("FAIL coverage: a node kind, a split or a candidate end inside a node never seen\n");
    ok = false;
  }
  bench.finish();
  std::printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
