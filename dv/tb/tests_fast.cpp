// ============================================================================
// tests_fast.cpp : fast-node decoding through the top-level ports
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <cmath>
#include <deque>
#include <functional>
#include <map>
#include <numeric>
#include <set>
#include <type_traits>
#include <utility>

#include "Vdut___024root.h"
#include "cfy_bit_scl.h"
#include "tests.h"

namespace tb {

namespace {

using cfy::NodeClass;

const NodeClass kClasses[] = {NodeClass::Rate0, NodeClass::Rate1, NodeClass::Rep, NodeClass::Spc};
const char*     kClassNames[] = {"rate-0", "rate-1", "REP", "SPC"};

// ============================================================================
// Jobs and model runs
// ============================================================================

DecJob fast_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q, uint8_t kinds) {
  DecJob job;
  job.cands       = cands;
  job.params      = job_params(l_log2, m_log2, q, cands.front().cp);
  job.params.fast = kinds;
  return job;
}

cfy::ListParams list_of(int l_log2, int m_log2, int q, uint8_t kinds) {
  JobParams params;
  params.l_log2 = l_log2;
  params.m_log2 = m_log2;
  params.q      = q;
  params.fast   = kinds;
  return Scoreboard::list_params(params);
}

}  // namespace

cfy::DecResult model_run(const CandSpec& cand, const JobParams& params, cfy::Trace* trace) {
  cfy::CodeParams cp = Scoreboard::code_params(cand, params);
  auto            rx = cfy::rate_recover(cp, cand.llr, nullptr);
  return cfy::decode_fixed(cp, Scoreboard::list_params(params), rx.llr, trace);
}

namespace {

int free_count(const std::vector<uint8_t>& frozen) {
  return static_cast<int>(std::count(frozen.begin(), frozen.end(), 0));
}

int log2_floor(int value) {
  int result = 0;
  while ((2 << result) <= value) ++result;
  return result;
}

std::array<uint8_t, 32> identity_map() {
  std::array<uint8_t, 32> map{};
  std::iota(map.begin(), map.end(), 0);
  return map;
}

// Code whose received LLRs land on the codeword positions in order (E = N,
// repetition, shift 0 and the identity map), so that tests can set the
// level-1 messages directly
cfy::CodeParams plain_code(int n_log2, const std::vector<uint8_t>& frozen) {
  cfy::CodeParams cp;
  cp.n_log2    = n_log2;
  cp.e         = 1 << n_log2;
  cp.mode      = cfy::RrMode::Repeat;
  cp.llr_shift = 0;
  cp.map       = identity_map();
  cp.frozen    = frozen;
  cp.k         = free_count(frozen);
  return cp;
}

void set_crc(cfy::CodeParams& cp, int length, Rng& rng) {
  cp.crc_len  = length;
  cp.crc_poly = crc_poly_for(length, rng);
  cp.crc_init = length ? static_cast<uint32_t>(rng.bits(length)) : 0;
  cp.id       = static_cast<uint16_t>(rng.bits(16));
}

// CRC length of the sweep, below every candidate's K
int draw_crc(Rng& rng, int k_least) {
  const int lengths[] = {0, 6, 11, 16, 24, 32};
  int       length    = rng.chance(25) ? rng.range(1, 32) : lengths[rng.below(6)];
  return std::min(length, k_least - 1);
}

// Candidate of fixed LLRs, without a payload
CandSpec llr_candidate(const cfy::CodeParams& cp, const std::vector<int>& llr) {
  CandSpec cand;
  cand.cp  = cp;
  cand.llr = llr;
  return cand;
}

// ============================================================================
// Frozen sets with planted nodes
// ============================================================================

uint8_t class_bit(NodeClass cls, int offset, int size) {
  switch (cls) {
    case NodeClass::Rate0: return 1;
    case NodeClass::Rep: return offset < size - 1 ? 1 : 0;
    case NodeClass::Spc: return offset == 0 ? 1 : 0;
    default: return 0;
  }
}

// Sizes at which an enabled node of the class is decoded fast
std::vector<int> fit_sizes(NodeClass cls, int n, const cfy::ListParams& lp) {
  std::vector<int> sizes;
  for (int size = 2 * lp.m; size <= n / 2; size *= 2) {
    if (cls == NodeClass::Spc && size < 4) continue;
    if (cfy::fast_node_fits(cls, size, n, lp)) sizes.push_back(size);
  }
  return sizes;
}

// Frozen set under construction, each bit open until it is chosen
class Planter {
 public:
  Planter(int n_log2, int m) : m_(m), bits_(static_cast<size_t>(1) << n_log2, kOpen) {}

  int n() const { return static_cast<int>(bits_.size()); }

  bool open(int first, int size) const {
    for (int i = first; i < first + size; ++i) {
      if (bits_[i] != kOpen) return false;
    }
    return true;
  }

  void set(int index, uint8_t frozen) { bits_[index] = frozen; }

  // An open sibling becomes a walked node (first position free, second
  // frozen), so that the parent is mixed and the node is classed at its
  // own size
  void plant(NodeClass cls, int first, int size) {
    for (int i = 0; i < size; ++i) bits_[first + i] = class_bit(cls, i, size);
    int sibling = first ^ size;
    if (size < n() && open(sibling, size)) {
      bits_[sibling]     = 0;
      bits_[sibling + 1] = 1;
    }
  }

  // At a random open place, one with an open sibling if there is one
  bool place(NodeClass cls, int size, Rng& rng) {
    int slots = n() / size;
    int start = static_cast<int>(rng.below(slots));
    int alone = -1;
    for (int t = 0; t < slots; ++t) {
      int first = ((start + t) % slots) * size;
      if (!open(first, size)) continue;
      if (open(first ^ size, size)) {
        plant(cls, first, size);
        return true;
      }
      if (alone < 0) alone = first;
    }
    if (alone >= 0) plant(cls, alone, size);
    return alone >= 0;
  }

  // Open nodes become nodes of random classes, small ones more often, and
  // the open bits left become symbols of random bits
  void grow(Rng& rng, int percent) { grow_node(rng, 0, n(), percent); }

  std::vector<uint8_t> frozen() const {
    std::vector<uint8_t> bits(bits_.size());
    for (size_t i = 0; i < bits_.size(); ++i) bits[i] = bits_[i] == kOpen ? 1 : static_cast<uint8_t>(bits_[i]);
    return bits;
  }

 private:
  static constexpr int kOpen = 2;

  void grow_node(Rng& rng, int first, int size, int percent) {
    bool whole = open(first, size);
    if (whole && size >= 2 * m_ && size <= n() / 2 && rng.chance(size >= n() / 4 ? percent / 3 : percent)) {
      NodeClass cls = kClasses[rng.below(size >= 4 ? 4 : 3)];
      for (int i = 0; i < size; ++i) bits_[first + i] = class_bit(cls, i, size);
      return;
    }
    if (size <= m_) {
      for (int i = first; i < first + size; ++i) {
        if (bits_[i] == kOpen) bits_[i] = rng.chance(50) ? 1 : 0;
      }
      return;
    }
    grow_node(rng, first, size / 2, percent);
    grow_node(rng, first + size / 2, size / 2, percent);
  }

  int              m_;
  std::vector<int> bits_;
};

// Extra nodes of a drawn frozen set
enum Extra : unsigned {
  kHalf  = 1,  // a node of N/2 positions
  kFirst = 2,  // a node as the first subtree
  kLast  = 4,  // a node as the last subtree
  kSmall = 8,  // REP and SPC of 2^(M+1) positions
  kRep   = 16  // a REP node of the last N/2 positions
};

// A node of every class at a size that fits the list, the extras, and
// random nodes and symbols around them
std::vector<uint8_t> draw_frozen(Rng& rng, int n_log2, const cfy::ListParams& lp, unsigned extras) {
  const int n = 1 << n_log2;
  Planter   planter(n_log2, lp.m);
  auto      fitting = [&](int size) {
    std::vector<NodeClass> classes;
    for (NodeClass cls : kClasses) {
      if (size >= 2 * lp.m && size <= n / 2 && !(cls == NodeClass::Spc && size < 4) &&
          cfy::fast_node_fits(cls, size, n, lp)) {
        classes.push_back(cls);
      }
    }
    return classes;
  };
  auto any_size = [&](int most) {
    int sizes = std::max(1, log2_floor(most) - log2_floor(2 * lp.m) + 1);
    return (2 * lp.m) << rng.below(sizes);
  };

  if (extras & kRep) planter.plant(NodeClass::Rep, n / 2, n / 2);
  if ((extras & kHalf) && planter.open(0, n / 2)) {
    planter.plant(rng.pick(fitting(n / 2)), rng.chance(50) ? 0 : n / 2, n / 2);
  }
  if ((extras & kFirst) && 2 * lp.m <= n / 4) {
    int size = any_size(n / 4);
    if (planter.open(0, size)) planter.plant(rng.pick(fitting(size)), 0, size);
  }
  if ((extras & kLast) && 2 * lp.m <= n / 4) {
    int size = any_size(n / 4);
    if (planter.open(n - size, size)) planter.plant(rng.pick(fitting(size)), n - size, size);
  }
  if ((extras & kSmall) && (2 << lp.m) <= n / 2) {
    planter.place(NodeClass::Rep, 2 << lp.m, rng);
    planter.place(NodeClass::Spc, 2 << lp.m, rng);
  }
  for (NodeClass cls : kClasses) {
    std::vector<int> sizes = fit_sizes(cls, n, lp);
    if (!sizes.empty()) planter.place(cls, rng.pick(sizes), rng);
  }
  planter.grow(rng, 30);

  std::vector<uint8_t> frozen = planter.frozen();
  if (free_count(frozen) == 0) frozen[n - 1] = 0;
  return frozen;
}

// ============================================================================
// Rate recovery and LLRs
// ============================================================================

enum Style { kNoisy, kNoiseless, kTies, kNoiseOnly, kSaturating, kStyles };

const char* kStyleNames[] = {"noisy", "noiseless", "magnitude ties", "noise only", "saturating"};

// Rate recovery as the parameter sweep draws it. Saturating candidates
// repeat 8 times at shift 0, which drives every accumulator to its limit.
void draw_rate(Rng& rng, cfy::CodeParams& cp, bool saturating) {
  int n = 1 << cp.n_log2;
  cp.map = cfy::bitrev_map();
  if (rng.chance(50)) {
    for (int i = 31; i > 0; --i) std::swap(cp.map[i], cp.map[rng.below(i + 1)]);
  }
  if (saturating) {
    cp.mode      = cfy::RrMode::Repeat;
    cp.e         = std::min(8192, 8 * n);
    cp.llr_shift = 0;
    return;
  }
  switch (rng.below(3)) {
    case 0: {
      cp.mode      = cfy::RrMode::Repeat;
      int repeats  = rng.range(1, 8);
      cp.e         = std::min(8192, n * repeats + (repeats < 8 ? static_cast<int>(rng.below(n)) : 0));
      cp.llr_shift = rng.chance(70) ? std::min(3, log2_floor(std::max(1, cp.e / n))) : rng.range(0, 3);
      break;
    }
    case 1:
      cp.mode      = cfy::RrMode::Puncture;
      cp.e         = rng.range(std::max(1, n / 4), n);
      cp.llr_shift = rng.range(0, 1);
      break;
    default:
      cp.mode      = cfy::RrMode::Shorten;
      cp.e         = rng.range(n * 5 / 8, n);
      cp.llr_shift = rng.range(0, 1);
      break;
  }
}

CandSpec styled_candidate(const cfy::CodeParams& cp, int style, Rng& rng) {
  CandSpec cand;
  cand.cp                   = cp;
  cand.payload              = random_bits(rng, cp.k - cp.crc_len);
  std::vector<uint8_t> code = cfy::encode(cp, cand.payload);
  switch (style) {
    case kNoisy: cand.llr = channel(code, 0.5 * rng.range(-2, 8), 2.0, rng); break;
    case kNoiseless: cand.llr = channel(code, 100.0, 2.0, rng); break;
    case kTies:
      // Magnitudes of 0, 8, 16 and 24 only
      cand.llr = channel(code, 0.5 * rng.range(0, 6), 2.0, rng);
      for (int& value : cand.llr) {
        int magnitude = 8 * std::min(3, (std::abs(value) + 7) / 16);
        value         = value < 0 ? -magnitude : magnitude;
      }
      break;
    case kNoiseOnly: cand.llr = noise_only(cp.e, rng); break;
    default:
      for (uint8_t bit : code) cand.llr.push_back(bit ? -128 : 127);
      break;
  }
  return cand;
}

}  // namespace

