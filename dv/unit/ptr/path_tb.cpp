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
    if (dut_->early_term_o) early_term_cycle_ = cycle_;
    if (dut_->sel_valid_o) sel_count_++;
    if (dut_->res_valid_o && dut_->res_ready_i) collect_beat();

    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle_++;
    clear_pulses();
  }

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
  void request(int level, int base, int next_symbol) {
    req_[0] = lookup(level, base, next_symbol);
    dut_->psum_req_valid_i = 1;
    dut_->psum_req_level_i = static_cast<uint8_t>(level);
    dut_->psum_req_base_i = static_cast<uint16_t>(base);
    if (level == 1) {
      int blocks = std::max(1, ((1 << cfg_.n_log2) >> 1) / 16);
      int hi = 16 * below(blocks);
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

  void candidate(int plan) {
    Config c = random_config();
    cfg_ = c;
    int n = 1 << c.n_log2;
    int m = 1 << c.m_log2;
    int symbols = n / m;
    int lsize = 1 << c.l_log2;

    // Frozen set and the transmitted frame
    std::vector<int> positions(n);
    for (int i = 0; i < n; i++) positions[i] = i;
    std::shuffle(positions.begin(), positions.end(), gen_);
    std::vector<uint8_t> frozen(n, 1);
    for (int i = 0; i < c.k; i++) frozen[positions[i]] = 0;
    std::vector<uint8_t> info = make_frame(c, gen_);
    std::vector<uint8_t> truth(n, 0);
    for (int i = 0, a = 0; i < n; i++) {
      if (!frozen[i]) truth[i] = info[a++];
    }

    // Offset growth and early termination
    int abort_at = plan == kAborted ? below(symbols) : -1;
    if (plan == kEarlyTerm) c.et = 1 + below(2 * symbols);
    cfg_ = c;

    wait_ready();
    drive_config(c);
    dut_->cand_start_i = 1;
    tick();
    cand_count_++;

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

    for (int s = 0; s < symbols; s++) {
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
  uint64_t sel_count_ = 0;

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
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+candidates=", 12) == 0) count = std::atoi(argv[i] + 12);
  }
  std::printf("SEED=%" PRIu64 "\n", seed);

  Bench bench(seed);
  bench.reset();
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
  bench.finish();
  std::printf("%s\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
