// ============================================================================
// scoreboard.cpp : result, status and encoder checks against the model
// ============================================================================

#include "scoreboard.h"

#include <cfy_regs.h>

#include <algorithm>
#include <set>

namespace tb {

// ============================================================================
// Spec checks
// ============================================================================

std::string Scoreboard::entry_error(const CandSpec& cand, const JobParams& params) {
  int log2n = cand.cp.n_log2 & 0xF;
  int k     = cand.cp.k & 0x7FF;
  int e     = cand.cp.e & 0x3FFF;
  int mode  = static_cast<int>(cand.cp.mode) & 3;
  if (log2n < 5 || log2n > 10) return "log2 N";
  int n = 1 << log2n;
  if (k < params.crc_len + 1 || k > n) return "K";
  if (e == 0 || e > 8192) return "E";
  if (mode == 3) return "mode";
  if (mode == 0 && e < n) return "E below N in repetition";
  if (mode != 0 && e > n) return "E above N in puncture or shorten";
  for (uint64_t address : {cand.frozen_addr, cand.map_addr, cand.comb_addr, cand.result_addr}) {
    if ((address >> 40) != 0 || (address & 0xF) != 0) return "address";
  }
  int free_bits = 0;
  for (int i = 0; i < n && i < static_cast<int>(cand.cp.frozen.size()); ++i) {
    free_bits += cand.cp.frozen[i] ? 0 : 1;
  }
  if (free_bits != k) return "frozen count";
  std::set<int> seen;
  for (uint8_t entry : cand.cp.map) seen.insert(entry & 0x1F);
  if (seen.size() != 32) return "map";
  return "";
}

bool Scoreboard::descriptor_ok(const DecJob& job) {
  int count = job.count_override >= 0 ? job.count_override : static_cast<int>(job.cands.size());
  const JobParams& p = job.effective;
  if (count < 1 || count > 64) return false;
  if (p.m_log2 == 3) return false;
  if (p.q < 1 || p.q > (1 << (1 << p.m_log2))) return false;
  if (p.crc_len > 32) return false;
  return (job.list_addr & 0xF) == 0;
}

cfy::CodeParams Scoreboard::code_params(const CandSpec& cand, const JobParams& params) {
  cfy::CodeParams cp = cand.cp;
  cp.crc_len         = params.crc_len;
  cp.crc_poly        = params.crc_poly;
  cp.crc_init        = params.crc_init;
  return cp;
}

cfy::ListParams Scoreboard::list_params(const JobParams& params) {
  cfy::ListParams lp;
  lp.l            = 1 << params.l_log2;
  lp.m            = 1 << params.m_log2;
  lp.q            = params.q;
  lp.et_threshold = params.et;
  lp.fast         = params.fast;
  lp.lanes        = kLanes;
  return lp;
}

// ============================================================================
// Expected outcome of one candidate
// ============================================================================

CandExpect Scoreboard::expect(const DecJob& job, const CandSpec& cand) {
  CandExpect x;
  if (cand.expect_status >= 0) {
    x.status = cand.expect_status;
    return x;
  }
  if (!entry_error(cand, job.effective).empty()) {
    x.status = kCandMalformed;
    return x;
  }

  cfy::CodeParams cp    = code_params(cand, job.effective);
  cfy::ListParams lp    = list_params(job.effective);
  std::string     reason = cfy::check_code_params(cp, lp);
  TB_CHECK(reason.empty(), "model rejects a candidate the spec accepts: %s", reason.c_str());

  int              n = 1 << cp.n_log2;
  std::vector<int> comb_in;
  if (cand.comb_read) {
    // A buffer the block has not written holds what firmware put there when
    // the job was queued. Memory is not read here, as a later candidate's
    // write-back can already have reached it.
    auto it = comb_state.find(cand.comb_addr);
    comb_in = it != comb_state.end() ? it->second : cand.comb_at_submit;
    TB_CHECK(static_cast<int>(comb_in.size()) >= n, "no combining buffer contents for 0x%010" PRIx64,
             cand.comb_addr);
  }
  cfy::RxResult  rx  = cfy::rate_recover(cp, cand.llr, cand.comb_read ? &comb_in : nullptr);
  cfy::Trace     trace;
  cfy::DecResult dec = cfy::decode_fixed(cp, lp, rx.llr, &trace);

  x.status       = static_cast<int>(dec.status);
  x.decoded      = true;
  x.crc_pass     = dec.crc_pass;
  x.early_term   = dec.early_term;
  x.position     = dec.position;
  x.pm           = dec.best_pm;
  x.model_pm     = dec.best_pm;
  x.offset       = dec.offset;
  x.last_symbol  = dec.early_term && dec.symbols == n / lp.m;
  x.corners      = corners(cp, lp, trace, dec);

  // An early-terminated record carries position 0 and PM 0 whatever the
  // list holds. Position 0 can trail after an all-frozen symbol, where the
  // model keeps its PM, so the spec value is used.
  if (dec.early_term) {
    x.position = 0;
    x.pm       = 0;
  }
  x.payload      = dec.payload;
  x.acc          = rx.acc;
  x.comb_updated = cand.comb_write;
  if (cand.comb_write) comb_state[cand.comb_addr] = rx.acc;
  return x;
}

// Look-ahead of the first op after a decided symbol, from the tree walk.
// Symbol s + 1 starts with a g whose node sits at level depth - t, t being
// the trailing zeros of s + 1. The look-ahead takes that g when it reads the
// LL memory (level 3 or deeper) and fits one chunk of W = 128/L elements.
// A level-2 g reads the level-1 store, and at level 1 the right child comes
// from the store and the next op is an f, so both issue normally, as does a
// g of several chunks.
namespace {

void lookahead_points(const cfy::CodeParams& cp, const cfy::ListParams& lp, const cfy::Trace& trace,
                      const cfy::DecResult& dec, std::set<std::string>& found) {
  int m_log2 = 0;
  while ((1 << m_log2) < lp.m) ++m_log2;
  const int         depth   = cp.n_log2 - m_log2;
  const int         width   = 128 / lp.l;
  const int         symbols = (1 << cp.n_log2) / lp.m;
  const int         count   = static_cast<int>(trace.symbols.size());
  const std::string config  = " M" + std::to_string(lp.m) + " L" + std::to_string(lp.l);
  for (int s = 0; s < count && s + 1 < symbols; ++s) {
    const cfy::TraceSymbol& ts = trace.symbols[s];
    if (ts.all_frozen) continue;

    int next  = s + 1;
    int zeros = 0;
    while (((next >> zeros) & 1) == 0) ++zeros;
    int  level = depth - zeros;
    int  size  = (1 << cp.n_log2) >> level;
    bool taken = level >= 3 && size <= width;

    // Stopped by early termination while the look-ahead ran
    if (s + 1 == count) {
      if (dec.early_term && taken) found.insert("lookahead early termination");
      continue;
    }
    if (!taken) {
      found.insert("lookahead fallback" + config);
      if (level >= 3) found.insert("lookahead fallback several chunks L" + std::to_string(lp.l));
      continue;
    }
    found.insert("lookahead taken" + config);
    if (level == depth) found.insert("lookahead into the leaf");

    // Survivors by source position
    std::vector<int> heirs(ts.active_in, 0);
    for (int source : ts.source) ++heirs[source];
    for (int p = 0; p < ts.active_in; ++p) {
      if (heirs[p] > 1) found.insert("lookahead fork shared source");
      if (heirs[p] == 0) found.insert("lookahead source dies");
    }
  }
}

// Fast nodes of the model's walk. A node reads its messages in chunks of
// W = lanes/L elements, or min(W, 32) when they come from the level-1 store
// (nodes of N/4 and N/2 positions).
const char* kind_name(cfy::NodeClass cls) {
  switch (cls) {
    case cfy::NodeClass::Rate0: return "rate-0";
    case cfy::NodeClass::Rate1: return "rate-1";
    case cfy::NodeClass::Rep: return "REP";
    case cfy::NodeClass::Spc: return "SPC";
    default: return "mixed";
  }
}

void fast_points(const cfy::CodeParams& cp, const cfy::ListParams& lp, const cfy::Trace& trace,
                 std::set<std::string>& found) {
  const int         n       = 1 << cp.n_log2;
  const int         width   = lp.lanes / lp.l;
  const uint32_t    sum_max = (1u << cfy::Widths().pm) - 1;
  const std::string list    = " L" + std::to_string(lp.l);
  const std::string config  = list + " M" + std::to_string(lp.m);

  std::set<int> decided;
  for (const auto& ts : trace.symbols) {
    if (!ts.all_frozen) decided.insert(ts.symbol);
  }

  for (size_t k = 0; k < trace.nodes.size(); ++k) {
    const cfy::TraceNode& node  = trace.nodes[k];
    const std::string     kind  = kind_name(node.cls);
    const bool            split = node.cls == cfy::NodeClass::Rate1 || node.cls == cfy::NodeClass::Spc;
    const int             chunk = node.size >= n / 4 ? std::min(width, 32) : width;
    found.insert("fast " + kind + config);
    if (node.size < chunk) {
      found.insert("fast " + kind + " narrower than the chunk");
      found.insert("fast node narrower than the chunk" + list);
    } else if (node.size == chunk) {
      found.insert("fast " + kind + " one chunk");
    } else {
      found.insert("fast " + kind + " several chunks");
    }
    if (node.size < width) found.insert("fast node narrower than W" + list);
    if (node.level == 1) found.insert("fast node of N/2 positions");
    if (node.first_subtree) found.insert("fast node as the first subtree");
    if (node.last_subtree) found.insert("fast node as the last subtree");
    if (node.early_term) found.insert("fast early termination right after a node");
    if (node.parity_fix) found.insert("fast SPC parity fix");
    if (node.tie_magnitude) found.insert("fast magnitude tie");

    // Early termination is checked at node end only
    if (node.early_term) {
      for (size_t t = 0; t + 1 < node.steps.size(); ++t) {
        if (node.steps[t].offset > lp.et_threshold) found.insert("fast threshold passed inside a node");
      }
    }

    for (const auto& step : node.steps) {
      if (step.kind == cfy::StepKind::Split && step.growth) found.insert("fast split in list growth");
      if (step.kind == cfy::StepKind::Split && step.tie_second) found.insert("fast split tie");
      if (step.kind == cfy::StepKind::Repetition && step.growth) found.insert("fast REP decision in list growth");
      if (step.kind == cfy::StepKind::Repetition && step.tie_first) found.insert("fast REP decision tie");
      if (step.kind != cfy::StepKind::Repetition) continue;
      for (const auto& cost : step.cost) {
        if (std::max(cost[0], cost[1]) == 511) found.insert("fast REP decision cost at its limit");
      }
    }

    // Sums before saturation, from the node's messages
    if (node.cls == cfy::NodeClass::Rate0 || node.cls == cfy::NodeClass::Rep) {
      for (const auto& alpha : node.alpha) {
        uint64_t zero = 0, one = 0;
        for (int value : alpha) (value < 0 ? zero : one) += static_cast<uint64_t>(std::abs(value));
        bool over = node.cls == cfy::NodeClass::Rate0 ? zero > sum_max : std::max(zero, one) > sum_max;
        if (over) found.insert("fast " + kind + " sum saturated");
      }
    }

    // Messages from the g right after a decided symbol, the left sibling
    // having been walked
    if (split && (node.first / node.size) % 2 == 1 && decided.count(node.symbol - 1)) {
      found.insert("fast rate-1 or SPC node after a decided symbol" + list);
    }

    // Rate-1 or SPC node right behind another, while the first one's bits
    // still drain into the CRC and the survivor memory
    if (split && k > 0) {
      const cfy::TraceNode& before = trace.nodes[k - 1];
      bool before_split = before.cls == cfy::NodeClass::Rate1 || before.cls == cfy::NodeClass::Spc;
      if (before_split && before.first + before.size == node.first && n == 1024) {
        found.insert("fast back-to-back rate-1 and SPC nodes at N 1024" + list);
      }
    }
  }
}

}  // namespace

// Corner cases of the decode, read from the model's trace
std::vector<std::string> Scoreboard::corners(const cfy::CodeParams& cp, const cfy::ListParams& lp,
                                             const cfy::Trace& trace, const cfy::DecResult& dec) {
  const uint32_t pm_max = (1u << cfy::Widths().pm) - 1;
  const int      hyps   = 1 << lp.m;
  const int      depth  = cp.n_log2 - (lp.m == 4 ? 2 : lp.m - 1);
  const int      width  = 128 / lp.l;
  const int      count  = static_cast<int>(trace.symbols.size());
  std::set<std::string> found;
  for (int s = 0; s < count; ++s) {
    const cfy::TraceSymbol& ts = trace.symbols[s];
    int free_bits = 0;
    for (int bit = 0; bit < lp.m; ++bit) free_bits += (ts.frozen >> bit) & 1 ? 0 : 1;
    if (lp.m > 1 && free_bits == 0) found.insert("all-frozen symbol");
    if (lp.m > 1 && free_bits == 1) found.insert("one information bit in a symbol");
    int survivors = static_cast<int>(ts.pm.size());
    if (lp.l > 1 && ts.active_in < lp.l && survivors > ts.active_in) found.insert("list growth before L");
    for (uint32_t pm : ts.pm) {
      if (pm == pm_max) found.insert("PM saturated in the list");
      if (pm == pm_max) found.insert("pm saturation M" + std::to_string(lp.m));
    }
    if (lp.et_threshold != 0 && ts.offset == lp.et_threshold) found.insert("offset equal to the threshold");
    for (int p = 0; p < ts.active_in; ++p) {
      for (int h = 0; h < hyps; ++h) {
        if (ts.cost[p][h] == 127 * lp.m) found.insert("symbol cost at its limit");
        if ((h & ts.frozen) == 0 && ts.pm_in[p] + static_cast<uint32_t>(ts.cost[p][h]) > pm_max) {
          found.insert("pruning sum above 4,095");
        }
      }
    }
    if (ts.all_frozen) {
      if (ts.symbol == 0) found.insert("all-frozen first symbol");
      if (ts.symbol == (1 << cp.n_log2) / lp.m - 1) found.insert("all-frozen last symbol");
      if (lp.l > 1 && ts.active_in > 1 && ts.active_in < lp.l) found.insert("all-frozen symbol in list growth");
      continue;
    }

    // First op of the next symbol, a g on the decided symbol's partial sums.
    // Ops reading level 1 run in chunks of min(W, 32) elements.
    if (ts.symbol + 1 < (1 << cp.n_log2) / lp.m) {
      int next  = ts.symbol + 1;
      int zeros = 0;
      while (((next >> zeros) & 1) == 0) ++zeros;
      int level = depth - zeros;
      int size  = lp.m << zeros;
      int chunk = level == 1 ? std::min(width, 32) : width;
      found.insert(size <= chunk ? "g after a decision, one chunk" : "g after a decision, several chunks");
      if (level == 1 && size <= chunk) found.insert("g after a decision, one chunk at level 1");
    }
    if (std::min(lp.q, hyps) > (1 << free_bits)) found.insert("invalid hypothesis past the first stage");

    // Tie at the cut: the last survivor's sum equals the first dropped one's.
    // Each path offers its q best valid hypotheses.
    std::vector<uint32_t> sums;
    int                   keep = std::min(std::min(lp.q, hyps), lp.l);
    for (int p = 0; p < ts.active_in; ++p) {
      std::vector<int> costs;
      for (int h = 0; h < hyps; ++h) {
        if ((h & ts.frozen) == 0) costs.push_back(ts.cost[p][h]);
      }
      std::sort(costs.begin(), costs.end());
      if (keep < static_cast<int>(costs.size()) && costs[keep - 1] == costs[keep]) {
        found.insert("cost tie at the first-stage cut");
      }
      for (int r = 0; r < keep && r < static_cast<int>(costs.size()); ++r) {
        sums.push_back(ts.pm_in[p] + static_cast<uint32_t>(costs[r]));
      }
    }
    std::sort(sums.begin(), sums.end());
    if (static_cast<int>(sums.size()) > lp.l && sums[lp.l - 1] == sums[lp.l]) found.insert("PM tie at the cut");
  }

  bool node_stop = !trace.nodes.empty() && trace.nodes.back().early_term;
  if (dec.early_term && count > 0 && !node_stop && trace.symbols[count - 1].all_frozen) {
    found.insert("early termination after an all-frozen symbol");
  }

  // Tie at selection: another path of the selected one's class (CRC pass or
  // not) with the same PM. Each final path is traced back to its u bits.
  // The traceback and the look-ahead below follow walked symbols only
  if (!dec.early_term && count > 0 && trace.nodes.empty()) {
    const cfy::TraceSymbol& last = trace.symbols[count - 1];
    int                     paths = static_cast<int>(last.pm.size());
    int                     tied  = 0;
    for (int p = 0; p < paths; ++p) {
      std::vector<uint8_t> u(static_cast<size_t>(count) * lp.m, 0);
      int                  position = p;
      for (int s = count - 1; s >= 0; --s) {
        int h = trace.symbols[s].hyp[position];
        for (int j = 0; j < lp.m; ++j) u[s * lp.m + j] = static_cast<uint8_t>((h >> j) & 1);
        position = trace.symbols[s].source[position];
      }
      std::vector<uint8_t> info;
      for (size_t i = 0; i < u.size(); ++i) {
        if (!cp.frozen[i]) info.push_back(u[i]);
      }
      for (int j = 0; j < cp.crc_len; ++j) {
        int t = cp.crc_len - 1 - j;
        if (t < 16) info[cp.k - cp.crc_len + j] ^= static_cast<uint8_t>((cp.id >> t) & 1);
      }
      bool pass = cp.crc_len == 0 || cfy::crc_register(cp.crc_len, cp.crc_poly, cp.crc_init, info) == 0;
      if (pass == dec.crc_pass && last.pm[p] == dec.best_pm) ++tied;
    }
    if (tied > 1) found.insert("PM tie at selection");
  }
  if (trace.nodes.empty()) {
    lookahead_points(cp, lp, trace, dec, found);
  } else {
    fast_points(cp, lp, trace, found);
  }
  return std::vector<std::string>(found.begin(), found.end());
}

bool Scoreboard::next_write_back(uint64_t address, int entries, std::vector<int>& values) {
  uint64_t             bytes = 2ULL * entries;
  std::vector<uint8_t> image(bytes, 0);
  std::vector<uint8_t> seen(bytes, 0);
  uint64_t             covered = 0;
  size_t&              cursor  = comb_cursor_[address];
  for (size_t i = cursor; i < mem_.write_log.size() && covered < bytes; ++i) {
    const AxiWriteEvent& event = mem_.write_log[i];
    if (event.id != AxiMem::kIdComb || event.resp != 0) continue;
    if (event.address >= address + bytes || event.address + 16ULL * event.beats <= address) continue;
    TB_CHECK(event.address >= address && event.address + 16ULL * event.beats <= address + bytes,
             "combining write-back burst at 0x%010" PRIx64 " of %d beats runs outside the %d-entry "
             "buffer at 0x%010" PRIx64,
             event.address, event.beats, entries, address);
    for (uint64_t at = 0; at < 16ULL * event.beats; ++at) {
      uint64_t target = event.address + at;
      TB_CHECK(event.strobe[at / 16] == 0xFFFF, "combining write-back beat at 0x%010" PRIx64 " has WSTRB 0x%04x",
               event.address + 16 * (at / 16), event.strobe[at / 16]);
      uint64_t offset = target - address;
      TB_CHECK(!seen[offset], "combining write-back to 0x%010" PRIx64 " writes byte %" PRIu64 " twice",
               address, offset);
      seen[offset]  = 1;
      image[offset] = event.data[at];
      ++covered;
    }
    cursor = i + 1;
  }
  values.assign(entries, 0);
  for (int i = 0; i < entries; ++i) {
    values[i] = static_cast<int16_t>(image[2 * i] | (image[2 * i + 1] << 8));
  }
  return covered == bytes;
}

const AxiWriteEvent* Scoreboard::write_before(uint64_t address, int entries, uint64_t since,
                                              uint64_t cycle) const {
  uint64_t bytes  = 2ULL * entries;
  auto     cursor = comb_cursor_.find(address);
  for (size_t i = cursor == comb_cursor_.end() ? 0 : cursor->second; i < mem_.write_log.size(); ++i) {
    const AxiWriteEvent& event = mem_.write_log[i];
    if (event.id != AxiMem::kIdComb || event.cycle_accept < since || event.cycle_accept >= cycle) continue;
    if (event.address >= address + bytes || event.address + 16ULL * event.beats <= address) continue;
    return &event;
  }
  return nullptr;
}

uint64_t Scoreboard::record_cycle(const DecJob& job, const CandSpec& cand) const {
  for (const auto& event : mem_.write_log) {
    if (event.id == AxiMem::kIdResult && event.address == cand.result_addr && event.cycle_accept >= job.submit_cycle) {
      return event.cycle_accept;
    }
  }
  return 0;
}

void Scoreboard::count(int status) {
  switch (status) {
    case kCandCrcPass:
      ++expected.decoded;
      ++expected.crc_pass;
      break;
    case kCandCrcFail:
      ++expected.decoded;
      ++expected.crc_fail;
      break;
    case kCandEarlyTerm:
      ++expected.decoded;
      ++expected.early_term;
      break;
    case kCandAborted:
      ++expected.aborted;
      break;
    default:
      ++expected.errors;
      break;
  }
}

std::vector<uint8_t> Scoreboard::read_payload(uint64_t result_addr, int bits) const {
  std::vector<uint8_t> bytes((bits + 7) / 8);
  mem_.read_bytes(result_addr + CFY_RESULT_PAYLOAD_OFS, bytes.data(), bytes.size());
  std::vector<uint8_t> payload(bits);
  for (int i = 0; i < bits; ++i) payload[i] = (bytes[i / 8] >> (i % 8)) & 1;
  return payload;
}

// ============================================================================
// Failure details
// ============================================================================

// LLRs that reach a codeword position and the buffer entry when queued
std::string Scoreboard::comb_detail(const DecJob& job, const CandSpec& cand, int position) const {
  cfy::CodeParams cp    = code_params(cand, job.effective);
  std::string     text  = "reached by";
  int             count = std::min<int>(cp.e, static_cast<int>(cand.llr.size()));
  int             hits  = 0;
  for (int e = 0; e < count; ++e) {
    if (cfy::cb_position(cp, cfy::cb_index(cp, e)) != position) continue;
    int value = std::max(-31, std::min(31, cand.llr[e]));
    if (hits++ < 4) text += " e " + std::to_string(e) + " (LLR " + std::to_string(value) + ")";
  }
  if (hits == 0) text = "reached by no LLR";
  if (hits > 4) text += " and " + std::to_string(hits - 4) + " more";
  if (position < static_cast<int>(cand.comb_at_submit.size())) {
    text += ", entry " + std::to_string(cand.comb_at_submit[position]) + " when queued";
  }
  text += cand.comb_read ? ", read flag set" : ", read flag clear";
  return text;
}

// Symbol at which the model stops, and where the block's offset falls
std::string Scoreboard::offset_detail(const DecJob& job, const CandSpec& cand, uint32_t got) const {
  if (cand.comb_read) return "";
  cfy::CodeParams cp = code_params(cand, job.effective);
  cfy::ListParams lp = list_params(job.effective);
  lp.et_threshold    = 0;
  cfy::Trace trace;
  auto       rx = cfy::rate_recover(cp, cand.llr, nullptr);
  cfy::decode_fixed(cp, lp, rx.llr, &trace);
  // Offset after each walked symbol and each fast node, by the last symbol
  // it decides
  std::map<int, uint32_t> after;
  for (const auto& ts : trace.symbols) after[ts.symbol] = ts.offset;
  for (const auto& node : trace.nodes) after[node.symbol + node.symbols - 1] = node.offset;
  int stop = -1, reach = -1;
  for (const auto& [symbol, offset] : after) {
    if (stop < 0 && job.effective.et != 0 && offset > job.effective.et) stop = symbol;
    if (reach < 0 && offset == got) reach = symbol;
  }
  int symbols = (1 << cp.n_log2) / lp.m;
  char text[200];
  std::snprintf(text, sizeof text,
                "; threshold %u, model stops after symbol %d of %d, the block's offset is first "
                "reached after symbol %d, final offset without early termination %u",
                job.effective.et, stop, symbols, reach, after.empty() ? 0u : after.rbegin()->second);
  return text;
}

void Scoreboard::require_cover(const std::vector<std::string>& points) const {
  for (const auto& point : points) {
    auto it = cover.find(point);
    TB_CHECK(it != cover.end() && it->second > 0, "cover point [%s] not reached", point.c_str());
  }
}

// ============================================================================
// Decode job
// ============================================================================

void Scoreboard::check_decode(const DecJob& job, uint64_t slot_addr) {
  int total = static_cast<int>(job.cands.size());
  int job_status = job.expect_job_status;
  if (job_status == kJobOk && !descriptor_ok(job)) job_status = kJobDescFormat;
  bool job_error =
      job_status == kJobDescFormat || job_status == kJobDescBus || job_status == kJobListBus;
  int processed = total;
  if (job_status == kJobDescFormat || job_status == kJobDescBus) processed = 0;
  if (job_status == kJobListBus) processed = std::min(total, std::max(0, job.entries_read));

  // Status word
  if (!job.status_lost) {
    uint32_t w0 = mem_.read32(slot_addr + CFY_JOB_STATUS_OFS);
    uint32_t w1 = mem_.read32(slot_addr + CFY_JOB_STATUS_OFS + 4);
    TB_CHECK(get(w0, CFY_JSW_DONE_MASK, CFY_JSW_DONE_LSB) == 1, "job %u slot %d: status word done bit 0 (word 0x%08x)",
             job.number, job.slot, w0);
    TB_CHECK(static_cast<int>(get(w0, CFY_JSW_STATUS_MASK, CFY_JSW_STATUS_LSB)) == job_status,
             "job %u slot %d: job status %u, expected %d", job.number, job.slot, get(w0, CFY_JSW_STATUS_MASK, CFY_JSW_STATUS_LSB),
             job_status);
    TB_CHECK(get(w0, CFY_JSW_TAG_MASK, CFY_JSW_TAG_LSB) == job.tag, "job %u slot %d: status word tag %u, expected %u",
             job.number, job.slot, get(w0, CFY_JSW_TAG_MASK, CFY_JSW_TAG_LSB), job.tag);
    if (job_status == kJobResultBus) {
      TB_CHECK(static_cast<int>(get(w0, CFY_JSW_FIRST_FAIL_MASK, CFY_JSW_FIRST_FAIL_LSB)) == job.expect_first_fail,
               "job %u: first failing candidate %u, expected %d", job.number, get(w0, CFY_JSW_FIRST_FAIL_MASK, CFY_JSW_FIRST_FAIL_LSB),
               job.expect_first_fail);
    }
    // An aborted job writes a record for every candidate and counts them all
    int completed = job.expect_completed;
    if (completed == -2) completed = job_error ? processed : total;
    if (completed >= 0) {
      TB_CHECK(static_cast<int>(get(w1, CFY_JSW_COMPLETED_MASK, CFY_JSW_COMPLETED_LSB)) == completed,
               "job %u: candidates completed %u, expected %d", job.number, get(w1, CFY_JSW_COMPLETED_MASK, CFY_JSW_COMPLETED_LSB),
               completed);
    }
  }
  ++jobs_checked;
  ++cover["job status " + std::to_string(job_status)];
  if (job.use_def_fast && job.effective.fast != 0) ++cover["fast kinds from DEF_FAST"];

  if (job_error) {
    ++expected.errors;
    for (int index = processed; index < total; ++index) {
      uint32_t word = mem_.read32(job.cands[index].result_addr);
      TB_CHECK(word == 0xCDCDCDCD, "job %u with job status %d wrote candidate %d's record",
               job.number, job_status, index);
    }
  }

  bool aborted_from = false;
  for (int index = 0; index < processed; ++index) {
    const CandSpec& cand = job.cands[index];

    // Buffer state ahead of this candidate, kept in case its write-back
    // never started
    auto             held       = comb_state.find(cand.comb_addr);
    bool             had_buffer = held != comb_state.end();
    std::vector<int> buffer     = had_buffer ? held->second : std::vector<int>();

    // A failed write-back keeps BUS_ERROR behind the first aborted candidate
    CandExpect x      = expect(job, cand);
    uint32_t   r0     = mem_.read32(cand.result_addr);
    bool       failed = cand.expect_status == kCandBusError &&
                  get(r0, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandBusError;
    if (job.abort_race && !failed &&
        (aborted_from || get(r0, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandAborted)) {
      TB_CHECK(get(r0, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandAborted,
               "job %u cand %d: status %u after an aborted candidate", job.number, index,
               get(r0, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
      aborted_from = true;

      // An abort does not stop a write-back that has started, and the
      // record's flag tells whether it had
      CandExpect full = x;
      bool       flag = get(r0, CFY_REC_COMB_UPDATED_MASK, CFY_REC_COMB_UPDATED_LSB) == 1;
      x               = CandExpect();
      x.status        = kCandAborted;
      if (full.comb_updated && flag) {
        x.comb_updated = true;
        x.acc          = full.acc;
      } else if (full.comb_updated && had_buffer) {
        comb_state[cand.comb_addr] = buffer;
      } else if (full.comb_updated) {
        comb_state.erase(cand.comb_addr);
      }
    }
    count(x.status);
    if (cand.result_lost) continue;

    // Record, payload and bursts against the model
    auto compare = [&] {
      uint32_t r1 = mem_.read32(cand.result_addr + 4);
      uint32_t r2 = mem_.read32(cand.result_addr + 8);
      TB_CHECK(r0 != 0xCDCDCDCD, "job %u cand %d: no result record at 0x%010" PRIx64, job.number,
               index, cand.result_addr);
      int status = static_cast<int>(get(r0, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
      TB_CHECK(status == x.status, "job %u cand %d (N %d K %d E %d L %d M %d q %d c %d): status %d, expected %d",
               job.number, index, 1 << cand.cp.n_log2, cand.cp.k, cand.cp.e, 1 << job.effective.l_log2,
               1 << job.effective.m_log2, job.effective.q, job.effective.crc_len, status, x.status);
      TB_CHECK(static_cast<int>(get(r0, CFY_REC_INDEX_MASK, CFY_REC_INDEX_LSB)) == index,
               "job %u cand %d: record index %u", job.number, index, get(r0, CFY_REC_INDEX_MASK, CFY_REC_INDEX_LSB));
      TB_CHECK(get(r1, CFY_REC_TAG_MASK, CFY_REC_TAG_LSB) == job.tag, "job %u cand %d: record tag %u, expected %u", job.number,
               index, get(r1, CFY_REC_TAG_MASK, CFY_REC_TAG_LSB), job.tag);
      TB_CHECK(get(r0, CFY_REC_CRC_PASS_MASK, CFY_REC_CRC_PASS_LSB) == (x.crc_pass ? 1u : 0u), "job %u cand %d: CRC flag %u, expected %d",
               job.number, index, get(r0, CFY_REC_CRC_PASS_MASK, CFY_REC_CRC_PASS_LSB), x.crc_pass);
      TB_CHECK(get(r0, CFY_REC_EARLY_TERM_MASK, CFY_REC_EARLY_TERM_LSB) == (x.early_term ? 1u : 0u),
               "job %u cand %d: early-term flag %u, expected %d", job.number, index, get(r0, CFY_REC_EARLY_TERM_MASK, CFY_REC_EARLY_TERM_LSB),
               x.early_term);
      TB_CHECK(get(r0, CFY_REC_COMB_UPDATED_MASK, CFY_REC_COMB_UPDATED_LSB) == (x.comb_updated ? 1u : 0u),
               "job %u cand %d: combining flag %u, expected %d", job.number, index, get(r0, CFY_REC_COMB_UPDATED_MASK, CFY_REC_COMB_UPDATED_LSB),
               x.comb_updated);

      // An aborted candidate with the flag clear must have left its buffer
      // alone. A failed write-back of an earlier job is left out.
      if (x.status == kCandAborted && cand.comb_write && !x.comb_updated) {
        uint64_t record = record_cycle(job, cand);
        TB_CHECK(record != 0, "job %u cand %d: no record write seen on the result ID", job.number, index);
        const AxiWriteEvent* write = write_before(cand.comb_addr, 1 << cand.cp.n_log2, job.submit_cycle, record);
        TB_CHECK(write == nullptr,
                 "job %u cand %d: aborted with the combining flag clear, but its buffer at 0x%010" PRIx64
                 " was written at 0x%010" PRIx64 " in cycle %" PRIu64 " (response %u in cycle %" PRIu64
                 "), ahead of its record in cycle %" PRIu64,
                 job.number, index, cand.comb_addr, write->address, write->cycle_accept, write->resp,
                 write->cycle_response, record);
      }

      // Write-back first, as rate recovery comes before the decode
      if (x.comb_updated) {
        int              n     = 1 << cand.cp.n_log2;
        int              first = -1, wrong = 0, first_value = 0;
        std::vector<int> written;
        TB_CHECK(next_write_back(cand.comb_addr, n, written),
                 "job %u cand %d: combining write-back to 0x%010" PRIx64 " incomplete or missing",
                 job.number, index, cand.comb_addr);
        for (int i = 0; i < n; ++i) {
          int value = written[i];
          if (value == x.acc[i]) continue;
          note("job %u cand %d: combining entry %d is %d, expected %d (%s)", job.number, index, i,
               value, x.acc[i], comb_detail(job, cand, i).c_str());
          if (first < 0) {
            first       = i;
            first_value = value;
          }
          ++wrong;
        }
        TB_CHECK(first < 0,
                 "job %u cand %d (N %d E %d mode %d shift %d): combining entry %d is %d, expected %d "
                 "(%s), %d of %d entries differ",
                 job.number, index, n, cand.cp.e, static_cast<int>(cand.cp.mode), cand.cp.llr_shift,
                 first, first_value, first < 0 ? 0 : x.acc[first],
                 first < 0 ? "" : comb_detail(job, cand, first).c_str(), wrong, n);
      }
      bool has_payload = x.status == kCandCrcPass || x.status == kCandCrcFail;
      int  bits        = has_payload ? static_cast<int>(x.payload.size()) : 0;
      TB_CHECK(static_cast<int>(get(r0, CFY_REC_PAYLOAD_BITS_MASK, CFY_REC_PAYLOAD_BITS_LSB)) == bits,
               "job %u cand %d: payload length %u, expected %d", job.number, index, get(r0, CFY_REC_PAYLOAD_BITS_MASK, CFY_REC_PAYLOAD_BITS_LSB),
               bits);
      // Position, PM and offset of every decoded record, early-terminated ones
      // included
      if (x.decoded) {
        uint32_t position = get(r0, CFY_REC_POSITION_MASK, CFY_REC_POSITION_LSB);
        uint32_t pm       = get(r1, CFY_REC_PM_MASK, CFY_REC_PM_LSB);
        uint32_t offset   = get(r2, CFY_REC_OFFSET_MASK, CFY_REC_OFFSET_LSB);
        const JobParams& p    = job.effective;
        char             where[96];
        std::snprintf(where, sizeof where, "job %u cand %d (N %d L %d M %d q %d, status %d)", job.number,
                      index, 1 << cand.cp.n_log2, 1 << p.l_log2, 1 << p.m_log2, p.q, x.status);
        TB_CHECK(static_cast<int>(position) == x.position, "%s: list position %u, expected %d", where,
                 position, x.position);
        TB_CHECK(pm == x.pm, "%s: path metric %u, expected %u (model %u)", where, pm, x.pm, x.model_pm);
        TB_CHECK(offset == x.offset, "%s: offset %u, expected %u%s", where, offset, x.offset,
                 x.early_term ? offset_detail(job, cand, offset).c_str() : "");
      }
      if (has_payload) {
        std::vector<uint8_t> got = read_payload(cand.result_addr, bits);
        for (int i = 0; i < bits; ++i) {
          TB_CHECK(got[i] == x.payload[i], "job %u cand %d: payload bit %d is %d, expected %d",
                   job.number, index, i, got[i], x.payload[i]);
        }
        int     beats = (bits + 127) / 128;
        uint8_t tail[16];
        for (int i = bits; i < 128 * beats; ++i) {
          uint8_t byte;
          mem_.read_bytes(cand.result_addr + CFY_RESULT_PAYLOAD_OFS + i / 8, &byte, 1);
          TB_CHECK(((byte >> (i % 8)) & 1) == 0, "job %u cand %d: payload pad bit %d set", job.number,
                   index, i);
        }
        mem_.read_bytes(cand.result_addr + CFY_RESULT_PAYLOAD_OFS + 16ULL * beats, tail, 16);
        for (uint8_t byte : tail) {
          TB_CHECK(byte == 0xCD, "job %u cand %d: write past the payload's last beat", job.number,
                   index);
        }
      } else {
        uint8_t after[16];
        mem_.read_bytes(cand.result_addr + CFY_RESULT_PAYLOAD_OFS, after, 16);
        for (uint8_t byte : after) {
          TB_CHECK(byte == 0xCD, "job %u cand %d: payload written for status %d", job.number, index,
                   x.status);
        }
      }

      // Bursts of the record and payload, beat by beat
      if (job_status != kJobResultBus) {
        int                  beats = 1 + (bits + 127) / 128;
        std::vector<uint8_t> image(16 * beats, 0), mask(16 * beats, 0);
        uint32_t words[3] = {
            put(x.status, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) |
                put(x.crc_pass, CFY_REC_CRC_PASS_MASK, CFY_REC_CRC_PASS_LSB) |
                put(x.early_term, CFY_REC_EARLY_TERM_MASK, CFY_REC_EARLY_TERM_LSB) |
                put(x.comb_updated, CFY_REC_COMB_UPDATED_MASK, CFY_REC_COMB_UPDATED_LSB) |
                put(bits, CFY_REC_PAYLOAD_BITS_MASK, CFY_REC_PAYLOAD_BITS_LSB) |
                put(index, CFY_REC_INDEX_MASK, CFY_REC_INDEX_LSB) |
                (x.decoded ? put(x.position, CFY_REC_POSITION_MASK, CFY_REC_POSITION_LSB) : 0),
            put(job.tag, CFY_REC_TAG_MASK, CFY_REC_TAG_LSB) |
                (x.decoded ? put(x.pm, CFY_REC_PM_MASK, CFY_REC_PM_LSB) : 0),
            x.decoded ? put(x.offset, CFY_REC_OFFSET_MASK, CFY_REC_OFFSET_LSB) : 0};
        uint32_t masks[3] = {CFY_REC_STATUS_MASK | CFY_REC_CRC_PASS_MASK | CFY_REC_EARLY_TERM_MASK |
                                 CFY_REC_COMB_UPDATED_MASK | CFY_REC_PAYLOAD_BITS_MASK |
                                 CFY_REC_INDEX_MASK | (x.decoded ? CFY_REC_POSITION_MASK : 0u),
                             CFY_REC_TAG_MASK | (x.decoded ? CFY_REC_PM_MASK : 0u),
                             x.decoded ? CFY_REC_OFFSET_MASK : 0u};
        for (int word = 0; word < 3; ++word) {
          for (int byte = 0; byte < 4; ++byte) {
            image[4 * word + byte] = static_cast<uint8_t>(words[word] >> (8 * byte));
            mask[4 * word + byte]  = static_cast<uint8_t>(masks[word] >> (8 * byte));
          }
        }
        for (int i = 16; i < 16 * beats; ++i) mask[i] = 0xFF;
        for (int i = 0; i < bits; ++i) image[16 + i / 8] |= static_cast<uint8_t>(x.payload[i] << (i % 8));
        std::string fault = mem_.check_region(AxiMem::kIdResult, cand.result_addr, image, mask, job.submit_cycle);
        TB_CHECK(fault.empty(), "job %u cand %d: result write %s", job.number, index, fault.c_str());
      }
    };
    if (keep_going) {
      try {
        g_defer = true;
        compare();
        g_defer = false;
      } catch (const Mismatch& mismatch) {
        g_defer = false;
        mismatches.push_back(mismatch.text);
      }
    } else {
      compare();
    }

    const JobParams& p = job.effective;
    ++cover["status " + std::to_string(x.status)];
    ++cover["mode " + std::to_string(static_cast<int>(cand.cp.mode) & 3)];
    ++cover["N " + std::to_string(1 << (cand.cp.n_log2 & 0xF))];
    if (x.decoded) {
      ++cover["L" + std::to_string(1 << p.l_log2) + " M" + std::to_string(1 << p.m_log2) + " q" +
              std::to_string(p.q)];
      ++cover["crc " + std::to_string(p.crc_len)];
      if (x.pm == 4095) ++cover["selected PM saturated"];
      if (cand.comb_read) ++cover["combining read"];
      if (x.comb_updated) ++cover["combining write-back"];
      if (x.last_symbol) ++cover["early termination, last symbol"];
      for (const auto& corner : x.corners) ++cover[corner];
    }
    if (x.status == kCandAborted && cand.comb_write) {
      ++cover[x.comb_updated ? "aborted after its write-back started" : "aborted before its write-back"];
    }
    if (x.status == kCandCrcPass) ++crc_pass_seen;
    if (x.status == kCandEarlyTerm) ++early_term_seen;
    ++candidates_checked;
  }
}

// ============================================================================
// Encode job
// ============================================================================

void Scoreboard::check_encode(const EncJob& job, uint64_t slot_addr,
                              const std::vector<EncBeat>* packet) {
  uint32_t w0 = mem_.read32(slot_addr + CFY_JOB_STATUS_OFS);
  TB_CHECK(get(w0, CFY_JSW_DONE_MASK, CFY_JSW_DONE_LSB) == 1, "encode job %u: status word done bit 0", job.number);
  TB_CHECK(static_cast<int>(get(w0, CFY_JSW_STATUS_MASK, CFY_JSW_STATUS_LSB)) == job.expect_job_status,
           "encode job %u: job status %u, expected %d", job.number, get(w0, CFY_JSW_STATUS_MASK, CFY_JSW_STATUS_LSB),
           job.expect_job_status);
  TB_CHECK(get(w0, CFY_JSW_TAG_MASK, CFY_JSW_TAG_LSB) == job.tag, "encode job %u: tag %u, expected %u", job.number,
           get(w0, CFY_JSW_TAG_MASK, CFY_JSW_TAG_LSB), job.tag);
  ++jobs_checked;
  ++cover["job status " + std::to_string(job.expect_job_status)];
  ++cover["encode mode " + std::to_string(static_cast<int>(job.cp.mode))];
  if (job.expect_job_status != kJobOk) {
    ++expected.errors;
    TB_CHECK(packet == nullptr, "encode job %u with status %d sent code bits", job.number,
             job.expect_job_status);
    return;
  }
  TB_CHECK(packet != nullptr, "encode job %u sent no code bits", job.number);

  std::vector<uint8_t> bits = cfy::encode(job.cp, job.payload);
  int                  e    = job.cp.e;
  int                  beats = (e + 63) / 64;
  TB_CHECK(static_cast<int>(packet->size()) == beats, "encode job %u: %zu beats, expected %d",
           job.number, packet->size(), beats);
  for (int beat = 0; beat < beats; ++beat) {
    int     in_beat = std::min(64, e - 64 * beat);
    uint8_t keep    = static_cast<uint8_t>((1u << ((in_beat + 7) / 8)) - 1);
    TB_CHECK((*packet)[beat].keep == keep, "encode job %u beat %d: TKEEP 0x%02x, expected 0x%02x",
             job.number, beat, (*packet)[beat].keep, keep);
    for (int i = 0; i < in_beat; ++i) {
      int got = static_cast<int>(((*packet)[beat].data >> i) & 1);
      TB_CHECK(got == bits[64 * beat + i], "encode job %u (N %d K %d E %d mode %d): code bit %d is %d, expected %d",
               job.number, 1 << job.cp.n_log2, job.cp.k, e, static_cast<int>(job.cp.mode),
               64 * beat + i, got, bits[64 * beat + i]);
    }
  }
}

void Scoreboard::print_cover() const {
  std::printf("cover:");
  for (const auto& entry : cover) std::printf(" [%s] %" PRIu64, entry.first.c_str(), entry.second);
  std::printf("\n");
}

void Scoreboard::check_counters(const Counters& got) {
  if (keep_going && !g_defer) {
    g_defer = true;
    try {
      check_counters(got);
    } catch (const Mismatch& mismatch) {
      mismatches.push_back(mismatch.text);
    }
    g_defer = false;
    return;
  }
  const Counters& x = expected;
  TB_CHECK(got.decoded == x.decoded, "CNT_DECODED %u, expected %u", got.decoded, x.decoded);
  TB_CHECK(got.crc_pass == x.crc_pass, "CNT_CRC_PASS %u, expected %u", got.crc_pass, x.crc_pass);
  TB_CHECK(got.crc_fail == x.crc_fail, "CNT_CRC_FAIL %u, expected %u", got.crc_fail, x.crc_fail);
  TB_CHECK(got.early_term == x.early_term, "CNT_EARLY_TERM %u, expected %u", got.early_term,
           x.early_term);
  TB_CHECK(got.aborted == x.aborted, "CNT_ABORTED %u, expected %u", got.aborted, x.aborted);
  TB_CHECK(got.errors == x.errors, "CNT_ERRORS %u, expected %u", got.errors, x.errors);
}

}  // namespace tb