// Threshold that stops the candidate at the end of one of its nodes: the
// offset before the node, for a node that raises it. Zero when there is none.
uint32_t node_end_threshold(const CandSpec& cand, const JobParams& params, Rng& rng, bool inside) {
  JobParams full = params;
  full.et        = 0;
  cfy::Trace trace;
  model_run(cand, full, &trace);
  std::vector<uint32_t> thresholds;
  for (const auto& node : trace.nodes) {
    if (node.offset_in == 0 || node.offset <= node.offset_in) continue;
    if (inside && (node.steps.size() < 2 || node.steps.front().offset <= node.offset_in)) continue;
    thresholds.push_back(node.offset_in);
  }
  return thresholds.empty() ? 0 : rng.pick(thresholds);
}

namespace {

// ============================================================================
// Cover points
// ============================================================================

// Each kind by list and symbol size, where a node of the kind can be fast.
// Rate-1 and SPC nodes need Nv >= 8M at L = 8, above W = 16 at M = 4.
std::vector<std::string> kind_config_points() {
  std::vector<std::string> points;
  for (int k = 0; k < 4; ++k) {
    for (int l_log2 = 0; l_log2 <= 3; ++l_log2) {
      for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
        cfy::ListParams lp = list_of(l_log2, m_log2, 1, cfy::kFastAll);
        if (fit_sizes(kClasses[k], 1024, lp).empty()) continue;
        points.push_back(std::string("fast ") + kClassNames[k] + " L" + std::to_string(1 << l_log2) + " M" +
                         std::to_string(1 << m_log2));
      }
    }
  }
  return points;
}

const std::vector<std::string> kSweepPoints = {
    "fast rate-0 narrower than the chunk", "fast rate-0 one chunk",  "fast rate-0 several chunks",
    "fast REP narrower than the chunk",    "fast REP one chunk",     "fast REP several chunks",
    "fast rate-1 narrower than the chunk", "fast rate-1 one chunk",  "fast SPC narrower than the chunk",
    "fast SPC one chunk",                  "fast node narrower than the chunk L1",
    "fast node narrower than the chunk L2", "fast node narrower than the chunk L4",
    "fast node narrower than the chunk L8", "fast node of N/2 positions",
    "fast node as the first subtree",      "fast node as the last subtree",
    "fast split in list growth",           "fast REP decision in list growth",
    "fast split tie",                      "fast magnitude tie",     "fast SPC parity fix",
    "fast REP sum saturated"};

// Cover points of a test, unless the kinds are masked off
void require_fast(Env& env, const std::vector<std::string>& points) {
  if (env.fw.fast_mask != cfy::kFastAll) {
    std::printf("%s: fast-node cover points not required, the kinds are masked\n", g_test.c_str());
    return;
  }
  env.sb.require_cover(points);
}

// Nodes the model decodes fast, by class, over the candidates of jobs
struct NodeCount {
  uint64_t by_class[4] = {};
  uint64_t candidates  = 0;
  void     add(const DecJob& job) {
    cfy::ListParams lp = Scoreboard::list_params(job.effective);
    for (const auto& cand : job.cands) {
      ++candidates;
      for (const auto& node : cfy::fast_nodes(Scoreboard::code_params(cand, job.effective), lp)) {
        ++by_class[static_cast<int>(node.cls) - 1];
      }
    }
  }
  void print(const char* test) const {
    std::printf("%s: %" PRIu64 " candidates, nodes decoded fast in the model: rate-0 %" PRIu64 ", rate-1 %" PRIu64
                ", REP %" PRIu64 ", SPC %" PRIu64 "\n",
                test, candidates, by_class[0], by_class[1], by_class[2], by_class[3]);
  }
};

// ============================================================================
// Sweep
// ============================================================================

// Job j takes the list and symbol size j mod 12, so that every 12 jobs hold
// each pair once. The first 12 enable every kind, and later jobs one kind
// or all of them.
DecJob sweep_job(Rng& rng, int index) {
  const uint8_t patterns[] = {cfy::kFastAll, cfy::kFastRate0, cfy::kFastRate1, cfy::kFastRep, cfy::kFastSpc};
  const unsigned extras[]  = {kHalf | kSmall, kFirst | kLast, kHalf | kFirst, kLast | kSmall};

  int     l_log2 = index % 4;
  int     m_log2 = (index / 4) % 3;
  int     hyps   = 1 << (1 << m_log2);
  int     q      = rng.chance(25) ? hyps : (rng.chance(25) ? 1 : rng.range(1, hyps));
  uint8_t kinds  = index < 12 ? cfy::kFastAll : patterns[(index / 12 + index) % 5];
  if (index >= 60 && rng.chance(30)) kinds = static_cast<uint8_t>(rng.range(1, 15));
  cfy::ListParams lp = list_of(l_log2, m_log2, q, kinds);

  // Codes first, then a CRC that every K takes
  int                          count = rng.chance(40) ? 2 : 1;
  std::vector<cfy::CodeParams> codes;
  std::vector<int>             styles;
  int                          k_least = 1 << 10;
  for (int c = 0; c < count; ++c) {
    // Drawn again until a node of every enabled kind that can fit is fast,
    // at a larger N after every 8 draws. Full-scale LLRs go with a large
    // REP node, whose sums then saturate.
    cfy::CodeParams cp;
    int             style = (index + 2 * c) % kStyles;
    unsigned        extra = extras[(index + c) % 4] | (style == kSaturating ? kRep : 0u);
    cp.n_log2             = style == kSaturating ? rng.range(8, 10) : rng.range(5, 10);
    for (int tries = 0; tries < 40; ++tries) {
      if (tries % 8 == 7) cp.n_log2 = std::min(10, cp.n_log2 + 1);
      cp.frozen     = draw_frozen(rng, cp.n_log2, lp, extra);
      uint8_t found = 0, wanted = 0;
      for (const auto& node : cfy::fast_nodes(cp, lp)) found |= cfy::fast_flag(node.cls);
      for (NodeClass cls : kClasses) {
        if (!fit_sizes(cls, 1 << cp.n_log2, lp).empty()) wanted |= cfy::fast_flag(cls) & kinds;
      }
      if ((found & wanted) == wanted) break;
    }
    cp.k = free_count(cp.frozen);
    draw_rate(rng, cp, style == kSaturating);
    k_least = std::min(k_least, cp.k);
    codes.push_back(cp);
    styles.push_back(style);
  }
  int      crc_len  = draw_crc(rng, k_least);
  uint32_t crc_poly = crc_poly_for(crc_len, rng);
  uint32_t crc_init = crc_len ? static_cast<uint32_t>(rng.bits(crc_len)) : 0;

  std::vector<CandSpec> cands;
  for (int c = 0; c < count; ++c) {
    cfy::CodeParams& cp = codes[c];
    cp.crc_len          = crc_len;
    cp.crc_poly         = crc_poly;
    cp.crc_init         = crc_init;
    cp.id               = static_cast<uint16_t>(rng.bits(16));
    cands.push_back(styled_candidate(cp, styles[c], rng));
  }
  DecJob job = fast_job(cands, l_log2, m_log2, q, kinds);

  // Early termination on some later jobs, at a node end or below the final
  // offset. The first 12 decode every node of each list and symbol size.
  if (index >= 12 && rng.chance(25)) {
    uint32_t threshold = node_end_threshold(cands[0], job.params, rng);
    if (threshold == 0 || rng.chance(30)) {
      uint32_t offset = model_run(cands[0], job.params).offset;
      threshold       = std::max<uint32_t>(1, offset * static_cast<uint32_t>(rng.range(3, 9)) / 10);
    }
    job.params.et = threshold;
  }
  return job;
}

// ============================================================================
// Directed cases (fast_cases)
// ============================================================================

bool split_class(NodeClass cls) { return cls == NodeClass::Rate1 || cls == NodeClass::Spc; }

// A rate-1 or SPC node computed by the g right after a decided symbol
bool node_after_decision(const cfy::Trace& trace) {
  std::set<int> decided;
  for (const auto& ts : trace.symbols) {
    if (!ts.all_frozen) decided.insert(ts.symbol);
  }
  for (const auto& node : trace.nodes) {
    if (split_class(node.cls) && (node.first / node.size) % 2 == 1 && decided.count(node.symbol - 1)) return true;
  }
  return false;
}

// Review F1: a walked mixed node ending in an information symbol, then a
// rate-1 or SPC sibling, at L = 2 and 4. Only the node's own kind is
// enabled, so that the nodes around it are walked.
void add_after_decision(std::vector<DecJob>& jobs, Rng& rng) {
  for (int l_log2 = 1; l_log2 <= 2; ++l_log2) {
    for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
      for (NodeClass cls : {NodeClass::Rate1, NodeClass::Spc}) {
        const int       n_log2 = 8;
        const int       n      = 1 << n_log2;
        uint8_t         kinds  = cfy::fast_flag(cls);
        cfy::ListParams lp     = list_of(l_log2, m_log2, 1, kinds);
        std::vector<int> sizes;
        for (int size : fit_sizes(cls, n, lp)) {
          if (size >= 4 && size <= n / 8) sizes.push_back(size);
        }
        TB_CHECK(!sizes.empty(), "fast_cases: no %s size at L %d M %d", kClassNames[static_cast<int>(cls) - 1],
                 1 << l_log2, 1 << m_log2);
        int     size  = rng.pick(sizes);
        int     pairs = n / (2 * size);
        int     first = 2 * size * static_cast<int>(rng.below(pairs));
        Planter planter(n_log2, 1 << m_log2);
        planter.set(first + size - 2, 1);
        planter.set(first + size - 1, 0);
        planter.plant(cls, first + size, size);
        planter.grow(rng, 25);

        cfy::CodeParams cp = plain_code(n_log2, planter.frozen());
        cp.map             = cfy::bitrev_map();
        set_crc(cp, std::min(11, cp.k - 1), rng);
        int      q    = rng.range(1, 1 << (1 << m_log2));
        DecJob   job  = fast_job({styled_candidate(cp, kNoisy, rng), styled_candidate(cp, kNoiseless, rng)},
                                 l_log2, m_log2, q, kinds);
        cfy::Trace trace;
        model_run(job.cands[0], job.params, &trace);
        TB_CHECK(node_after_decision(trace), "fast_cases: %s node of %d at %d, L %d M %d, not right after a "
                 "decided symbol in the model", kClassNames[static_cast<int>(cls) - 1], size, first + size,
                 1 << l_log2, 1 << m_log2);
        jobs.push_back(job);
      }
    }
  }

  // The review's own case: N = 64, M = 2, L = 2, the mixed node u8 to u15
  // walked and the rate-1 node u16 to u31 (N/4, read from level 1)
  Planter planter(6, 2);
  for (int i = 8; i < 16; ++i) planter.set(i, i % 2 == 0 && i != 14 ? 0 : 1);
  planter.set(15, 0);
  planter.plant(NodeClass::Rate1, 16, 16);
  planter.grow(rng, 0);
  cfy::CodeParams cp = plain_code(6, planter.frozen());
  set_crc(cp, 6, rng);
  DecJob     review = fast_job({styled_candidate(cp, kNoisy, rng), styled_candidate(cp, kNoiseless, rng)}, 1, 1,
                               4, cfy::kFastRate1);
  cfy::Trace trace;
  model_run(review.cands[0], review.params, &trace);
  TB_CHECK(node_after_decision(trace), "fast_cases: the rate-1 node u16 to u31 at N 64 is not right after a "
           "decided symbol in the model");
  jobs.push_back(review);

  // The (1024, 480) code at L = 4, M = 4, q = 4 with every kind
  CodeChoice choice;
  choice.n_log2    = 10;
  choice.k         = 480;
  choice.e         = 1024;
  choice.crc_len   = 32;
  choice.crc_poly  = 0x1EDC6F41;
  choice.design_db = 0.0;
  cfy::CodeParams code = make_code(choice, rng);
  jobs.push_back(fast_job({styled_candidate(code, kNoisy, rng), make_candidate(code, -2.24, rng)}, 2, 2, 4,
                          cfy::kFastAll));
}

