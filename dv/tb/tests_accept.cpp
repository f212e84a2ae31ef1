// ============================================================================
// tests_accept.cpp : acceptance workloads and parameter sweeps
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <numeric>
#include <set>

#include "job_dump.h"
#include "tests.h"

namespace tb {

namespace {

// ============================================================================
// Common helpers
// ============================================================================

const int kSweepCrcs[] = {0, 6, 11, 16, 24, 32};

int log2_floor(int value) {
  int result = 0;
  while ((2 << result) <= value) ++result;
  return result;
}

// Shift that brings r-fold repetition back to the scale of one reception
int repeat_shift(int n, int e) { return std::min(3, log2_floor(std::max(1, e / n))); }

// Write bursts of ID 4 that touch [low, high), latest AW accept at or after since
uint64_t last_result_accept(const Env& env, uint64_t low, uint64_t high, uint64_t since) {
  uint64_t latest = 0;
  for (const auto& event : env.mem.write_log) {
    if (event.id != 4 || event.cycle_accept < since) continue;
    if (event.address >= high || event.address + 16ULL * event.beats <= low) continue;
    latest = std::max(latest, event.cycle_accept);
  }
  return latest;
}

// First AW accept of the burst holding a record, at or after since
uint64_t record_accept(const Env& env, uint64_t address, uint64_t since) {
  uint64_t first = 0;
  for (const auto& event : env.mem.write_log) {
    if (event.id != 4 || event.cycle_accept < since) continue;
    if (event.address > address || address >= event.address + 16ULL * event.beats) continue;
    if (first == 0 || event.cycle_accept < first) first = event.cycle_accept;
  }
  return first;
}

// Records must be written in list order
void check_list_order(const Env& env, const DecJob& job) {
  uint64_t previous = 0;
  for (size_t c = 0; c < job.cands.size(); ++c) {
    uint64_t accept = record_accept(env, job.cands[c].result_addr, job.submit_cycle);
    TB_CHECK(accept > 0, "job %u cand %zu: no record write seen", job.number, c);
    TB_CHECK(accept > previous,
             "job %u: record of candidate %zu written at cycle %" PRIu64
             ", not after candidate %zu's at %" PRIu64,
             job.number, c, accept, c - 1, previous);
    previous = accept;
  }
}

DecJob single_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

cfy::DecResult model_decode(const CandSpec& cand, const JobParams& params) {
  cfy::CodeParams cp = Scoreboard::code_params(cand, params);
  auto            rx = cfy::rate_recover(cp, cand.llr, nullptr);
  return cfy::decode_fixed(cp, Scoreboard::list_params(params), rx.llr);
}

struct Figures {
  uint64_t count = 0;
  uint64_t worst = 0;
  uint64_t total = 0;
  void     add(uint64_t value) {
    ++count;
    total += value;
    worst = std::max(worst, value);
  }
  double mean() const { return count ? static_cast<double>(total) / static_cast<double>(count) : 0.0; }
};

// ============================================================================
// Per-unit cycle budget of one candidate
// ============================================================================

// Built from the per-unit budget of the specification: pre-computation,
// every B-TRANS op by chunks, the per-symbol steps of each symbol with an
// information bit, and selection with the result write.
struct Budget {
  int pcms    = 0;
  int ops     = 0;
  int symbols = 0;
  int select  = 0;
  // Fast nodes by class (rate-0, rate-1, REP, SPC) and their splits
  std::array<int, 4> nodes{};
  int                splits = 0;
  int total() const { return pcms + ops + symbols + select; }
};

Budget unit_budget(const cfy::CodeParams& cp, int l_log2, int m_log2) {
  const int scombs[]  = {0, 1, 2};
  const int second[]  = {0, 1, 3, 6};
  int       n         = 1 << cp.n_log2;
  int       m         = 1 << m_log2;
  int       width     = 128 >> l_log2;
  int       leaf      = cp.n_log2 - m_log2;
  Budget    budget;
  budget.pcms   = n / 32 + 8;
  budget.select = 100;
  for (int s = 0; s < n / m; ++s) {
    // The first new node on the walk from the previous leaf is a right child
    int first = 1;
    if (s > 0) first = leaf - log2_floor(s ^ (s - 1));
    for (int level = std::max(2, first); level <= leaf; ++level) {
      int size  = n >> level;
      int chunk = level == 2 ? std::min(width, 32) : width;
      budget.ops += (size + chunk - 1) / chunk;
    }
    bool all_frozen = true;
    for (int j = 0; j < m; ++j) all_frozen = all_frozen && cp.frozen[s * m + j];
    if (!all_frozen) budget.symbols += scombs[m_log2] + 2 + second[l_log2] + 1;
  }
  return budget;
}

// ============================================================================
// Per-unit cycle budget with fast nodes
// ============================================================================

// The budget above with the fast-node rows of the specification. A node
// costs the chunks of the op that computes its messages, and a node of N/2
// positions the chunks of min(W, 32) that read them from the level-1 store.
// Rate-0 adds nothing, REP 2 for its sums and one one-bit pruning, rate-1
// and SPC 4 to the first split and a one-bit pruning per split. A one-bit
// pruning is 1, the second stage and 1 for normalization.
Budget fast_budget(const cfy::CodeParams& cp, int l_log2, int m_log2, uint8_t kinds) {
  const int second[] = {0, 1, 3, 6};
  const int scombs[] = {0, 1, 2};
  int       n        = 1 << cp.n_log2;
  int       m        = 1 << m_log2;
  int       l        = 1 << l_log2;
  int       width    = kLanes >> l_log2;
  int       leaf     = cp.n_log2 - m_log2;
  int       one_bit  = 1 + second[l_log2] + 1;

  cfy::ListParams lp;
  lp.l     = l;
  lp.m     = m;
  lp.fast  = kinds;
  lp.lanes = kLanes;
  std::map<int, cfy::FastNode> nodes;
  for (const auto& node : cfy::fast_nodes(cp, lp)) nodes[node.first / m] = node;

  Budget budget;
  budget.pcms   = n / 32 + 8;
  budget.select = 100;
  for (int s = 0; s < n / m;) {
    auto found = nodes.find(s);
    int  level = leaf;
    int  count = 1;
    if (found != nodes.end()) {
      level = cp.n_log2 - log2_floor(found->second.size);
      count = found->second.size / m;
    }
    int first = 1;
    if (s > 0) first = leaf - log2_floor(s ^ (s - 1));
    for (int at = std::max(2, first); at <= level; ++at) {
      int size  = n >> at;
      int chunk = at == 2 ? std::min(width, 32) : width;
      budget.ops += (size + chunk - 1) / chunk;
    }

    if (found == nodes.end()) {
      bool all_frozen = true;
      for (int j = 0; j < m; ++j) all_frozen = all_frozen && cp.frozen[s * m + j];
      if (!all_frozen) budget.symbols += scombs[m_log2] + 2 + second[l_log2] + 1;
    } else {
      const cfy::FastNode& node   = found->second;
      int                  read   = std::min(width, 32);
      int                  splits = 0;
      if (level == 1) budget.ops += (node.size + read - 1) / read;
      switch (node.cls) {
        case cfy::NodeClass::Rep: budget.symbols += 2 + one_bit; break;
        case cfy::NodeClass::Rate1:
          splits = std::min(l - 1, node.size);
          budget.symbols += 4 + splits * one_bit;
          break;
        case cfy::NodeClass::Spc:
          splits = std::min(l, node.size) - 1;
          budget.symbols += 4 + splits * one_bit;
          break;
        default: break;
      }
      ++budget.nodes[static_cast<int>(node.cls) - 1];
      budget.splits += splits;
    }
    s += count;
  }
  return budget;
}

// ============================================================================
// Sweep points
// ============================================================================

struct SweepPoint {
  CodeChoice choice;
  int        l_log2 = 0;
  int        m_log2 = 0;
  int        q      = 1;
  double     snr    = 100.0;
};

const int kSweepCorners = 14;

// Random point, with fixed corners at the first indices and N fixed when
// n_log2 is given. decodable keeps the rate at or below one half, for frames
// decoded back without noise.
SweepPoint sweep_point(Rng& rng, int index, bool decodable = false, int n_log2 = 0) {
  SweepPoint point;
  CodeChoice& choice = point.choice;
  choice.n_log2      = n_log2 ? n_log2 : rng.range(5, 10);
  point.m_log2       = rng.range(0, 2);
  point.l_log2       = rng.range(0, 3);
  int hyps           = 1 << (1 << point.m_log2);
  point.q            = rng.chance(20) ? hyps : (rng.chance(20) ? 1 : rng.range(1, hyps));
  choice.crc_len     = rng.chance(25) ? rng.range(1, 32) : kSweepCrcs[rng.below(6)];
  choice.random_map  = rng.chance(50);
  choice.id          = static_cast<uint16_t>(rng.bits(16));
  choice.design_db   = rng.chance(50) ? 1.0 : 3.0;
  switch (rng.below(3)) {
    case 0: choice.mode = cfy::RrMode::Repeat; break;
    case 1: choice.mode = cfy::RrMode::Puncture; break;
    default: choice.mode = cfy::RrMode::Shorten; break;
  }
  int repeats = rng.range(1, 8);
  point.snr   = rng.chance(35) ? 100.0 : 0.5 * rng.range(0, 9);

  switch (index) {
    case 0:  // N = 32 at K near N/2, M = 1 with L = 1
      choice.n_log2  = 5;
      choice.crc_len = 6;
      choice.mode    = cfy::RrMode::Repeat;
      repeats        = 1;
      point.l_log2   = 0;
      point.m_log2   = 0;
      point.q        = 1;
      break;
    case 1: point.m_log2 = 0, point.l_log2 = 0, point.q = 1; break;
    case 2: point.m_log2 = 0, point.q = 2; break;
    case 3: point.m_log2 = 1, point.q = 1; break;
    case 4: point.m_log2 = 1, point.q = 4; break;
    case 5: point.m_log2 = 2, point.q = 1; break;
    case 6: point.m_log2 = 2, point.q = 16, point.l_log2 = 3; break;
    case 7: choice.n_log2 = 10, choice.mode = cfy::RrMode::Repeat, repeats = 8; break;
    case 8: choice.n_log2 = 5, choice.mode = cfy::RrMode::Repeat, repeats = 8; break;
    case 9: choice.crc_len = 0; break;
    case 10: choice.crc_len = 32, choice.n_log2 = std::max(choice.n_log2, 7); break;
    case 11: choice.mode = cfy::RrMode::Puncture; break;
    case 12: choice.mode = cfy::RrMode::Shorten; break;
    case 13: choice.n_log2 = 5, point.m_log2 = 2, point.q = 16, point.l_log2 = 3; break;
    default: break;
  }

  int n = 1 << choice.n_log2;
  if (choice.crc_len >= n / 2) choice.crc_len = kSweepCrcs[rng.range(0, choice.n_log2 <= 5 ? 2 : 3)];
  choice.crc_poly = crc_poly_for(choice.crc_len, rng);
  choice.crc_init = choice.crc_len ? static_cast<uint32_t>(rng.bits(choice.crc_len)) : 0;

  switch (choice.mode) {
    case cfy::RrMode::Repeat:
      choice.e         = std::min(8192, n * repeats + (repeats < 8 ? static_cast<int>(rng.below(n)) : 0));
      choice.llr_shift = rng.chance(70) ? repeat_shift(n, choice.e) : rng.range(0, 3);
      break;
    case cfy::RrMode::Puncture:
      choice.e         = rng.range(decodable ? n * 5 / 8 : std::max(1, n / 4), n);
      choice.llr_shift = rng.range(0, 1);
      break;
    default:
      choice.e         = rng.range(n * 5 / 8, n);
      choice.llr_shift = rng.range(0, 1);
      break;
  }
  choice.k = rng.range(choice.crc_len + 1, n);
  if (index == 0) choice.k = 16;
  if (decodable) choice.k = std::max(choice.crc_len + 1, std::min(choice.k, choice.e / 2));
  return point;
}

std::string point_name(const cfy::CodeParams& cp, const JobParams& params) {
  char text[160];
  std::snprintf(text, sizeof text, "N %d K %d E %d mode %d shift %d c %d L %d M %d q %d",
                1 << cp.n_log2, cp.k, cp.e, static_cast<int>(cp.mode), cp.llr_shift, params.crc_len,
                1 << params.l_log2, 1 << params.m_log2, params.q);
  return text;
}

void cover_point(Env& env, const JobParams& params, const cfy::CodeParams& cp) {
  int hyps = 1 << (1 << params.m_log2);
  int m    = 1 << params.m_log2;
  if (params.q == 1) ++env.sb.cover["sweep q 1 at M " + std::to_string(m)];
  if (params.q == hyps) ++env.sb.cover["sweep q 2^M at M " + std::to_string(m)];
  if (params.l_log2 == 0 && params.m_log2 == 0) ++env.sb.cover["sweep L 1 M 1"];
  if (cp.mode == cfy::RrMode::Repeat && cp.e >= 8 * (1 << cp.n_log2)) ++env.sb.cover["sweep repetition 8x"];
  if (cp.n_log2 == 5 && cp.k >= 14 && cp.k <= 18) ++env.sb.cover["sweep N 32 at K near N/2"];
  if (cp.id != 0 && params.crc_len > 0) ++env.sb.cover["sweep identifier"];
  if (params.et != 0) ++env.sb.cover["sweep early termination on"];
}

const std::vector<std::string> kSweepCover = {
    "sweep q 1 at M 1",   "sweep q 1 at M 2",     "sweep q 1 at M 4",       "sweep q 2^M at M 1",
    "sweep q 2^M at M 2", "sweep q 2^M at M 4",   "sweep L 1 M 1",          "sweep repetition 8x",
    "sweep N 32 at K near N/2", "sweep identifier", "crc 0", "crc 32", "mode 0", "mode 1", "mode 2"};

// ============================================================================
// Blind search lists
// ============================================================================

const double kBlindSnr = 2.0;

CodeChoice blind_choice(Rng& rng, uint32_t crc_init, uint16_t id) {
  CodeChoice choice;
  choice.n_log2   = rng.range(7, 9);
  int n           = 1 << choice.n_log2;
  choice.crc_len  = 24;
  choice.crc_poly = crc_poly_for(24, rng);
  choice.crc_init = crc_init & 0xFFFFFFu;
  choice.id       = id;
  choice.k        = rng.range(25, std::min(140, n * 3 / 4));
  int kind        = static_cast<int>(rng.below(3));
  // Puncturing and shortening keep the rate at or below two thirds
  if (kind != 0 && choice.k * 3 / 2 > n - 1) kind = 0;
  switch (kind) {
    case 0:
      choice.mode      = cfy::RrMode::Repeat;
      choice.e         = std::min(8 * n, n * rng.range(1, 8) + static_cast<int>(rng.below(n)));
      choice.llr_shift = repeat_shift(n, choice.e);
      choice.random_map = rng.chance(50);
      break;
    case 1:
      // A random map spreads punctured and shortened positions over u, which
      // can leave a weak code, so these keep the bit-reversal map
      choice.mode = cfy::RrMode::Puncture;
      choice.e    = rng.range(std::max(choice.k * 3 / 2, n * 5 / 8), n - 1);
      break;
    default:
      choice.mode = cfy::RrMode::Shorten;
      choice.e    = rng.range(std::max(choice.k * 3 / 2, n * 3 / 4), n - 1);
      break;
  }
  return choice;
}

// Valid frame that the model decodes to its payload with early termination
// off, with the job's fast-node kinds and, when also is set, with those
CandSpec valid_frame(Rng& rng, const cfy::CodeParams& cp, const JobParams& params, uint8_t also = 0) {
  JobParams full = params;
  full.et        = 0;
  JobParams other = full;
  other.fast      = also;
  for (int tries = 0; tries < 50; ++tries) {
    CandSpec cand = make_candidate(cp, kBlindSnr, rng);
    auto     dec  = model_decode(cand, full);
    if (!dec.crc_pass || dec.payload != cand.payload) continue;
    if (also != 0) {
      dec = model_decode(cand, other);
      if (!dec.crc_pass || dec.payload != cand.payload) continue;
    }
    return cand;
  }
  fail("no decodable frame for %s", point_name(cp, params).c_str());
}

// Threshold as firmware would set it: the largest final offset of valid
// frames of the same kind, drawn apart from the lists, with a margin of one
// half.
uint32_t firmware_threshold(Rng& rng, const JobParams& params, int frames, uint32_t* largest) {
  uint32_t worst = 0;
  for (int f = 0; f < frames; ++f) {
    cfy::CodeParams cp   = make_code(blind_choice(rng, params.crc_init, static_cast<uint16_t>(rng.bits(16))), rng);
    CandSpec        cand = valid_frame(rng, cp, params);
    worst                = std::max(worst, model_decode(cand, params).offset);
  }
  *largest = worst;
  return std::min<uint32_t>(0xFFFFF, worst + worst / 2 + 16);
}

// With fast-node kinds in the options, every list is decoded with the kinds
// off and then on, each pass with its own threshold, and the figures of
// both are printed
void run_blind(Env& env, const Options& options, bool early_term) {
  bring_up(env);
  env.set_backpressure(5);
  env.mem.config.read_latency_max  = 8;
  env.mem.config.write_latency_max = 8;
  env.llr.gap_percent              = 0;
  env.sb.keep_going                = options.fast != 0;
  int lists = options.frames > 0 ? options.frames : (options.large ? 20 : 1);

  JobParams base;
  base.l_log2   = 3;
  base.m_log2   = 2;
  base.q        = 4;
  base.crc_len  = 24;
  base.crc_poly = crc_poly_for(24, env.rng);
  base.crc_init = static_cast<uint32_t>(env.rng.bits(24));

  struct Pass {
    JobParams   params;
    std::string name;
    Figures     cycles;
    uint64_t    overlapped = 0, later = 0, stopped = 0;
  };
  std::vector<Pass> passes(1);
  passes[0].params = base;
  if (options.fast != 0) {
    passes.resize(2);
    passes[0].name        = "kinds off, ";
    passes[1].params      = base;
    passes[1].params.fast = options.fast;
    passes[1].name        = "kinds on, ";
  }
  for (auto& pass : passes) {
    uint32_t largest = 0;
    if (early_term) {
      pass.params.et = firmware_threshold(env.rng, pass.params, 64, &largest);
      std::printf("blind search: %searly-termination threshold %u, from the largest final offset %u of "
                  "64 valid frames\n",
                  pass.name.c_str(), pass.params.et, largest);
    } else {
      std::printf("blind search: %searly termination off\n", pass.name.c_str());
    }
  }

  for (int list = 0; list < lists; ++list) {
    std::set<int> valid;
    while (valid.size() < 3) valid.insert(env.rng.range(0, 31));
    std::set<uint16_t>    ids;
    std::vector<CandSpec> cands;
    for (int c = 0; c < 32; ++c) {
      uint16_t id;
      do id = static_cast<uint16_t>(env.rng.bits(16));
      while (!ids.insert(id).second);
      cfy::CodeParams cp = make_code(blind_choice(env.rng, base.crc_init, id), env.rng);
      CandSpec        cand;
      if (valid.count(c)) {
        cand = valid_frame(env.rng, cp, base, options.fast);
      } else {
        cand     = make_candidate(cp, 0.0, env.rng);
        cand.llr = noise_only(cp.e, env.rng);
      }
      cands.push_back(cand);
    }

    for (auto& pass : passes) {
      DecJob job;
      job.cands  = cands;
      job.params = pass.params;
      for (int c : valid) {
        auto dec = model_decode(job.cands[c], pass.params);
        TB_CHECK(dec.crc_pass, "blind search list %d: the threshold %u stops valid candidate %d in the "
                 "model (offset %u)", list, pass.params.et, c, dec.offset);
      }

      uint64_t early_before = env.sb.early_term_seen;
      uint64_t pass_before  = env.sb.crc_pass_seen;
      env.fw.submit(job);
      uint64_t doorbell = g_cycle;
      env.fw.send_packets(job);
      finish_decode(env, job);
      check_list_order(env, job);
      uint64_t took = job.done_cycle - doorbell;
      pass.cycles.add(took);

      // Packets taken in full before the previous candidate's record
      for (size_t c = 1; c < job.cands.size(); ++c) {
        uint64_t previous = record_accept(env, job.cands[c - 1].result_addr, doorbell);
        ++pass.later;
        if (env.llr.packets[job.packet_ids[c]].last_accept < previous) ++pass.overlapped;
      }
      uint64_t passed = env.sb.crc_pass_seen - pass_before;
      uint64_t early  = env.sb.early_term_seen - early_before;
      pass.stopped += early;
      std::printf("blind search: %slist %d in %" PRIu64 " cycles, %" PRIu64 " passed, %" PRIu64
                  " stopped early, valid at", pass.name.c_str(), list, took, passed, early);
      for (int c : valid) std::printf(" %d", c);
      std::printf("\n");
      for (int c : valid) {
        const CandSpec& cand = job.cands[c];
        uint32_t        word = env.mem.read32(cand.result_addr);
        TB_CHECK(get(word, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandCrcPass,
                 "blind search list %d: valid candidate %d has status %u", list, c,
                 get(word, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
        auto got = env.sb.read_payload(cand.result_addr, static_cast<int>(cand.payload.size()));
        TB_CHECK(got == cand.payload, "blind search list %d: valid candidate %d payload differs from "
                 "the one sent", list, c);
      }
      TB_CHECK(passed == 3, "blind search list %d: %" PRIu64 " candidates passed the CRC, expected 3",
               list, passed);
    }
  }
  check_counters(env);
  for (const auto& pass : passes) {
    std::printf("blind search: %s%d lists, early termination %s, worst %" PRIu64 " and mean %.0f cycles "
                "from doorbell to status word, target 36,000\n",
                pass.name.c_str(), lists, early_term ? "on" : "off", pass.cycles.worst, pass.cycles.mean());
    std::printf("blind search: %s%" PRIu64 " of %" PRIu64 " packets taken in full before the previous "
                "candidate's record, %" PRIu64 " candidates stopped early\n",
                pass.name.c_str(), pass.overlapped, pass.later, pass.stopped);
  }
  env.sb.require_cover({"status 0", "mode 0", "mode 1", "mode 2", "N 128", "N 256", "N 512"});
  env.sb.require_cover({early_term ? "status 2" : "status 1"});
  for (const auto& pass : passes) {
    TB_CHECK(pass.cycles.worst <= 36000, "blind search: %sa list took %" PRIu64 " cycles, target 36,000",
             pass.name.c_str(), pass.cycles.worst);
  }
}

}  // namespace

// ============================================================================
// Blind search with rate recovery
// ============================================================================

TB_TEST(blind_rate) { run_blind(env, options, true); }

TB_TEST(blind_rate_full) { run_blind(env, options, false); }

// Every list decoded with the kinds off and then with every kind
TB_TEST(blind_rate_fast) {
  Options fast = options;
  fast.fast    = cfy::kFastAll;
  run_blind(env, fast, true);
}

TB_TEST(blind_rate_full_fast) {
  Options fast = options;
  fast.fast    = cfy::kFastAll;
  run_blind(env, fast, false);
}

// ============================================================================
// Long codeword with fast nodes
// ============================================================================

// The frames of long_codeword, each decoded with the kinds off and then
// with every kind
TB_TEST(long_codeword_fast) {
  bring_up(env);
  env.mem.config.read_latency_max  = 8;
  env.mem.config.write_latency_max = 8;
  env.set_backpressure(5);
  env.llr.gap_percent = 0;
  env.sb.keep_going   = true;
  int frames          = options.frames > 0 ? options.frames : (options.large ? 2000 : 4);

  CodeChoice choice;
  choice.n_log2    = 10;
  choice.k         = 480;
  choice.e         = 1024;
  choice.crc_len   = 32;
  choice.crc_poly  = 0x1EDC6F41;
  choice.design_db = 0.0;
  cfy::CodeParams cp = make_code(choice, env.rng);
  TB_CHECK(cp.k == 480, "long_codeword_fast: K became %d", cp.k);
  const double eb_n0 = 1.35;
  double       es_n0 = eb_n0 + 10.0 * std::log10(static_cast<double>(cp.k - cp.crc_len) / 1024.0);

  struct Pass {
    uint8_t     fast;
    const char* name;
    Figures     cycles;
    uint64_t    crc_fail = 0;
  };
  Pass     passes[2] = {{0, "kinds off"}, {cfy::kFastAll, "every kind"}};
  uint64_t digest    = kFrameDigestInit;
  for (int frame = 0; frame < frames; ++frame) {
    CandSpec cand = frame_candidate(cp, es_n0, g_seed, static_cast<uint64_t>(frame));
    digest        = frame_digest(digest, cand);
    for (auto& pass : passes) {
      std::vector<DecJob> jobs = {single_job({cand}, 2, 2, 4)};
      jobs[0].params.fast      = pass.fast;
      run_decode(env, jobs, 1);
      const auto& packet = env.llr.packets[jobs[0].packet_ids.front()];
      uint64_t    result = write_response_cycle(env, jobs[0].cands[0].result_addr, packet.last_accept);
      TB_CHECK(result > packet.last_accept, "long_codeword_fast: no result write after the last LLR");
      pass.cycles.add(result - packet.last_accept);
      uint32_t word = env.mem.read32(jobs[0].cands[0].result_addr);
      if (get(word, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandCrcFail) ++pass.crc_fail;
    }
  }
  for (const auto& pass : passes) {
    std::printf("long_codeword_fast: %s, %d frames at Eb/N0 %.2f dB, %" PRIu64 " failed the CRC, worst %" PRIu64
                " and mean %.1f cycles from the last LLR to the result, target 2,000\n",
                pass.name, frames, eb_n0, pass.crc_fail, pass.cycles.worst, pass.cycles.mean());
  }
  std::printf("long_codeword_fast: frame digest %016" PRIx64 "\n", digest);
  check_counters(env);
  for (const auto& pass : passes) {
    TB_CHECK(pass.cycles.worst <= 2000, "long_codeword_fast: %s, %" PRIu64 " cycles from the last LLR to the "
             "result, target 2,000", pass.name, pass.cycles.worst);
    if (frames >= 100) {
      TB_CHECK(pass.crc_fail * 20 >= static_cast<uint64_t>(frames) && pass.crc_fail * 20 <= 19ULL * frames,
               "long_codeword_fast: %s, %" PRIu64 " of %d frames failed the CRC, outside 5%% to 95%%", pass.name,
               pass.crc_fail, frames);
    }
  }
}

// ============================================================================
// Parameter sweep
// ============================================================================

namespace {

// Jobs of the acceptance run, enough to draw every (N, L, M) configuration
const int kSweepFullJobs = 1000;

// Latest AR accept at or after since of a burst that holds one of the
// addresses, or 0
uint64_t last_read_request(const Env& env, const std::vector<uint64_t>& addresses, uint64_t since) {
  uint64_t latest = 0;
  for (const auto& event : env.mem.read_log) {
    if (event.cycle_accept < since) continue;
    for (uint64_t address : addresses) {
      if (address < event.address || address >= event.address + 16ULL * event.beats) continue;
      latest = std::max(latest, event.cycle_accept);
    }
  }
  return latest;
}

}  // namespace

TB_TEST(param_sweep) {
  bring_up(env);
  env.set_backpressure(20);
  int jobs_to_run = options.frames > 0 ? options.frames : (options.large ? 1000 : 40);

  // With fast-node kinds in the options every job is decoded with the kinds
  // off and then with those kinds, and the budget is that of the last pass
  bool                 paired = options.fast != 0;
  std::vector<uint8_t> kinds  = {0};
  if (paired) kinds.push_back(options.fast);
  const size_t last = kinds.size() - 1;

  // Hang limit for the decodes of both passes
  if (paired) env.cycle_limit = std::max<uint64_t>(env.cycle_limit, 40'000ULL * jobs_to_run * kinds.size());

  // Margin is the budget less the cycles of the last pass, negative when over
  struct Row {
    std::array<Figures, 2> cycles;
    Figures                budget;
    int                    missed       = 0;
    int64_t                worst_margin = 0;
    int                    worst_job    = -1;
    std::string            worst_point;
  };
  struct Measure {
    bool     complete = false;
    int      status   = -1;
    uint64_t cycles   = 0;
    Budget   budget;
  };
  using Config = std::tuple<int, int, int>;
  std::map<Config, Row> rows;
  std::set<Config>      drawn;
  std::array<size_t, 2> differ{};
  int                   threshold_jobs = 0, unmeasured_job_count = 0;
  std::array<int, 2>    threshold_stops{};
  std::string           unmeasured_jobs;

  // The job whose first candidate gains most cycles with the kinds on
  struct Excess {
    int         job = -1;
    int64_t     cycles = 0;
    uint64_t    off = 0, on = 0;
    std::string point;
  } excess;

  for (int j = 0; j < jobs_to_run; ++j) {
    // Points from the seed and job index alone, not from the harness timing
    Rng             stimulus = frame_rng(g_seed, static_cast<uint64_t>(j));
    SweepPoint      point    = sweep_point(stimulus, j);
    cfy::CodeParams cp       = make_code(point.choice, stimulus);
    CandSpec        first    = make_candidate(cp, point.snr, stimulus);
    if (point.snr < 0.25) first.llr = noise_only(cp.e, stimulus);
    std::vector<CandSpec> cands = {first};

    // More candidates of other sizes under the same CRC
    int extra = stimulus.chance(30) ? stimulus.range(1, 2) : 0;
    for (int c = 0; c < extra; ++c) {
      SweepPoint other;
      do other = sweep_point(stimulus, kSweepCorners);
      while ((1 << other.choice.n_log2) <= 2 * point.choice.crc_len);
      other.choice.crc_len  = point.choice.crc_len;
      other.choice.crc_poly = point.choice.crc_poly;
      other.choice.crc_init = point.choice.crc_init;
      other.choice.k = std::max(other.choice.k, other.choice.crc_len + 1);
      other.choice.k = std::min(other.choice.k, 1 << other.choice.n_log2);
      cands.push_back(make_candidate(make_code(other.choice, stimulus), other.snr, stimulus));
    }
    DecJob job = single_job(cands, point.l_log2, point.m_log2, point.q);

    // Early termination on some jobs, below the first candidate's final
    // offset with the kinds off, at the same threshold in every pass
    if (stimulus.chance(15)) {
      uint32_t offset = model_decode(first, job.params).offset;
      job.params.et   = std::max<uint32_t>(1, offset * static_cast<uint32_t>(stimulus.range(3, 9)) / 10);
    }
    cover_point(env, job.params, cp);
    drawn.insert({cp.n_log2, point.l_log2, point.m_log2});

    // Each pass of a job starts the harness models from the same state, so
    // that the passes differ in the kinds alone
    uint64_t harness = stimulus.bits(64);

    // A job with a threshold is decoded with it first, checked against the
    // model but not timed, and then again without it for the budget. The
    // threshold is below the first candidate's final offset and stops it
    // before the end of its walk, which no budget row covers.
    bool threshold = job.params.et != 0;
    if (threshold) ++threshold_jobs;

    std::array<Measure, 2> measures;
    for (int stage = threshold ? 0 : 1; stage < 2; ++stage) {
      bool timed = stage == 1;
      for (size_t pass = 0; pass < kinds.size(); ++pass) {
        std::vector<DecJob> jobs = {job};
        jobs[0].params.fast      = kinds[pass];
        if (timed) jobs[0].params.et = 0;
        if (paired) env.rng.seed(harness);
        size_t before = env.sb.mismatches.size();
        run_decode(env, jobs, 1);
        differ[pass] += env.sb.mismatches.size() - before;
        check_list_order(env, jobs[0]);

        // Inputs to the result of the first candidate. A packet of up to 32
        // LLRs fits in the two-beat input buffer and is taken before the job
        // is fetched, and no unit budget covers the fetch, so the interval
        // starts at the later of the last LLR and the last read request of
        // the candidate's list entry and tables.
        const DecJob&   done   = jobs[0];
        const CandSpec& cand   = done.cands[0];
        uint32_t        word   = env.mem.read32(cand.result_addr);
        int             status = static_cast<int>(get(word, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB));
        if (!timed) {
          if (status == kCandEarlyTerm) ++threshold_stops[pass];
          note("param sweep job %d: %s%s, threshold %u, first candidate status %d, not timed", j,
               paired ? (kinds[pass] ? "every kind, " : "kinds off, ") : "", point_name(cp, done.params).c_str(),
               done.params.et, status);
          continue;
        }
        measures[pass].status = status;
        if (status != kCandCrcPass && status != kCandCrcFail) continue;
        uint64_t last_llr = env.llr.packets[done.packet_ids.front()].last_accept;
        uint64_t fetch    = last_read_request(env, {done.list_addr, cand.frozen_addr, cand.map_addr},
                                              done.submit_cycle);
        uint64_t start    = std::max(last_llr, fetch);
        int      bits     = std::max(1, cp.k - done.params.crc_len);
        uint64_t high     = cand.result_addr + 16 + 16ULL * ((bits + 127) / 128);
        uint64_t result   = last_result_accept(env, cand.result_addr, high, start);
        TB_CHECK(result > start, "param sweep job %d: no result write after the last LLR and table read", j);

        Measure& measure = measures[pass];
        measure.complete = true;
        measure.cycles   = result - start;
        cfy::CodeParams code = Scoreboard::code_params(cand, done.params);
        measure.budget       = kinds[pass] != 0
                                   ? fast_budget(code, point.l_log2, point.m_log2, done.effective.fast)
                                   : unit_budget(code, point.l_log2, point.m_log2);
        const Budget& budget = measure.budget;
        note("param sweep job %d: %s%s%s, %" PRIu64 " cycles from the %s, budget %d (pcms %d, ops %d, "
             "symbols %d), fast nodes rate-0 %d, rate-1 %d, REP %d, SPC %d with %d splits",
             j, paired ? (kinds[pass] ? "every kind, " : "kinds off, ") : "",
             point_name(cp, done.params).c_str(), threshold ? ", threshold off" : "", measure.cycles,
             fetch > last_llr ? "table read" : "last LLR", budget.total(), budget.pcms, budget.ops,
             budget.symbols, budget.nodes[0], budget.nodes[1], budget.nodes[2], budget.nodes[3],
             budget.splits);
        if (pass == last) dump_job(env, j, done, cand, measure.cycles, budget.total());
      }
    }

    // Without a threshold every first candidate runs its whole walk, so a
    // job that a pass did not measure fails the test
    bool complete = true;
    for (size_t pass = 0; pass < kinds.size(); ++pass) {
      if (measures[pass].complete) continue;
      complete = false;
      if (unmeasured_jobs.size() < 200) {
        unmeasured_jobs += " " + std::to_string(j) + " (" + (kinds[pass] ? "every kind" : "kinds off") +
                           ", status " + std::to_string(measures[pass].status) + ")";
      }
    }
    if (!complete) {
      ++unmeasured_job_count;
      continue;
    }
    const Measure& checked = measures[last];
    Row&           row     = rows[{cp.n_log2, point.l_log2, point.m_log2}];
    for (size_t pass = 0; pass < kinds.size(); ++pass) row.cycles[pass].add(measures[pass].cycles);
    int64_t gain = static_cast<int64_t>(measures[last].cycles) - static_cast<int64_t>(measures[0].cycles);
    if (paired && (excess.job < 0 || gain > excess.cycles)) {
      excess = {j, gain, measures[0].cycles, measures[last].cycles, point_name(cp, job.params)};
    }
    row.budget.add(static_cast<uint64_t>(checked.budget.total()));
    int64_t margin = checked.budget.total() - static_cast<int64_t>(checked.cycles);
    if (margin < 0) ++row.missed;
    if (row.worst_job < 0 || margin < row.worst_margin) {
      row.worst_margin = margin;
      row.worst_job    = j;
      row.worst_point  = point_name(cp, job.params);
    }
  }

  // Every configuration against the per-unit budget. A configuration that a
  // job drew must be measured, and a run of the acceptance size must draw
  // every configuration.
  bool full = jobs_to_run >= kSweepFullJobs;
  if (paired) {
    std::printf("param sweep: last LLR or table read to result write, mean cycles with the kinds off "
                "and with every kind, against the per-unit budget with fast nodes. Margin is the "
                "budget less the cycles with every kind\n");
    std::printf("     N  L  M  measured  missed  mean off  mean on  on - off  mean budget  worst margin  "
                "worst job  on > off\n");
  } else {
    std::printf("param sweep: last LLR or table read to result write against the per-unit budget, "
                "margin is the budget less the cycles measured\n");
    std::printf("     N  L  M  measured  missed  mean cycles  mean budget  worst margin  worst job\n");
  }
  int         measured_total = 0, measured_rows = 0, missed_rows = 0, configurations = 0;
  int         unmeasured = 0, slower_rows = 0;
  std::string unmeasured_list, slower_list;
  const Row*  worst        = nullptr;
  double      worst_slower = 0.0;
  for (int n_log2 = 5; n_log2 <= 10; ++n_log2) {
    for (int l_log2 = 0; l_log2 <= 3; ++l_log2) {
      for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
        ++configurations;
        Config      config = {n_log2, l_log2, m_log2};
        auto        found  = rows.find(config);
        std::string name   = "(" + std::to_string(1 << n_log2) + ", " + std::to_string(1 << l_log2) + ", " +
                           std::to_string(1 << m_log2) + ")";
        if (found == rows.end()) {
          bool required = full || drawn.count(config) > 0;
          std::printf("  %4d  %d  %d  %s\n", 1 << n_log2, 1 << l_log2, 1 << m_log2,
                      drawn.count(config) ? "not measured" : "not drawn");
          if (!required) continue;
          ++unmeasured;
          unmeasured_list += " " + name;
          continue;
        }
        const Row& row = found->second;
        ++measured_rows;
        measured_total += static_cast<int>(row.cycles[0].count);
        if (row.missed > 0) ++missed_rows;
        if (!worst || row.worst_margin < worst->worst_margin) worst = &row;
        if (!paired) {
          std::printf("  %4d  %d  %d  %8" PRIu64 "  %6d  %11.0f  %11.0f  %+12" PRId64 "  %9d\n",
                      1 << n_log2, 1 << l_log2, 1 << m_log2, row.cycles[0].count, row.missed,
                      row.cycles[0].mean(), row.budget.mean(), row.worst_margin, row.worst_job);
          continue;
        }

        // Both passes measured the same candidates, so totals compare as means
        double difference = row.cycles[1].mean() - row.cycles[0].mean();
        bool   slower     = row.cycles[1].total > row.cycles[0].total;
        if (slower) {
          ++slower_rows;
          slower_list += " " + name;
          worst_slower = std::max(worst_slower, difference);
        }
        std::printf("  %4d  %d  %d  %8" PRIu64 "  %6d  %8.1f  %7.1f  %+8.1f  %11.1f  %+12" PRId64
                    "  %9d  %s\n",
                    1 << n_log2, 1 << l_log2, 1 << m_log2, row.cycles[0].count, row.missed,
                    row.cycles[0].mean(), row.cycles[1].mean(), difference, row.budget.mean(),
                    row.worst_margin, row.worst_job, slower ? "yes" : "no");
      }
    }
  }
  TB_CHECK(worst != nullptr, "param sweep: no first candidate was measured against its budget");
  if (paired) {
    std::printf("param sweep: %d jobs, %d first candidates measured with the kinds off and with every "
                "kind in %d of %d configurations (%zu drawn), %d not measured in both passes\n",
                jobs_to_run, measured_total, measured_rows, configurations, drawn.size(),
                unmeasured_job_count);
    std::printf("param sweep: %d jobs with a threshold, decoded again without it for the budget, their "
                "first candidate stopped early %d times with the kinds off and %d with every kind\n",
                threshold_jobs, threshold_stops[0], threshold_stops[1]);
    std::printf("param sweep: %zu checks differ from the model with the kinds off and %zu with every kind\n",
                differ[0], differ[1]);
    std::printf("param sweep: with every kind %d of %d configurations miss the budget with fast nodes, "
                "worst margin %+" PRId64 " cycles, job %d: %s\n",
                missed_rows, measured_rows, worst->worst_margin, worst->worst_job, worst->worst_point.c_str());
    std::printf("param sweep: with every kind %d of %d configurations are slower than with the kinds off%s",
                slower_rows, measured_rows, slower_rows ? "," : "\n");
    if (slower_rows) {
      std::printf(" worst by %.1f cycles a candidate, at (N, L, M)%s\n", worst_slower, slower_list.c_str());
    }
    std::printf("param sweep: largest excess of one job with every kind %+" PRId64 " cycles, job %d: %s, "
                "%" PRIu64 " cycles with the kinds off and %" PRIu64 " with every kind\n",
                excess.cycles, excess.job, excess.point.c_str(), excess.off, excess.on);
  } else {
    std::printf("param sweep: %d jobs, %d first candidates measured in %d of %d configurations (%zu "
                "drawn), %d configurations miss the budget\n",
                jobs_to_run, measured_total, measured_rows, configurations, drawn.size(), missed_rows);
    std::printf("param sweep: %d jobs with a threshold, decoded again without it for the budget, their "
                "first candidate stopped early %d times\n",
                threshold_jobs, threshold_stops[0]);
    std::printf("param sweep: worst margin %+" PRId64 " cycles (%s), job %d: %s\n", worst->worst_margin,
                worst->worst_margin < 0 ? "over the budget" : "under the budget", worst->worst_job,
                worst->worst_point.c_str());
  }

  // Counters and cover points ahead of the budget, which would hide them
  check_counters(env);
  env.sb.require_cover(kSweepCover);
  env.sb.require_cover({"N 32", "N 64", "N 128", "N 256", "N 512", "N 1024"});
  TB_CHECK(unmeasured_job_count == 0, "param sweep: %d jobs without a measured first candidate:%s",
           unmeasured_job_count, unmeasured_jobs.c_str());
  TB_CHECK(unmeasured == 0, "param sweep: %d (N, L, M) configurations %s no measured first candidate:%s",
           unmeasured, full ? "of the full sweep have" : "drawn have", unmeasured_list.c_str());
  TB_CHECK(!paired || (missed_rows == 0 && slower_rows == 0),
           "param sweep: with every kind %d configurations miss the budget with fast nodes, worst margin "
           "%+" PRId64 " cycles at job %d, and %d are slower than with the kinds off:%s",
           missed_rows, worst->worst_margin, worst->worst_job, slower_rows,
           slower_rows ? slower_list.c_str() : " none");
}

// The points of param_sweep with the kinds off and with every kind, against
// the budget with fast nodes and against each other
TB_TEST(param_sweep_fast) {
  Options fast      = options;
  fast.fast         = cfy::kFastAll;
  env.sb.keep_going = true;
  test_param_sweep(env, fast);
}

// ============================================================================
// Soft combining over the sweep
// ============================================================================

TB_TEST(comb_sweep) {
  bring_up(env);
  env.set_backpressure(20);
  int pairs = options.frames > 0 ? options.frames : (options.large ? 200 : 12);

  int same_job = 0, above = 0;
  for (int p = 0; p < pairs; ++p) {
    SweepPoint point = sweep_point(env.rng, kSweepCorners + p, false, 5 + p % 6);
    int        n     = 1 << point.choice.n_log2;
    // E above N on every other pair
    if (p % 2 == 0) {
      point.choice.mode      = cfy::RrMode::Repeat;
      point.choice.e         = std::min(8192, n * env.rng.range(1, 8) + 1 + static_cast<int>(env.rng.below(n)));
      point.choice.llr_shift = env.rng.range(0, 3);
      point.choice.k         = std::min(point.choice.k, n);
    }
    cfy::CodeParams cp   = make_code(point.choice, env.rng);
    uint64_t        comb = env.fw.alloc(2ULL * n, 16);
    if (cp.e > n) ++above;

    // Stale contents, partly beyond the accumulator range
    for (int i = 0; i < n; ++i) {
      int16_t value    = static_cast<int16_t>(env.rng.range(-700, 700));
      uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
      env.mem.write_bytes(comb + 2ULL * i, bytes, 2);
    }
    env.sb.comb_state.erase(comb);

    double   snr        = env.rng.chance(30) ? 100.0 : 0.5 * env.rng.range(-4, 6);
    CandSpec first      = make_candidate(cp, snr, env.rng);
    first.comb_addr     = comb;
    first.comb_read     = env.rng.chance(40);
    first.comb_write    = true;
    CandSpec second     = first;
    second.llr          = channel(cfy::encode(cp, first.payload), snr, 2.0, env.rng);
    second.comb_read    = true;
    second.comb_write   = env.rng.chance(70);
    second.result_addr  = 0;

    std::vector<DecJob> jobs;
    if (env.rng.chance(50)) {
      ++same_job;
      jobs.push_back(single_job({first, second}, point.l_log2, point.m_log2, point.q));
    } else {
      jobs.push_back(single_job({first}, point.l_log2, point.m_log2, point.q));
      jobs.push_back(single_job({second}, point.l_log2, point.m_log2, point.q));
    }
    for (auto& job : jobs) cover_point(env, job.params, cp);
    run_decode(env, jobs, 2);
  }
  std::printf("soft combining: %d pairs, %d in one job, %d with E above N\n", pairs, same_job, above);
  check_counters(env);
  env.sb.require_cover({"combining read", "combining write-back", "mode 0", "N 32", "N 1024"});
}

// ============================================================================
// Encoder over the sweep, decoded back
// ============================================================================

TB_TEST(enc_loopback) {
  bring_up(env);
  env.set_backpressure(30);
  int jobs_to_run = options.frames > 0 ? options.frames : (options.large ? 1000 : 20);

  int      redrawn = 0;
  Figures  cycles;
  for (int j = 0; j < jobs_to_run; ++j) {
    // A point the model decodes back without noise, with its LLR magnitudes
    SweepPoint       point;
    cfy::CodeParams  cp;
    std::vector<int> magnitude;
    std::vector<uint8_t> payload;
    JobParams        params;
    for (int tries = 0;; ++tries) {
      TB_CHECK(tries < 50, "enc_loopback job %d: no point decodes back", j);
      point = j < kSweepCorners ? sweep_point(env.rng, j, true)
                                : sweep_point(env.rng, kSweepCorners, true, 5 + j % 6);
      cp    = make_code(point.choice, env.rng);
      payload = random_bits(env.rng, cp.k - cp.crc_len);
      magnitude.assign(cp.e, 0);
      for (auto& value : magnitude) value = env.rng.range(20, 100);
      params = job_params(point.l_log2, point.m_log2, point.q, cp);
      CandSpec probe;
      probe.cp = cp;
      std::vector<uint8_t> code = cfy::encode(cp, payload);
      for (int e = 0; e < cp.e; ++e) probe.llr.push_back(code[e] ? -magnitude[e] : magnitude[e]);
      auto dec = model_decode(probe, params);
      if (dec.crc_pass && dec.payload == payload) break;
      ++redrawn;
    }

    EncJob enc;
    enc.cp        = cp;
    enc.payload   = payload;
    enc.sent_bits = payload;
    std::vector<uint8_t> bits = encode_and_check(env, enc);
    cycles.add(enc.done_cycle - enc.submit_cycle);

    CandSpec cand;
    cand.cp      = cp;
    cand.payload = payload;
    for (int e = 0; e < cp.e; ++e) cand.llr.push_back(bits[e] ? -magnitude[e] : magnitude[e]);
    std::vector<DecJob> list = {single_job({cand}, point.l_log2, point.m_log2, point.q)};
    cover_point(env, list[0].params, cp);
    run_decode(env, list, 1);
    auto got = env.sb.read_payload(list[0].cands[0].result_addr, static_cast<int>(payload.size()));
    TB_CHECK(got == payload, "enc_loopback job %d (%s): decoded back to a different payload", j,
             point_name(cp, list[0].params).c_str());
  }
  std::printf("enc_loopback: %d jobs encoded and decoded back, %d points redrawn as the model could "
              "not decode them back, %.1f cycles per encode job (worst %" PRIu64 ")\n",
              jobs_to_run, redrawn, cycles.mean(), cycles.worst);
  check_counters(env);
  env.sb.require_cover({"encode mode 0", "encode mode 1", "encode mode 2", "N 32", "N 1024", "status 0"});
}

// ============================================================================
// LLR ingest through combined candidates
// ============================================================================

// Runs of three candidates, which the two banks take without waiting for the
// decoder. Every candidate reads its combining buffer and none writes one
// back, because a buffer read waits for every earlier write-back. E is at
// least 4N, so the buffer read needs at most half the beats of its packet.
TB_TEST(comb_ingest) {
  bring_up(env);
  env.llr.gap_percent = 0;

  struct Case {
    int  n_log2, e;
    bool combine;
  };
  std::vector<Case> cases = {{9, 2048, true},  {9, 4096, true},  {10, 4096, true},
                             {10, 8192, true}, {10, 4096, false}};
  int measured = 0, missed = 0;
  for (const auto& test_case : cases) {
    CodeChoice choice;
    choice.n_log2    = test_case.n_log2;
    choice.k         = 100;
    choice.e         = test_case.e;
    choice.mode      = cfy::RrMode::Repeat;
    choice.llr_shift = repeat_shift(1 << choice.n_log2, choice.e);
    choice.crc_len   = 16;
    choice.crc_poly  = 0x1021;
    choice.random_map = true;
    int n = 1 << choice.n_log2;
    std::vector<CandSpec> cands;
    for (int c = 0; c < 3; ++c) {
      cfy::CodeParams cp   = make_code(choice, env.rng);
      CandSpec        cand = make_candidate(cp, 1.0, env.rng);
      if (test_case.combine) {
        cand.comb_read = true;
        cand.comb_addr = env.fw.alloc(2ULL * n, 16);
        for (int i = 0; i < n; ++i) {
          int16_t value    = static_cast<int16_t>(env.rng.range(-100, 100));
          uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
          env.mem.write_bytes(cand.comb_addr + 2ULL * i, bytes, 2);
        }
        env.sb.comb_state.erase(cand.comb_addr);
      }
      cands.push_back(cand);
    }
    std::vector<DecJob> jobs = {single_job(cands, 0, 2, 1)};
    run_decode(env, jobs, 1);

    // From the second packet's first beat to the third packet's last
    const auto& second = env.llr.packets[jobs[0].packet_ids[1]];
    const auto& third  = env.llr.packets[jobs[0].packet_ids[2]];
    uint64_t    beats  = static_cast<uint64_t>(second.beats + third.beats);
    uint64_t    span   = third.last_accept - second.first_accept + 1;
    double      rate   = static_cast<double>(beats) / static_cast<double>(span);
    bool        met    = span == beats;
    std::printf("comb_ingest: N %d E %d %s, %" PRIu64 " beats in %" PRIu64 " cycles, %.3f beats per "
                "cycle, target 1%s\n",
                n, test_case.e, test_case.combine ? "combined" : "not combined", beats, span, rate,
                met ? "" : ", missed");
    if (!test_case.combine) continue;
    ++measured;
    if (!met) ++missed;
  }
  check_counters(env);
  env.sb.require_cover({"combining read"});
  TB_CHECK(missed == 0, "comb_ingest: combined candidates stalled the LLR stream in %d of %d runs",
           missed, measured);
}

}  // namespace tb