// Review F2: rate-1 and SPC nodes back to back over the last quarter of
// N = 1,024, W wide, at L = 1 and 2, in a code whose frames pass the CRC
void add_back_to_back(std::vector<DecJob>& jobs, Rng& rng) {
  for (int l_log2 = 0; l_log2 <= 1; ++l_log2) {
    for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
      const int            n     = 1024;
      const int            width = kLanes >> l_log2;
      std::vector<uint8_t> frozen =
          cfy::design_frozen(10, 400, n, cfy::RrMode::Repeat, cfy::bitrev_map(), 2.0);
      for (int first = 3 * n / 4; first < n; first += width) {
        NodeClass cls = rng.chance(50) ? NodeClass::Rate1 : NodeClass::Spc;
        for (int i = 0; i < width; ++i) frozen[first + i] = class_bit(cls, i, width);
      }
      cfy::CodeParams cp = plain_code(10, frozen);
      cp.map             = cfy::bitrev_map();
      set_crc(cp, 24, rng);
      std::vector<CandSpec> cands = {styled_candidate(cp, kNoiseless, rng), make_candidate(cp, 4.0, rng),
                                     make_candidate(cp, 3.0, rng)};
      DecJob job = fast_job(cands, l_log2, m_log2, rng.range(1, 2), cfy::kFastAll);
      cfy::Trace     trace;
      cfy::DecResult dec = model_run(cands[0], job.params, &trace);
      int            pairs = 0;
      for (size_t k = 1; k < trace.nodes.size(); ++k) {
        const auto& a = trace.nodes[k - 1];
        const auto& b = trace.nodes[k];
        if (split_class(a.cls) && split_class(b.cls) && a.first + a.size == b.first) ++pairs;
      }
      TB_CHECK(pairs > 0 && dec.crc_pass, "fast_cases: N 1024 L %d M %d, %d back-to-back nodes and CRC %s in "
               "the model", 1 << l_log2, 1 << m_log2, pairs, dec.crc_pass ? "pass" : "fail");
      jobs.push_back(job);
    }
  }
}

// Review F3: a rate-0 left half and a REP right half of N/2 positions, whose
// messages are set through the level-1 store (b + a, as the left half
// decides zero): sums past the symbol cost range, sums saturated at 4,095
// and a decision cost saturated at 511
void add_saturated(std::vector<DecJob>& jobs, Rng& rng) {
  // log2 L and log2 M by node size, M = 4 and L = 1 at 32 as in the review
  const int lists[]   = {0, 1, 2, 3, 0};
  const int symbols[] = {2, 0, 1, 2, 1};
  int       config    = 0;
  for (int size = 32; size <= 512; size *= 2) {
    const int            n_log2 = log2_floor(2 * size);
    std::vector<uint8_t> frozen(2 * size, 1);
    frozen[2 * size - 1] = 0;
    cfy::CodeParams cp   = plain_code(n_log2, frozen);

    std::vector<CandSpec> cands;
    for (int pattern = 0; pattern < 4; ++pattern) {
      // Left and right LLRs of each message, shuffled over the node
      std::vector<std::pair<int, int>> pairs(size);
      for (int i = 0; i < size; ++i) {
        switch (pattern) {
          case 0: pairs[i] = i < size * 14 / 32 ? std::make_pair(-25, -25) : std::make_pair(15, 15); break;
          case 1: pairs[i] = i < size / 2 ? std::make_pair(-31, -31) : std::make_pair(31, 31); break;
          case 2: pairs[i] = i < size / 16 ? std::make_pair(31, 31) : std::make_pair(-31, -31); break;
          default: pairs[i] = i % 2 ? std::make_pair(-31, 31) : std::make_pair(31, -31); break;
        }
      }
      for (int i = size - 1; i > 0; --i) std::swap(pairs[i], pairs[rng.below(i + 1)]);
      std::vector<int> llr(2 * size);
      for (int i = 0; i < size; ++i) {
        llr[i]        = pairs[i].first;
        llr[i + size] = pairs[i].second;
      }
      cands.push_back(llr_candidate(cp, llr));
    }
    int l_log2 = lists[config];
    int m_log2 = symbols[config];
    ++config;
    jobs.push_back(fast_job(cands, l_log2, m_log2, 1 << (1 << m_log2), cfy::kFastRep | cfy::kFastRate0));
  }

  // A rate-0 last half entered by several paths, each of whose sums
  // saturates
  for (int l_log2 = 2; l_log2 <= 3; ++l_log2) {
    const int            n = 1024;
    std::vector<uint8_t> frozen =
        cfy::design_frozen(10, 300, n, cfy::RrMode::Repeat, cfy::bitrev_map(), 2.0);
    std::fill(frozen.begin() + n / 2, frozen.end(), 1);
    cfy::CodeParams cp = plain_code(10, frozen);
    cp.map             = cfy::bitrev_map();
    set_crc(cp, std::min(16, cp.k - 1), rng);
    jobs.push_back(fast_job({styled_candidate(cp, kNoiseOnly, rng), styled_candidate(cp, kNoisy, rng)}, l_log2,
                            l_log2 - 1, 2, cfy::kFastAll));
  }
}

// Review F4: nodes narrower than W and than the chunk at every L and M, and
// an SPC node of N/2 in 16 of 128 lanes with odd and even parity
void add_narrow(std::vector<DecJob>& jobs, Rng& rng) {
  for (int l_log2 = 0; l_log2 <= 3; ++l_log2) {
    for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
      const int       n_log2 = 7;
      const int       n      = 1 << n_log2;
      cfy::ListParams lp     = list_of(l_log2, m_log2, 1, cfy::kFastAll);
      const int       width  = kLanes >> l_log2;
      Planter         planter(n_log2, 1 << m_log2);
      for (NodeClass cls : kClasses) {
        for (int size : fit_sizes(cls, n, lp)) {
          int chunk = size >= n / 4 ? std::min(width, 32) : width;
          if (size < chunk) planter.place(cls, size, rng);
        }
      }
      planter.grow(rng, 20);
      cfy::CodeParams cp = plain_code(n_log2, planter.frozen());
      cp.map             = cfy::bitrev_map();
      set_crc(cp, std::min(6, cp.k - 1), rng);
      CandSpec noisy = styled_candidate(cp, kNoisy, rng);
      for (int& value : noisy.llr) value = value == 0 ? 1 : value;
      jobs.push_back(fast_job({noisy, styled_candidate(cp, kNoiseless, rng)}, l_log2, m_log2,
                              rng.range(1, 1 << (1 << m_log2)), cfy::kFastAll));
    }
  }

  // N = 32, M = 1: a rate-0 left half of zero LLRs, then an SPC (L = 1) or
  // rate-1 (L = 2) right half whose messages are the right LLRs
  for (int l_log2 = 0; l_log2 <= 1; ++l_log2) {
    NodeClass            cls = l_log2 == 0 ? NodeClass::Spc : NodeClass::Rate1;
    std::vector<uint8_t> frozen(32, 1);
    for (int i = 0; i < 16; ++i) frozen[16 + i] = class_bit(cls, i, 16);
    cfy::CodeParams cp = plain_code(5, frozen);
    std::vector<CandSpec> cands;
    for (int parity = 0; parity < 2; ++parity) {
      std::vector<int> llr(32, 0);
      int              negative = 0;
      for (int i = 16; i < 32; ++i) {
        llr[i] = rng.range(1, 31) * (rng.chance(40) ? -1 : 1);
        negative += llr[i] < 0 ? 1 : 0;
      }
      if (negative % 2 != parity) llr[16 + rng.below(16)] *= -1;
      cands.push_back(llr_candidate(cp, llr));
    }
    jobs.push_back(fast_job(cands, l_log2, 0, 2, cfy::kFastAll));
  }
}

// Every node's frozen u bits are zero on every final position, and paths
// that leave a node are distinct
void check_nodes(const DecJob& job) {
  for (size_t c = 0; c < job.cands.size(); ++c) {
    cfy::Trace      trace;
    cfy::CodeParams cp = Scoreboard::code_params(job.cands[c], job.params);
    model_run(job.cands[c], job.params, &trace);
    for (const auto& node : trace.nodes) {
      std::set<std::pair<int, std::vector<uint8_t>>> paths;
      for (size_t p = 0; p < node.u.size(); ++p) {
        for (int i = 0; i < node.size; ++i) {
          TB_CHECK(!cp.frozen[node.first + i] || node.u[p][i] == 0,
                   "fast_cases: the model decides u%d = 1, frozen, in the %s node at %d", node.first + i,
                   kClassNames[static_cast<int>(node.cls) - 1], node.first);
        }
        paths.insert({node.origin[p], node.x[p]});
      }
      TB_CHECK(paths.size() == node.x.size(), "fast_cases: the model leaves the %s node at %d with equal paths",
               kClassNames[static_cast<int>(node.cls) - 1], node.first);
    }
  }
}

// ============================================================================
// M = 1 against the bit-decision SCL (review F6)
// ============================================================================

bool same_decode(const cfy::DecResult& a, const cfy::DecResult& b) {
  return a.status == b.status && a.position == b.position && a.best_pm == b.best_pm && a.offset == b.offset &&
         a.payload == b.payload;
}

// M = 1 with every kind off over frozen sets full of nodes, the model
// against the bit-decision SCL first. Returns the frames whose decode with
// every kind on differs from the bit-decision SCL.
int add_bit_decision(std::vector<DecJob>& jobs, Rng& rng) {
  int differ = 0;
  for (int trial = 0; trial < 12; ++trial) {
    int             n_log2 = 5 + trial % 6;
    int             l_log2 = trial % 4;
    int             q      = 1 + trial % 2;
    cfy::ListParams lp     = list_of(l_log2, 0, q, cfy::kFastAll);
    std::vector<uint8_t> frozen = draw_frozen(rng, n_log2, lp, kHalf | kFirst | kLast | kSmall);
    cfy::CodeParams cp = plain_code(n_log2, frozen);
    cp.map             = cfy::bitrev_map();
    set_crc(cp, std::min(16, cp.k - 1), rng);
    std::vector<CandSpec> cands = {styled_candidate(cp, kNoisy, rng), styled_candidate(cp, kTies, rng)};
    DecJob job = fast_job(cands, l_log2, 0, q, 0);
    if (trial % 4 == 3) {
      uint32_t offset = model_run(cands[0], job.params).offset;
      job.params.et   = std::max<uint32_t>(1, offset / 2);
    }
    for (const auto& cand : cands) {
      cfy::CodeParams code = Scoreboard::code_params(cand, job.params);
      auto            y    = cfy::rate_recover(code, cand.llr, nullptr).llr;
      cfy::ListParams off  = Scoreboard::list_params(job.params);
      cfy::DecResult  bits = cfy::bit_scl(code, off, y);
      cfy::DecResult  walk = cfy::decode_fixed(code, off, y);
      TB_CHECK(same_decode(bits, walk), "fast_cases: M = 1 N %d L %d q %d: the model with every kind off "
               "differs from the bit-decision SCL (PM %u/%u, offset %u/%u)", 1 << n_log2, 1 << l_log2, q,
               walk.best_pm, bits.best_pm, walk.offset, bits.offset);
      cfy::ListParams on = off;
      on.fast            = cfy::kFastAll;
      differ += same_decode(bits, cfy::decode_fixed(code, on, y)) ? 0 : 1;
    }
    jobs.push_back(job);
  }
  return differ;
}

}  // namespace

// ============================================================================
// Jobs around fast nodes (fast_jobs)
// ============================================================================

// Code with nodes of every kind, half of them planted
cfy::CodeParams node_code(Rng& rng, int n_log2, int l_log2, int m_log2, int crc_len) {
  cfy::ListParams lp = list_of(l_log2, m_log2, 1, cfy::kFastAll);
  cfy::CodeParams cp = plain_code(n_log2, draw_frozen(rng, n_log2, lp, kHalf | kSmall));
  cp.map             = cfy::bitrev_map();
  set_crc(cp, std::min(crc_len, cp.k - 1), rng);
  return cp;
}

namespace {

// Fixed latencies and no stalls or gaps, so that a job run twice takes the
// same cycles
void steady_timing(Env& env) {
  env.set_backpressure(0);
  env.llr.gap_percent              = 0;
  env.mem.config.read_latency_min  = 6;
  env.mem.config.read_latency_max  = 6;
  env.mem.config.write_latency_min = 6;
  env.mem.config.write_latency_max = 6;
  env.mem.config.interleave_reads  = false;
}

// First AW accept of the burst that holds a record, at or after since
uint64_t record_cycle(const Env& env, uint64_t address, uint64_t since) {
  for (const auto& event : env.mem.write_log) {
    if (event.id != AxiMem::kIdResult || event.cycle_accept < since) continue;
    if (event.address <= address && address < event.address + 16ULL * event.beats) return event.cycle_accept;
  }
  return 0;
}

// Last LLR beat of the job's first packet to its first record
uint64_t decode_cycles(const Env& env, const DecJob& job) {
  uint64_t last   = env.llr.packets[job.packet_ids.front()].last_accept;
  uint64_t record = record_cycle(env, job.cands.front().result_addr, last);
  TB_CHECK(record > last, "fast_jobs: no record of job %u after its last LLR", job.number);
  return record - last;
}

uint64_t run_alone(Env& env, DecJob job) {
  std::vector<DecJob> one = {job};
  run_decode(env, one, 1);
  return decode_cycles(env, one[0]);
}

// DEF_FAST at reset and read back, taken through descriptor bit 31 or not,
// and captured when the descriptor is fetched
void default_kinds(Env& env, Rng& rng) {
  bring_up(env);
  env.set_backpressure(10);
  uint32_t reset_value = env.fw.read(CFY_REG_DEF_FAST);
  TB_CHECK((reset_value & CFY_DEF_FAST_MASK) == 0, "fast_jobs: DEF_FAST reads 0x%08x after reset", reset_value);
  for (uint32_t kinds : {0xFu, 0x5u, 0xAu, 0x0u}) {
    env.fw.write(CFY_REG_DEF_FAST, kinds);
    uint32_t got = env.fw.read(CFY_REG_DEF_FAST);
    TB_CHECK((got & CFY_DEF_FAST_MASK) == kinds, "fast_jobs: DEF_FAST reads 0x%08x after a write of 0x%x", got,
             kinds);
  }

  auto job_of = [&](uint8_t kinds, bool use_default) {
    cfy::CodeParams cp  = node_code(rng, rng.range(7, 9), 2, 1, 16);
    DecJob          job = fast_job({make_candidate(cp, 1.5, rng), make_candidate(cp, 100.0, rng)}, 2, 1, 3, kinds);
    job.use_def_fast    = use_default;
    return job;
  };
  JobParams defaults;
  defaults.fast = cfy::kFastAll;
  env.fw.write_defaults(defaults, Firmware::kDefFast);
  std::vector<DecJob> jobs = {job_of(0, true), job_of(cfy::kFastRep, false), job_of(cfy::kFastAll, true)};
  run_decode(env, jobs, 2);
  defaults.fast = cfy::kFastRate1 | cfy::kFastSpc;
  env.fw.write_defaults(defaults, Firmware::kDefFast);
  jobs = {job_of(cfy::kFastAll, true), job_of(cfy::kFastRate0, false)};
  run_decode(env, jobs, 2);

  // A job queued behind a long one keeps the value of its fetch, and the
  // job queued after the write takes the new one
  defaults.fast = cfy::kFastRate0 | cfy::kFastRep;
  env.fw.write_defaults(defaults, Firmware::kDefFast);
  cfy::CodeParams long_code = node_code(rng, 10, 3, 0, 16);
  DecJob front  = fast_job({make_candidate(long_code, 1.0, rng), make_candidate(long_code, 1.0, rng)}, 3, 0, 2, 0);
  DecJob queued = job_of(0, true);
  env.fw.submit(front);
  env.fw.submit(queued);
  env.fw.send_packets(front);
  env.fw.send_packets(queued);
  uint64_t start = g_cycle;
  while (((get(env.fw.read(CFY_REG_DEC_FETCH), CFY_DEC_FETCH_INDEX_MASK, CFY_DEC_FETCH_INDEX_LSB) - front.slot) &
          (env.fw.dec.size() - 1)) < 2) {
    TB_CHECK(g_cycle - start < 200000, "fast_jobs: job %u not fetched after %" PRIu64 " cycles", queued.number,
             g_cycle - start);
    env.ticks(16);
  }
  defaults.fast = cfy::kFastAll;
  env.fw.write_defaults(defaults, Firmware::kDefFast);
  DecJob later = job_of(0, true);
  env.fw.submit(later);
  env.fw.send_packets(later);
  finish_decode(env, front);
  finish_decode(env, queued);
  finish_decode(env, later);
  check_counters(env);
}

// Jobs without fast nodes before and after jobs with them, alone, keep
// their results and their cycles from the last LLR to the record. The same
// jobs queued together keep their results.
void neighbours(Env& env, Rng& rng) {
  bring_up(env);
  steady_timing(env);
  cfy::CodeParams first_code  = node_code(rng, 9, 2, 1, 16);
  cfy::CodeParams second_code = node_code(rng, 8, 3, 2, 11);
  CandSpec        first_cand  = make_candidate(first_code, 2.0, rng);
  CandSpec        second_cand = make_candidate(second_code, 1.0, rng);
  auto            first       = [&](uint8_t kinds) { return fast_job({first_cand}, 2, 1, 4, kinds); };
  auto            second      = [&](uint8_t kinds) { return fast_job({second_cand}, 3, 2, 4, kinds); };

  uint64_t first_before  = run_alone(env, first(0));
  uint64_t second_before = run_alone(env, second(0));
  uint64_t fast_first    = run_alone(env, first(cfy::kFastAll));
  uint64_t first_after   = run_alone(env, first(0));
  uint64_t second_after  = run_alone(env, second(0));
  uint64_t fast_second   = run_alone(env, second(cfy::kFastAll));
  uint64_t first_last    = run_alone(env, first(0));
  std::printf("fast_jobs: cycles from the last LLR to the record, N 512 L 4 M 2 without fast nodes %" PRIu64
              ", %" PRIu64 " and %" PRIu64 ", with them %" PRIu64 "; N 256 L 8 M 4 without %" PRIu64 " and %" PRIu64
              ", with %" PRIu64 "\n",
              first_before, first_after, first_last, fast_first, second_before, second_after, fast_second);
  TB_CHECK(first_after == first_before && first_last == first_before && second_after == second_before,
           "fast_jobs: a job without fast nodes takes other cycles after a job with them (%" PRIu64 ", %" PRIu64
           " and %" PRIu64 " for the first, %" PRIu64 " and %" PRIu64 " for the second)",
           first_before, first_after, first_last, second_before, second_after);

  std::vector<DecJob> queued = {first(0), second(cfy::kFastAll), second(0), first(cfy::kFastAll), first(0)};
  run_decode(env, queued, 2);
  check_counters(env);
}

// Early termination at the end of a node, some with the threshold passed
// by a step inside the node
void node_stops(Env& env, Rng& rng, int count) {
  bring_up(env);
  env.set_backpressure(10);
  std::vector<DecJob> jobs;
  for (int i = 0; i < count; ++i) {
    int      l_log2 = i % 4;
    int      m_log2 = i % 3;
    bool     inside = i % 2 == 0;
    uint32_t threshold = 0;
    DecJob   job;
    for (int tries = 0; threshold == 0; ++tries) {
      TB_CHECK(tries < 40, "fast_jobs: no node end to stop at, L %d M %d", 1 << l_log2, 1 << m_log2);
      cfy::CodeParams cp = node_code(rng, rng.range(7, 9), l_log2, m_log2, 11);
      job                = fast_job({make_candidate(cp, 0.5 * rng.range(-2, 4), rng)}, l_log2, m_log2,
                                    1 << (1 << m_log2), cfy::kFastAll);
      threshold          = node_end_threshold(job.cands[0], job.params, rng, inside);
    }
    job.params.et = threshold;
    cfy::Trace     trace;
    cfy::DecResult dec = model_run(job.cands[0], job.params, &trace);
    TB_CHECK(dec.early_term && !trace.nodes.empty() && trace.nodes.back().early_term,
             "fast_jobs: threshold %u does not stop the model at a node end", threshold);
    jobs.push_back(job);
  }
  run_decode(env, jobs, 2);
  check_counters(env);
}

// ============================================================================
// Node phases read from the design
// ============================================================================

// Nets of the bound cfy_fast_cover made public by dv/tb/tb_public.vlt. A
// build without the bound module, such as a netlist harness, has none.
template <typename Root, typename = void>
struct HasNodeProbe : std::false_type {};

template <typename Root>
struct HasNodeProbe<Root, std::void_t<decltype(std::declval<Root&>().cfy_top__DOT__u_fast_cover__DOT__abort_seen)>>
    : std::true_type {};

struct ProbeSample {
  bool cand_start  = false;
  bool node_start  = false;
  int  kind        = 0;
  bool last        = false;
  bool several     = false;
  bool step        = false;
  bool split_step  = false;
  bool split_end   = false;
  bool splits_open = false;
  bool node_end    = false;
  bool abort       = false;
};

template <typename Root>
bool read_probe(Root* root, ProbeSample& sample) {
  if constexpr (HasNodeProbe<Root>::value) {
    sample.cand_start  = root->cfy_top__DOT__u_fast_cover__DOT__cand_start_i;
    sample.node_start  = root->cfy_top__DOT__u_fast_cover__DOT__node_start_i;
    sample.kind        = root->cfy_top__DOT__u_fast_cover__DOT__node_kind_i;
    sample.last        = root->cfy_top__DOT__u_fast_cover__DOT__node_last_i;
    sample.several     = root->cfy_top__DOT__u_fast_cover__DOT__several_chunks;
    sample.step        = root->cfy_top__DOT__u_fast_cover__DOT__step_valid_i;
    sample.split_step  = root->cfy_top__DOT__u_fast_cover__DOT__split_step;
    sample.split_end   = root->cfy_top__DOT__u_fast_cover__DOT__split_end;
    sample.splits_open = root->cfy_top__DOT__u_fast_cover__DOT__splits_open_q;
    sample.node_end    = root->cfy_top__DOT__u_fast_cover__DOT__node_end;
    sample.abort       = root->cfy_top__DOT__u_fast_cover__DOT__abort_seen;
    return true;
  } else {
    (void)root;
    (void)sample;
    return false;
  }
}

constexpr uint64_t kNever = ~0ULL;

// node_kind encoding of the package
constexpr int kKindRate0 = 1;
constexpr int kKindRep   = 3;

// One node as the design decodes it, cycles from the probe's origin
struct NodeRecord {
  int      kind       = 0;
  bool     short_path = false;  // rate-0 that does not end the codeword
  bool     wide       = false;  // rate-0 or REP of several chunks
  uint64_t start      = 0;      // first capture
  uint64_t step       = kNever;  // first step into cfy_lpn
  uint64_t split      = kNever;  // first split
  uint64_t end        = kNever;  // survivors of its last step
};

enum Phase { kCapture, kSplits, kShortOpen, kUpdateInFlight, kNodeOpen, kPhases };

const char* kPhaseNames[] = {"a multi-chunk capture", "the splits of a rate-1 or SPC node",
                             "a short-path rate-0 node", "a short-path update in flight", "a fast node"};

// Only the first capture of a node is visible, so a multi-chunk capture is
// placed in the cycle of that capture, when at least one chunk is still to
// come. A node's splits run from the cycle after its first split to its last
// survivors, as in c_abort_splits. A short-path node is open from its first
// capture to the survivors of its update, which is in flight from the cycle
// it leaves.
bool node_in(const NodeRecord& node, Phase phase, uint64_t c) {
  switch (phase) {
    case kCapture: return node.wide && c == node.start;
    case kSplits: return node.split != kNever && c > node.split && c < node.end;
    case kShortOpen: return node.short_path && c >= node.start && c < node.end;
    case kUpdateInFlight: return node.short_path && node.step != kNever && c >= node.step && c < node.end;
    default: return c >= node.start && c < node.end;
  }
}

// Phases of the design at the first abort broadcast that stops a candidate
struct AbortHit {
  uint64_t cycle   = 0;
  uint64_t split   = 0;     // latest first split of a node ahead of it
  bool     repeats = true;  // every node so far started as in the reference
  bool     phase[kPhases] = {};
};

// Follows the nodes of the decode core each cycle from the node starts,
// steps and node-end survivors of cfy_fast_cover. Steps leave and
// survivors return in walk order, and an open short-path node is older than
// any node of the long path, so a step or node end belongs to the oldest
// short-path update pending, then to the one long-path node open
// (Microarchitecture, Sections 4.9 and 6.4).
class NodeProbe {
 public:
  explicit NodeProbe(Env& env) : env_(env) {
    ProbeSample unused;
    TB_CHECK(read_probe(env.dut->rootp, unused), "%s: the build has no public nets of u_fast_cover, so no node "
             "phase can be read", g_test.c_str());
    env.on_sample = [this] { sample(); };
  }
  ~NodeProbe() { env_.on_sample = nullptr; }

  // History from the current cycle, against a reference run if given
  void restart(const std::vector<NodeRecord>* reference = nullptr) {
    origin_    = g_cycle;
    reference_ = reference;
    nodes.clear();
    aborts.clear();
    pending_.clear();
    flight_.clear();
    long_        = -1;
    first_       = 0;
    first_splits = 0;
    last_split   = 0;
  }

  uint64_t now() const { return g_cycle - origin_; }

  // Phase of the last sampled cycle
  bool in(Phase phase) const {
    uint64_t c = last_cycle_;
    if (phase == kSplits) return last_.splits_open && !last_.split_end;
    for (size_t i = first_; i < nodes.size(); ++i) {
      if (node_in(nodes[i], phase, c)) return true;
    }
    return false;
  }

  // Every node started so far started at the cycle of the reference
  bool repeats() const {
    if (!reference_ || nodes.size() > reference_->size()) return false;
    for (size_t i = 0; i < nodes.size(); ++i) {
      if (nodes[i].start != (*reference_)[i].start || nodes[i].kind != (*reference_)[i].kind) return false;
    }
    return true;
  }

  std::vector<NodeRecord> nodes;
  std::vector<AbortHit>   aborts;
  uint64_t                first_splits = 0;  // nodes whose first split has left
  uint64_t                last_split   = 0;  // cycle of the latest first split

 private:
  void sample() {
    ProbeSample s;
    read_probe(env_.dut->rootp, s);
    uint64_t c = now();
    if (s.cand_start) {
      first_ = nodes.size();
      pending_.clear();
      flight_.clear();
      long_ = -1;
    }

    // Survivors, then steps, then the node start of the cycle
    if (s.node_end) {
      if (!flight_.empty()) {
        nodes[flight_.front()].end = c;
        flight_.pop_front();
      } else {
        TB_CHECK(long_ >= 0 && nodes[long_].step != kNever, "%s: node-end survivors at cycle %" PRIu64 " with no "
                 "node step in flight", g_test.c_str(), c);
        nodes[long_].end = c;
        long_            = -1;
      }
    }
    if (s.step) {
      if (!pending_.empty()) {
        nodes[pending_.front()].step = c;
        flight_.push_back(pending_.front());
        pending_.pop_front();
      } else {
        TB_CHECK(long_ >= 0, "%s: node step at cycle %" PRIu64 " with no node open", g_test.c_str(), c);
        if (nodes[long_].step == kNever) nodes[long_].step = c;
      }
    }
    if (s.split_step && long_ >= 0 && nodes[long_].split == kNever) {
      nodes[long_].split = c;
      last_split         = c;
      ++first_splits;
    }
    if (s.node_start) {
      TB_CHECK(long_ < 0, "%s: node start at cycle %" PRIu64 " while the node started at %" PRIu64 " is open",
               g_test.c_str(), c, long_ >= 0 ? nodes[long_].start : 0);
      NodeRecord node;
      node.kind       = s.kind;
      node.short_path = s.kind == kKindRate0 && !s.last;
      node.wide       = s.several && (s.kind == kKindRate0 || s.kind == kKindRep);
      node.start      = c;
      nodes.push_back(node);
      int index = static_cast<int>(nodes.size()) - 1;
      if (node.short_path) {
        pending_.push_back(index);
      } else {
        long_ = index;
      }
    }
    last_       = s;
    last_cycle_ = c;

    if (s.abort) {
      AbortHit hit;
      hit.cycle   = c;
      hit.split   = last_split;
      hit.repeats = repeats();
      for (int p = 0; p < kPhases; ++p) hit.phase[p] = in(static_cast<Phase>(p));
      aborts.push_back(hit);
    }
  }

  Env&                           env_;
  const std::vector<NodeRecord>* reference_ = nullptr;
  uint64_t                       origin_    = 0;
  uint64_t                       last_cycle_ = 0;
  ProbeSample                    last_;
  std::deque<int>                pending_;  // short-path updates not yet sent
  std::deque<int>                flight_;   // short-path updates awaiting survivors
  int                            long_  = -1;
  size_t                         first_ = 0;  // first node of the current candidate
};

// Aborts while the second candidate of a job decodes, its code made of
// rate-1 and SPC nodes of W positions at L = 8. From a cycle of a run of
// the same job without the abort on, each abort is written up to 23 cycles
// after the first split of a node has left, and its broadcast must reach
// the decode core inside that node's splits. Seven splits at L = 8 take
// about 50 cycles. The job behind is exact.
void abort_in_splits(Env& env, Rng& rng, int steps) {
  bring_up(env);
  steady_timing(env);
  const int            width = kLanes >> 3;
  std::vector<uint8_t> frozen(1024);
  for (int first = 0; first < 1024; first += width) {
    NodeClass cls = (first / width) % 2 ? NodeClass::Spc : NodeClass::Rate1;
    for (int i = 0; i < width; ++i) frozen[first + i] = class_bit(cls, i, width);
  }
  cfy::CodeParams cp = plain_code(10, frozen);
  cp.map             = cfy::bitrev_map();
  set_crc(cp, 16, rng);
  std::vector<CandSpec> cands;
  for (int c = 0; c < 3; ++c) cands.push_back(make_candidate(cp, 3.0, rng));
  cfy::CodeParams small = node_code(rng, 7, 1, 1, 6);

  // Window of the second candidate's decode, from the doorbell
  DecJob reference = fast_job(cands, 3, 0, 2, cfy::kFastAll);
  env.fw.submit(reference);
  uint64_t doorbell = g_cycle;
  env.fw.send_packets(reference);
  finish_decode(env, reference);
  uint64_t begin = record_cycle(env, reference.cands[0].result_addr, doorbell) - doorbell;
  uint64_t end   = record_cycle(env, reference.cands[1].result_addr, doorbell) - doorbell;
  TB_CHECK(end > begin + 100, "fast_jobs: second candidate decoded in %" PRIu64 " cycles", end - begin);

  NodeProbe   probe(env);
  int         in_splits = 0;
  std::string offsets;
  for (int step = 1; step < steps; ++step) {
    DecJob job    = fast_job(cands, 3, 0, 2, cfy::kFastAll);
    DecJob behind = fast_job({make_candidate(small, 2.0, rng)}, 1, 1, 2, cfy::kFastAll);
    env.fw.submit(job);
    probe.restart();
    uint64_t at = g_cycle + begin + (end - begin) * static_cast<uint64_t>(step) / static_cast<uint64_t>(steps);
    env.fw.send_packets(job);
    env.fw.submit(behind);
    env.fw.send_packets(behind);
    env.wait_until([&] { return g_cycle >= at; }, 1000000, "abort cycle");
    uint64_t splits = probe.first_splits;
    env.wait_until([&] { return probe.first_splits > splits; }, end - begin, "first split of a node");
    env.ticks(rng.below(24));
    env.fw.write(CFY_REG_ABORT, static_cast<uint32_t>(job.slot));
    job.expect_job_status = kJobAborted;
    job.abort_race        = true;
    finish_decode(env, job);
    finish_decode(env, behind);
    auto status_of = [&](int c) {
      return static_cast<int>(get(env.mem.read32(job.cands[c].result_addr), CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
    };
    TB_CHECK(status_of(0) != kCandAborted && status_of(1) == kCandAborted,
             "fast_jobs: abort %" PRIu64 " cycles into a window of %" PRIu64 " left candidate statuses %d and %d",
             at - job.submit_cycle, end - begin, status_of(0), status_of(1));
    TB_CHECK(!probe.aborts.empty() && probe.aborts.front().phase[kSplits],
             "fast_jobs: abort written after a node's first split reached the decode core %s",
             probe.aborts.empty() ? "never" : "outside the node's splits");
    ++in_splits;
    offsets += (offsets.empty() ? "" : ", ") + std::to_string(probe.aborts.front().cycle - probe.aborts.front().split);
  }
  check_counters(env);
  std::printf("fast_jobs: %d aborts in the second candidate's decode, %" PRIu64 " to %" PRIu64
              " cycles after the doorbell, %d of them inside a node's splits by u_fast_cover, broadcast %s cycles "
              "after the node's first split\n", steps - 1, begin, end, in_splits, offsets.c_str());
}

// ============================================================================
// Reset and abort inside fast nodes
// ============================================================================

// Frozen set made of fast nodes alone, each of a class drawn among those
// that fit at its place. A node larger than 2M is placed at a given percent,
// and split otherwise. The node that ends the codeword is placed at the
// least size at which a class fits there, because smaller ones do not.
std::vector<uint8_t> tiled_frozen(Rng& rng, int n_log2, const cfy::ListParams& lp, int percent) {
  const int            n = 1 << n_log2;
  std::vector<uint8_t> frozen(n, 1);
  auto                 fitting = [&](int first, int size) {
    std::vector<NodeClass> classes;
    for (NodeClass cls : kClasses) {
      if (size >= 2 * lp.m && size <= n / 2 && !(cls == NodeClass::Spc && size < 4) &&
          cfy::fast_node_fits_at(cls, first, size, n, lp)) {
        classes.push_back(cls);
      }
    }
    return classes;
  };
  std::function<void(int, int)> tile = [&](int first, int size) {
    std::vector<NodeClass> classes   = fitting(first, size);
    bool                   end_least = first + size == n && fitting(first + size / 2, size / 2).empty();
    TB_CHECK(!classes.empty() || size > 2 * lp.m, "tiled code: no class fits %d positions at %d", size, first);
    if (!classes.empty() && (size == 2 * lp.m || end_least || rng.chance(percent))) {
      NodeClass cls = rng.pick(classes);
      for (int i = 0; i < size; ++i) frozen[first + i] = class_bit(cls, i, size);
      return;
    }
    tile(first, size / 2);
    tile(first + size / 2, size / 2);
  };
  tile(0, n);
  if (free_count(frozen) == 0) frozen[n - 1] = 0;
  return frozen;
}

// Positions of the code inside fast nodes, and the kinds of those nodes
int fast_positions(const cfy::CodeParams& cp, const cfy::ListParams& lp, uint8_t& kinds) {
  int covered = 0;
  for (const auto& node : cfy::fast_nodes(cp, lp)) {
    covered += node.size;
    kinds |= cfy::fast_flag(node.cls);
  }
  return covered;
}

// One CRC for every code of a job, below the least K
void share_crc(std::vector<cfy::CodeParams>& codes, int longest, Rng& rng) {
  int k_least = codes.front().k;
  for (const auto& cp : codes) k_least = std::min(k_least, cp.k);
  cfy::CodeParams crc = codes.front();
  set_crc(crc, std::min(longest, k_least - 1), rng);
  for (auto& cp : codes) {
    cp.crc_len  = crc.crc_len;
    cp.crc_poly = crc.crc_poly;
    cp.crc_init = crc.crc_init;
    cp.id       = static_cast<uint16_t>(rng.bits(16));
  }
}

// Three candidates whose codes are fast nodes from end to end, N = 512 and
// 1,024, with every kind that fits at the list and symbol size among them.
// Small nodes are drawn more often, so that each decode takes a few hundred
// cycles at L = 1 as well.
DecJob tiled_job(Rng& rng, int l_log2, int m_log2) {
  cfy::ListParams lp = list_of(l_log2, m_log2, 1, cfy::kFastAll);
  uint8_t         wanted = 0;
  for (NodeClass cls : kClasses) {
    if (!fit_sizes(cls, 1024, lp).empty()) wanted |= cfy::fast_flag(cls);
  }
  std::vector<cfy::CodeParams> codes;
  uint8_t                      found = 0;
  for (int tries = 0; tries < 40 && (codes.size() < 3 || (found & wanted) != wanted); ++tries) {
    if (codes.size() == 3) {
      codes.clear();
      found = 0;
    }
    for (int c = 0; c < 3; ++c) {
      int             n_log2 = rng.range(9, 10);
      cfy::CodeParams cp     = plain_code(n_log2, tiled_frozen(rng, n_log2, lp, 15));
      cp.map                 = cfy::bitrev_map();
      TB_CHECK(fast_positions(cp, lp, found) == 1 << n_log2,
               "fast_reset: a tiled code of N %d has positions outside fast nodes", 1 << n_log2);
      codes.push_back(cp);
    }
  }
  TB_CHECK((found & wanted) == wanted, "fast_reset: tiled codes at L %d M %d hold kinds 0x%x of 0x%x", 1 << l_log2,
           1 << m_log2, found, wanted);
  share_crc(codes, 11, rng);
  std::vector<CandSpec> cands;
  for (const auto& cp : codes) cands.push_back(make_candidate(cp, 0.5 * rng.range(1, 6), rng));
  int q = rng.range(1, 1 << (1 << m_log2));
  return fast_job(cands, l_log2, m_log2, q, cfy::kFastAll);
}

// The same job again at the same addresses, so that its bursts and its
// cycles repeat those of the first run
DecJob rerun(const DecJob& done) {
  DecJob job;
  job.params    = done.params;
  job.cands     = done.cands;
  job.list_addr = done.list_addr;
  return job;
}

// Cycles from the doorbell to the AW accept of each candidate's record
std::vector<uint64_t> record_offsets(const Env& env, const DecJob& job, uint64_t doorbell) {
  std::vector<uint64_t> offsets;
  for (const auto& cand : job.cands) {
    uint64_t cycle = record_cycle(env, cand.result_addr, doorbell);
    offsets.push_back(cycle > doorbell ? cycle - doorbell : 0);
  }
  return offsets;
}

// Decode window of candidate c >= 1 by the cycles of a run without a reset
// or an abort: from the record of the candidate ahead, past the level-1
// pre-computation, to ahead of the candidate's own selection and result
struct Window {
  int      cand  = 0;
  uint64_t begin = 0;
  uint64_t end   = 0;
};

constexpr uint64_t kAfterRecord   = 24;
constexpr uint64_t kBeforeRecord  = 120;

std::vector<Window> decode_windows(const DecJob& job, const std::vector<uint64_t>& records) {
  std::vector<Window> windows;
  for (size_t c = 1; c < job.cands.size(); ++c) {
    Window window;
    window.cand  = static_cast<int>(c);
    window.begin = records[c - 1] + (1u << job.cands[c].cp.n_log2) / 32 + kAfterRecord;
    window.end   = records[c] > kBeforeRecord ? records[c] - kBeforeRecord : 0;
    if (records[c - 1] > 0 && window.end > window.begin) windows.push_back(window);
  }
  return windows;
}

// Registers after a reset, every one at its reset value
struct ResetValue {
  uint16_t    address;
  uint32_t    value;
  const char* name;
};

const ResetValue kResetValues[] = {
    {CFY_REG_ID, CFY_ID_VALUE, "ID"},           {CFY_REG_CTRL, 0, "CTRL"},
    {CFY_REG_STATUS, 0, "STATUS"},              {CFY_REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
    {CFY_REG_IRQ_STATUS, 0, "IRQ_STATUS"},      {CFY_REG_ERR_CAPTURE, 0, "ERR_CAPTURE"},
    {CFY_REG_DEC_BASE_LO, 0, "DEC_BASE_LO"},    {CFY_REG_DEC_BASE_HI, 0, "DEC_BASE_HI"},
    {CFY_REG_DEC_SIZE, 1, "DEC_SIZE"},          {CFY_REG_DEC_HEAD, 0, "DEC_HEAD"},
    {CFY_REG_DEC_TAIL, 0, "DEC_TAIL"},          {CFY_REG_DEC_FETCH, 0, "DEC_FETCH"},
    {CFY_REG_DEC_SEQ, 0, "DEC_SEQ"},            {CFY_REG_ENC_BASE_LO, 0, "ENC_BASE_LO"},
    {CFY_REG_ENC_BASE_HI, 0, "ENC_BASE_HI"},    {CFY_REG_ENC_SIZE, 1, "ENC_SIZE"},
    {CFY_REG_ENC_HEAD, 0, "ENC_HEAD"},          {CFY_REG_ENC_TAIL, 0, "ENC_TAIL"},
    {CFY_REG_ENC_FETCH, 0, "ENC_FETCH"},        {CFY_REG_ENC_SEQ, 0, "ENC_SEQ"},
    {CFY_REG_DEF_LIST, CFY_DEF_LIST_RESET, "DEF_LIST"}, {CFY_REG_DEF_CRC_POLY, 0, "DEF_CRC_POLY"},
    {CFY_REG_DEF_CRC_INIT, 0, "DEF_CRC_INIT"},  {CFY_REG_DEF_CRC_LEN, 0, "DEF_CRC_LEN"},
    {CFY_REG_DEF_ET, 0, "DEF_ET"},              {CFY_REG_DEF_FAST, 0, "DEF_FAST"},
    {CFY_REG_CNT_DECODED, 0, "CNT_DECODED"},    {CFY_REG_CNT_CRC_PASS, 0, "CNT_CRC_PASS"},
    {CFY_REG_CNT_CRC_FAIL, 0, "CNT_CRC_FAIL"},  {CFY_REG_CNT_EARLY_TERM, 0, "CNT_EARLY_TERM"},
    {CFY_REG_CNT_ABORTED, 0, "CNT_ABORTED"},    {CFY_REG_CNT_ERRORS, 0, "CNT_ERRORS"}};

void check_reset_values(Env& env, int round) {
  TB_CHECK(!env.dut->irq_o, "fast_reset: round %d, irq_o high after reset", round);
  for (const auto& reg : kResetValues) {
    uint32_t value = env.fw.read(reg.address);
    TB_CHECK(value == reg.value, "fast_reset: round %d, %s reads 0x%08x after a reset inside a node, expected 0x%08x",
             round, reg.name, value, reg.value);
  }
}

// Frozen set of blocks of 8W positions: a rate-0 node of 2W, a walked pair
// of symbols with nodes of 2M to W after it, rate-0 and REP in turn, then
// two REP nodes of 2W. The nodes of 2W span at least two chunks, and every
// rate-0 node takes the short path, as none ends the codeword.
std::vector<uint8_t> chunk_frozen(Rng& rng, int n_log2, int l_log2, int m_log2) {
  const int            n     = 1 << n_log2;
  const int            m     = 1 << m_log2;
  const int            width = kLanes >> l_log2;
  std::vector<uint8_t> frozen(n, 1);
  for (int first = 0; first < n; first += 8 * width) {
    int pair          = first + 2 * width;
    frozen[pair]      = 0;
    frozen[pair + 1]  = 1;
    for (int i = 2; i < 2 * m; ++i) frozen[pair + i] = rng.chance(50) ? 1 : 0;
    bool rep = true;
    for (int size = 2 * m; size < 2 * width; size *= 2) {
      NodeClass cls = rep ? NodeClass::Rep : NodeClass::Rate0;
      for (int i = 0; i < size; ++i) frozen[pair + size + i] = class_bit(cls, i, size);
      rep = !rep;
    }
    for (int half : {4, 6}) {
      for (int i = 0; i < 2 * width; ++i) frozen[first + half * width + i] = class_bit(NodeClass::Rep, i, 2 * width);
    }
  }
  return frozen;
}

// Parts of a candidate's combining buffer read since a cycle: 0 for none,
// 1 for the body alone, 2 for body and tail, and -1 for any other beats,
// such as a part read in pieces or a beat read twice
int comb_parts(const Env& env, const CandSpec& cand, uint64_t since) {
  const int        beats = (1 << cand.cp.n_log2) / 8;
  const int        body  = beats - 4;
  std::vector<int> reads(beats, 0);
  for (const auto& event : env.mem.read_log) {
    if (event.id != AxiMem::kIdComb || event.cycle_accept < since) continue;
    for (int beat = 0; beat < event.beats; ++beat) {
      uint64_t address = event.address + 16ULL * beat;
      if (address < cand.comb_addr || address >= cand.comb_addr + 16ULL * beats) continue;
      ++reads[(address - cand.comb_addr) / 16];
    }
  }
  int body_read = 0, tail_read = 0;
  for (int beat = 0; beat < beats; ++beat) {
    if (reads[beat] > 1) return -1;
    (beat < body ? body_read : tail_read) += reads[beat];
  }
  if (body_read == 0 && tail_read == 0) return 0;
  if (body_read == body && tail_read == 0 && body > 0) return 1;
  if (body_read == body && tail_read == 4) return 2;
  return -1;
}

// Aborts at every cycle of a span longer than one block of the second
// candidate's code, so that some land while a node of two chunks or more is
// captured and some while a short-path rate-0 update is in flight. The span
// is the candidate's decode cycles over its block count, from a run
// without the abort. Each broadcast is placed among the nodes that
// u_fast_cover saw in that run and in its own, and each case needs an abort
// in a multi-chunk capture, one while a short-path node is open and one
// once its update has left. The first candidate reads its combining buffer
// whole, and each aborted one reads nothing, its body or the whole buffer,
// and nothing after one that read less (Interface, Section 7.3).
void abort_in_nodes(Env& env, Rng& rng, bool large) {
  struct Case {
    int l_log2;
    int m_log2;
    int n_log2;
  };
  std::vector<Case> cases = {{3, 0, 9}, {2, 1, 10}};
  if (large) {
    cases.push_back({1, 2, 10});
    cases.push_back({1, 0, 10});
  }
  constexpr uint32_t kMissed = 1u << CFY_IRQ_ABORT_MISSED_LSB;

  for (const Case& config : cases) {
    bring_up(env);
    steady_timing(env);
    const int       width = kLanes >> config.l_log2;
    cfy::ListParams lp    = list_of(config.l_log2, config.m_log2, 1, cfy::kFastAll);

    // Codes, the second one checked in the model for its nodes
    std::vector<cfy::CodeParams> codes = {node_code(rng, 6, config.l_log2, config.m_log2, 6),
                                          plain_code(config.n_log2, chunk_frozen(rng, config.n_log2, config.l_log2,
                                                                                 config.m_log2))};
    codes[1].map = cfy::bitrev_map();
    share_crc(codes, 6, rng);
    const int n  = 1 << config.n_log2;
    int       wide = 0, short_path = 0;
    for (const auto& node : cfy::fast_nodes(codes[1], lp)) {
      int chunk = node.size >= n / 4 ? std::min(width, 32) : width;
      if (node.size > chunk && (node.cls == NodeClass::Rate0 || node.cls == NodeClass::Rep)) ++wide;
      if (node.cls == NodeClass::Rate0 && node.first + node.size < n) ++short_path;
    }
    TB_CHECK(wide > 0 && short_path > 0, "fast_jobs: L %d M %d N %d, %d nodes wider than a chunk and %d short-path "
             "rate-0 nodes in the model", 1 << config.l_log2, 1 << config.m_log2, n, wide, short_path);

    std::vector<CandSpec> cands = {make_candidate(codes[0], 2.0, rng), make_candidate(codes[1], 1.0, rng),
                                   make_candidate(codes[1], 1.0, rng)};
    for (auto& cand : cands) {
      int size       = 1 << cand.cp.n_log2;
      cand.comb_read = true;
      cand.comb_addr = env.fw.alloc(2ULL * size, 16);
      for (int i = 0; i < size; ++i) {
        uint8_t bytes[2];
        int16_t value = static_cast<int16_t>(rng.range(-200, 200));
        bytes[0]      = static_cast<uint8_t>(value);
        bytes[1]      = static_cast<uint8_t>(static_cast<uint16_t>(value) >> 8);
        env.mem.write_bytes(cand.comb_addr + 2ULL * i, bytes, 2);
      }
    }
    cfy::CodeParams small = node_code(rng, 7, 1, 1, 6);

    // Window of the second candidate's decode and its nodes, from the
    // doorbell
    NodeProbe probe(env);
    DecJob    reference = fast_job(cands, config.l_log2, config.m_log2, 2, cfy::kFastAll);
    env.fw.submit(reference);
    uint64_t doorbell = g_cycle;
    probe.restart();
    env.fw.send_packets(reference);
    finish_decode(env, reference);
    std::vector<NodeRecord> nodes = probe.nodes;
    std::vector<uint64_t> records = record_offsets(env, reference, doorbell);
    std::vector<Window>   windows = decode_windows(reference, records);
    TB_CHECK(!windows.empty() && windows.front().cand == 1, "fast_jobs: no decode window of the second candidate "
             "(records at %" PRIu64 " and %" PRIu64 ")", records[0], records[1]);
    const Window& window = windows.front();
    uint64_t      blocks = static_cast<uint64_t>(n / (8 * width));
    uint64_t      period = (records[1] - records[0]) / blocks;
    uint64_t      span   = std::min(window.end - window.begin, (large ? 2 : 1) * period + 16);
    uint64_t      start  = window.begin + (window.end - window.begin - span) / 2;

    int aborts           = 0;
    int read_parts[3][3] = {};
    int phases[kPhases]  = {};
    for (uint64_t at = start; at < start + span; ++at) {
      DecJob job         = rerun(reference);
      env.fw.causes_seen = 0;
      env.fw.submit(job);
      doorbell = g_cycle;
      probe.restart(&nodes);
      env.fw.send_packets(job);
      env.wait_until([&] { return g_cycle >= doorbell + at; }, 1000000, "abort cycle");
      uint64_t first = record_cycle(env, job.cands[0].result_addr, doorbell);
      TB_CHECK(first == doorbell + records[0] && record_cycle(env, job.cands[1].result_addr, doorbell) == 0,
               "fast_jobs: first record %" PRIu64 " cycles after the doorbell, %" PRIu64 " without the abort, so "
               "the abort cycles do not cover the block", first - doorbell, records[0]);
      env.fw.write(CFY_REG_ABORT, static_cast<uint32_t>(job.slot));
      DecJob behind = fast_job({make_candidate(small, 2.0, rng)}, 1, 1, 2, cfy::kFastAll);
      env.fw.submit(behind);
      env.fw.send_packets(behind);
      job.expect_job_status = kJobAborted;
      job.abort_race        = true;
      finish_decode(env, job);
      finish_decode(env, behind);
      ++aborts;

      auto status_of = [&](int c) {
        return static_cast<int>(get(env.mem.read32(job.cands[c].result_addr), CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
      };
      TB_CHECK(status_of(0) != kCandAborted && status_of(1) == kCandAborted && status_of(2) == kCandAborted,
               "fast_jobs: L %d M %d, abort %" PRIu64 " cycles after the doorbell left candidate statuses %d, %d "
               "and %d", 1 << config.l_log2, 1 << config.m_log2, at, status_of(0), status_of(1), status_of(2));
      TB_CHECK(!(env.fw.causes_seen & kMissed), "fast_jobs: abort %" PRIu64 " cycles after the doorbell, inside "
               "the second candidate's decode, reported missed", at);
      int ahead = 2;
      for (int c = 0; c < 3; ++c) {
        int parts = comb_parts(env, job.cands[c], job.submit_cycle);
        TB_CHECK(parts >= 0 && (c > 0 || parts == 2) && (ahead == 2 || parts == 0),
                 "fast_jobs: abort %" PRIu64 " cycles after the doorbell, candidate %d read combining parts %d "
                 "(0 none, 1 body, 2 both, -1 other beats) after %d for the candidate ahead", at, c, parts, ahead);
        ++read_parts[c][parts];
        ahead = parts;
      }

      // Phase of the second candidate's nodes at the broadcast
      TB_CHECK(!probe.aborts.empty(), "fast_jobs: abort %" PRIu64 " cycles after the doorbell never reached the "
               "decode core", at);
      const AbortHit& hit = probe.aborts.front();
      TB_CHECK(hit.repeats, "fast_jobs: abort %" PRIu64 " cycles after the doorbell, the nodes ahead of its "
               "broadcast at %" PRIu64 " did not start at the cycles of the run without it", at, hit.cycle);
      for (int p = 0; p < kPhases; ++p) phases[p] += hit.phase[p] ? 1 : 0;
    }
    check_counters(env);
    std::printf("fast_jobs: L %d M %d N %d, %d nodes wider than a chunk and %d short-path rate-0 nodes, %d aborts "
                "at every cycle from %" PRIu64 " after the doorbell, the block %" PRIu64 " cycles, the window %" PRIu64
                " to %" PRIu64 "\n",
                1 << config.l_log2, 1 << config.m_log2, n, wide, short_path, aborts, start, period, window.begin,
                window.end);
    std::printf("fast_jobs: combining parts read by the aborted candidates, none, body and both: second %d, %d "
                "and %d, third %d, %d and %d\n",
                read_parts[1][0], read_parts[1][1], read_parts[1][2], read_parts[2][0], read_parts[2][1],
                read_parts[2][2]);
    std::printf("fast_jobs: aborts by u_fast_cover: %d in %s, %d in %s, %d in %s, %d in %s\n", phases[kCapture],
                kPhaseNames[kCapture], phases[kShortOpen], kPhaseNames[kShortOpen], phases[kUpdateInFlight],
                kPhaseNames[kUpdateInFlight], phases[kNodeOpen], kPhaseNames[kNodeOpen]);
    for (Phase phase : {kCapture, kShortOpen, kUpdateInFlight}) {
      TB_CHECK(phases[phase] > 0, "fast_jobs: L %d M %d N %d, none of %d aborts reached the decode core in %s",
               1 << config.l_log2, 1 << config.m_log2, n, aborts, kPhaseNames[phase]);
    }
  }
}

}  // namespace

// ============================================================================
// Sweep over codes, lists and LLRs
// ============================================================================

TB_TEST(fast_sweep) {
  bring_up(env);
  env.set_backpressure(20);
  env.sb.keep_going = true;
  int jobs_to_run   = options.frames > 0 ? options.frames : (options.large ? 1000 : 40);

  // Points from the seed and job index alone, four jobs queued at a time
  NodeCount          nodes;
  std::map<int, int> styles;
  for (int first = 0; first < jobs_to_run; first += 4) {
    std::vector<DecJob> batch;
    for (int j = first; j < std::min(first + 4, jobs_to_run); ++j) {
      Rng stimulus = frame_rng(g_seed, static_cast<uint64_t>(j));
      batch.push_back(sweep_job(stimulus, j));
      for (size_t c = 0; c < batch.back().cands.size(); ++c) ++styles[(j + 2 * static_cast<int>(c)) % kStyles];
    }
    run_decode(env, batch, 2);
    for (const auto& job : batch) nodes.add(job);
  }
  check_counters(env);
  nodes.print("fast_sweep");
  std::printf("fast_sweep: candidates by LLRs:");
  for (const auto& [style, count] : styles) std::printf(" %s %d", kStyleNames[style], count);
  std::printf("\n");
  require_fast(env, kind_config_points());
  require_fast(env, kSweepPoints);
}

// ============================================================================
// Directed cases of the fast-node review
// ============================================================================

TB_TEST(fast_cases) {
  bring_up(env);
  env.set_backpressure(10);
  env.sb.keep_going = true;
  Rng stimulus      = frame_rng(g_seed, 0);

  // The larger variant draws every group four times
  struct Group {
    const char*         name;
    std::vector<DecJob> jobs;
  };
  std::vector<Group> groups(5);
  groups[0].name = "walked node then rate-1 or SPC sibling (F1)";
  groups[1].name = "back-to-back rate-1 and SPC nodes at N 1024 (F2)";
  groups[2].name = "saturated REP and rate-0 sums (F3)";
  groups[3].name = "nodes narrower than W and than the chunk (F4)";
  groups[4].name = "M = 1 against the bit-decision SCL, every kind off (F6)";
  int differ = 0, frames = 0;
  for (int round = 0; round < (options.large ? 4 : 1); ++round) {
    add_after_decision(groups[0].jobs, stimulus);
    add_back_to_back(groups[1].jobs, stimulus);
    add_saturated(groups[2].jobs, stimulus);
    add_narrow(groups[3].jobs, stimulus);
    differ += add_bit_decision(groups[4].jobs, stimulus);
    frames += 24;
  }

  NodeCount nodes;
  for (auto& group : groups) {
    for (const auto& job : group.jobs) check_nodes(job);
    size_t before = env.sb.mismatches.size();
    RunStats stats = run_decode(env, group.jobs, 2);
    for (const auto& job : group.jobs) nodes.add(job);
    std::printf("fast_cases: %s, %zu jobs, %" PRIu64 " candidates, %zu checks differ\n", group.name,
                group.jobs.size(), stats.candidates, env.sb.mismatches.size() - before);
  }
  std::printf("fast_cases: %d of %d M = 1 frames decode otherwise than the bit-decision SCL with every kind on\n",
              differ, frames);
  check_counters(env);
  nodes.print("fast_cases");
  require_fast(env, {"fast rate-1 or SPC node after a decided symbol L2",
                     "fast rate-1 or SPC node after a decided symbol L4",
                     "fast back-to-back rate-1 and SPC nodes at N 1024 L1",
                     "fast back-to-back rate-1 and SPC nodes at N 1024 L2", "fast rate-0 sum saturated",
                     "fast REP sum saturated", "fast REP decision cost at its limit", "fast REP decision tie",
                     "fast node narrower than W L1", "fast node narrower than W L2", "fast node narrower than W L4",
                     "fast node narrower than W L8", "fast SPC parity fix"});
}

// ============================================================================
// Jobs around fast nodes and the use cases with every kind
// ============================================================================

TB_TEST(fast_jobs) {
  Rng stimulus      = frame_rng(g_seed, 0);
  env.sb.keep_going = true;
  default_kinds(env, stimulus);
  neighbours(env, stimulus);
  node_stops(env, stimulus, options.large ? 32 : 8);
  abort_in_splits(env, stimulus, options.large ? 16 : 4);
  abort_in_nodes(env, stimulus, options.large);
  require_fast(env, {"fast kinds from DEF_FAST", "fast early termination right after a node"});

  // Use cases 1 and 2, each list and frame decoded with every kind off and
  // then on
  Options use_case;
  use_case.frames = options.large ? 4 : 1;
  registry().at("blind_rate_fast")(env, use_case);
  use_case.frames = options.large ? 40 : 2;
  registry().at("long_codeword_fast")(env, use_case);
}


// ============================================================================
// Reset while fast nodes are decoded
// ============================================================================

// Each round runs a job of tiled codes and a job behind it without a reset,
// then again from reset with the reset asserted at a drawn cycle. Three
// rounds in four draw it inside the decode window of the second or third
// candidate, whose every symbol lies in a fast node, among the cycles in
// which u_fast_cover showed a node's splits, a multi-chunk capture or an
// open short-path node in the run without the reset, in turn. The reset
// run must show the same phase in its last cycle. The fourth round resets
// anywhere up to the last record. The runs repeat cycle for cycle, which
// the records and node starts ahead of the reset confirm. After the reset
// every register reads its reset value, stale beats without a marker are
// discarded, and the interrupted job, a job of other tiled codes and one
// without fast nodes decode exactly.
TB_TEST(fast_reset) {
  Rng       stimulus  = frame_rng(g_seed, 0);
  const int lists[]   = {3, 2, 1, 0, 3, 2};
  const int symbols[] = {0, 1, 2, 0, 1, 0};
  int       rounds    = options.large ? 24 : 6;
  int       inside    = 0;
  NodeCount nodes;
  NodeProbe probe(env);

  for (int round = 0; round < rounds; ++round) {
    int l_log2 = lists[round % 6];
    int m_log2 = symbols[round % 6];

    // Run without a reset
    bring_up(env);
    steady_timing(env);
    cfy::CodeParams small  = node_code(stimulus, 7, 1, 1, 6);
    DecJob          first  = tiled_job(stimulus, l_log2, m_log2);
    DecJob          behind = fast_job({make_candidate(small, 2.0, stimulus)}, 1, 1, 2, cfy::kFastAll);
    env.fw.submit(first);
    uint64_t doorbell = g_cycle;
    probe.restart();
    env.fw.send_packets(first);
    env.fw.submit(behind);
    env.fw.send_packets(behind);
    finish_decode(env, first);
    finish_decode(env, behind);
    nodes.add(first);
    std::vector<NodeRecord> reference = probe.nodes;
    std::vector<uint64_t>   records   = record_offsets(env, first, doorbell);
    std::vector<Window>     windows   = decode_windows(first, records);

    // Reset right after a cycle of the windows in which the run without it
    // was in the round's phase, or in any node when no cycle has that
    // phase. The fourth round, and a round whose decodes leave no window,
    // resets anywhere up to the last record.
    const Phase targets[] = {kSplits, kCapture, kShortOpen};
    int         target    = round % 4 == 3 ? -1 : targets[round % 4];
    uint64_t    at        = 0;
    auto        phase_cycles = [&](Phase phase) {
      std::vector<uint64_t> cycles;
      for (const auto& window : windows) {
        for (uint64_t c = window.begin; c + 2 <= window.end; ++c) {
          for (const auto& node : reference) {
            if (node_in(node, phase, c)) {
              cycles.push_back(c);
              break;
            }
          }
        }
      }
      return cycles;
    };
    std::vector<uint64_t> cycles;
    if (target >= 0) cycles = phase_cycles(static_cast<Phase>(target));
    if (target >= 0 && cycles.empty()) {
      target = kNodeOpen;
      cycles = phase_cycles(kNodeOpen);
    }
    if (!cycles.empty()) {
      at = stimulus.pick(cycles) + 1;
    } else {
      target = -1;
      at     = 1 + stimulus.below(records.back());
    }

    // The same jobs from reset, reset again at that cycle
    bring_up(env);
    steady_timing(env);
    DecJob again       = rerun(first);
    DecJob again_after = rerun(behind);
    env.fw.submit(again);
    doorbell = g_cycle;
    probe.restart(&reference);
    env.fw.send_packets(again);
    env.fw.submit(again_after);
    env.fw.send_packets(again_after);
    env.wait_until([&] { return g_cycle >= doorbell + at; }, 1000000, "reset cycle");

    // Phase of the design in the last cycle before the reset
    TB_CHECK(probe.repeats(), "fast_reset: round %d, the nodes ahead of the reset did not start at the cycles of "
             "the run without it", round);
    std::string landed;
    for (int p = 0; p < kPhases; ++p) {
      if (!probe.in(static_cast<Phase>(p))) continue;
      landed += landed.empty() ? "in " : ", ";
      landed += kPhaseNames[p];
    }
    TB_CHECK(target < 0 || probe.in(static_cast<Phase>(target)), "fast_reset: round %d, reset %" PRIu64 " cycles "
             "after the doorbell, placed in %s by the run without it, came %s", round, at, kPhaseNames[target],
             landed.empty() ? "outside every fast node" : landed.c_str());
    int written = 0;
    for (size_t c = 0; c < again.cands.size(); ++c) {
      uint64_t cycle = record_cycle(env, again.cands[c].result_addr, doorbell);
      if (cycle == 0) break;
      TB_CHECK(cycle - doorbell == records[c], "fast_reset: round %d, candidate %zu's record %" PRIu64
               " cycles after the doorbell, %" PRIu64 " in the run without a reset", round, c, cycle - doorbell,
               records[c]);
      ++written;
    }
    const Window* hit = nullptr;
    for (const auto& window : windows) {
      if (at >= window.begin && at < window.end) hit = &window;
    }
    TB_CHECK(!hit || written == hit->cand, "fast_reset: round %d, %d records written at a reset inside candidate "
             "%d's decode window", round, written, hit ? hit->cand : -1);
    inside += hit && probe.in(kNodeOpen) ? 1 : 0;
    std::printf("fast_reset: round %d, L %d M %d, N %d/%d/%d, reset %" PRIu64 " cycles after the doorbell, placed "
                "%s%s, %s, %s by u_fast_cover\n",
                round, 1 << l_log2, 1 << m_log2, 1 << first.cands[0].cp.n_log2, 1 << first.cands[1].cp.n_log2,
                1 << first.cands[2].cp.n_log2, at, target < 0 ? "anywhere" : "in ",
                target < 0 ? "" : kPhaseNames[target],
                hit ? ("inside candidate " + std::to_string(hit->cand) + "'s decode window, " +
                       std::to_string(hit->begin) + " to " + std::to_string(hit->end))
                          .c_str()
                    : "outside the decode windows",
                landed.empty() ? "outside every fast node" : landed.c_str());
    env.reset_assert();
    env.ticks(stimulus.range(1, 5));
    env.reset_release();
    probe.restart();

    // Registers, stale beats and the next jobs
    env.fw.reset_state();
    env.sb.expected = Counters();
    check_reset_values(env, round);
    auto stale = env.llr.make_packet(first.cands[1].llr, false, 0);
    stale.resize(std::min<size_t>(stale.size(), 5));
    env.llr.push(stale);
    env.fw.setup_decode(kDecRingBase, 4);
    env.fw.setup_encode(kEncRingBase, 4);
    std::vector<DecJob> next = {rerun(first), tiled_job(stimulus, lists[(round + 1) % 6], symbols[(round + 1) % 6]),
                                fast_job({make_candidate(small, 1.0, stimulus)}, l_log2, m_log2, 1, 0)};
    run_decode(env, next, 2);
    for (size_t j = 0; j < 2; ++j) nodes.add(next[j]);
    check_counters(env);
  }
  nodes.print("fast_reset");
  std::printf("fast_reset: %d of %d resets inside a decode window and inside a fast node by u_fast_cover\n", inside,
              rounds);
  TB_CHECK(2 * inside >= rounds, "fast_reset: %d of %d resets inside a decode window and inside a fast node, at "
           "least half are needed", inside, rounds);
}

}  // namespace tb
