// ============================================================================
// tests_lookahead.cpp : first g after each decision, every M and L
// ============================================================================

#include <algorithm>
#include <set>
#include <string>

#include "tests.h"

namespace tb {

namespace {

// Every u bit carries information, so every symbol is decided and the
// first op after each decision is a g at every level of the tree: one chunk
// near the leaf, several chunks near the root
cfy::CodeParams all_information(int n_log2, int crc_len, uint32_t crc_init, Rng& rng) {
  CodeChoice choice;
  choice.n_log2   = n_log2;
  choice.k        = 1 << n_log2;
  choice.e        = 1 << n_log2;
  choice.mode     = cfy::RrMode::Repeat;
  choice.crc_len  = crc_len;
  choice.crc_poly = crc_poly_for(crc_len, rng);
  choice.crc_init = crc_init & static_cast<uint32_t>((1ULL << crc_len) - 1);
  choice.id       = static_cast<uint16_t>(rng.bits(16));
  cfy::CodeParams cp = make_code(choice, rng);
  TB_CHECK(cp.k == choice.k, "lookahead: K became %d", cp.k);
  return cp;
}

// A frozen set from the model's construction, so that decided symbols
// follow all-frozen ones and single information bits
cfy::CodeParams constructed(int n_log2, int crc_len, uint32_t crc_init, Rng& rng) {
  CodeChoice choice;
  choice.n_log2   = n_log2;
  choice.k        = std::max(crc_len + 1, (1 << n_log2) / 2);
  choice.e        = 1 << n_log2;
  choice.mode     = cfy::RrMode::Repeat;
  choice.crc_len  = crc_len;
  choice.crc_poly = crc_poly_for(crc_len, rng);
  choice.crc_init = crc_init & static_cast<uint32_t>((1ULL << crc_len) - 1);
  choice.id       = static_cast<uint16_t>(rng.bits(16));
  return make_code(choice, rng);
}

DecJob make_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

// Points the model reaches on a candidate, as the scoreboard counts them
std::set<std::string> model_points(const CandSpec& cand, const JobParams& params,
                                   cfy::Trace* trace = nullptr) {
  cfy::CodeParams cp = Scoreboard::code_params(cand, params);
  cfy::ListParams lp = Scoreboard::list_params(params);
  cfy::Trace      own;
  cfy::Trace&     used = trace ? *trace : own;
  auto            rx   = cfy::rate_recover(cp, cand.llr, nullptr);
  cfy::DecResult  dec  = cfy::decode_fixed(cp, lp, rx.llr, &used);
  auto            found = Scoreboard::corners(cp, lp, used, dec);
  return std::set<std::string>(found.begin(), found.end());
}

bool reaches(const std::set<std::string>& points, const std::vector<std::string>& wanted) {
  for (const auto& point : wanted) {
    if (!points.count(point)) return false;
  }
  return true;
}

std::string config_text(int n_log2, int l_log2, int m_log2) {
  return "N " + std::to_string(1 << n_log2) + " L " + std::to_string(1 << l_log2) + " M " +
         std::to_string(1 << m_log2);
}

}  // namespace

// ============================================================================
// Decisions at every level
// ============================================================================

TB_TEST(lookahead) {
  bring_up(env);
  env.set_backpressure(10);

  std::vector<DecJob> jobs;
  for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
    for (int l_log2 = 0; l_log2 <= 3; ++l_log2) {
      int      hyps   = 1 << (1 << m_log2);
      int      q      = std::min(hyps, 1 << l_log2);
      int      crc    = 6;
      uint32_t init   = static_cast<uint32_t>(env.rng.bits(32));
      int      n_log2 = 8;
      std::vector<CandSpec> cands;
      cands.push_back(make_candidate(all_information(n_log2, crc, init, env.rng), 100.0, env.rng));
      cands.push_back(make_candidate(all_information(n_log2, crc, init, env.rng), 4.0, env.rng));
      cands.push_back(make_candidate(constructed(n_log2, crc, init, env.rng), 1.0, env.rng));
      jobs.push_back(make_job(cands, l_log2, m_log2, q));
    }
  }

  // The smallest tree, L = 1 and M = 1, where every g is one element
  {
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    cands.push_back(make_candidate(all_information(5, 6, init, env.rng), 100.0, env.rng));
    cands.push_back(make_candidate(all_information(5, 6, init, env.rng), 2.0, env.rng));
    jobs.push_back(make_job(cands, 0, 0, 1));
  }

  // A next g of 128 elements at level 3 of N = 1,024, several chunks at
  // W = 64, 32 and 16
  struct Config {
    int l_log2, m_log2, q;
  };
  for (Config config : {Config{3, 0, 2}, Config{2, 1, 4}, Config{1, 2, 2}}) {
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    cfy::CodeParams       cp   = constructed(10, 11, init, env.rng);
    std::vector<CandSpec> cands = {make_candidate(cp, 100.0, env.rng), make_candidate(cp, 2.0, env.rng)};
    JobParams             params = job_params(config.l_log2, config.m_log2, config.q, cp);
    std::string           wide   = "lookahead fallback several chunks L" + std::to_string(1 << config.l_log2);
    TB_CHECK(reaches(model_points(cands[0], params), {wide}), "lookahead: no g of several chunks at %s",
             config_text(10, config.l_log2, config.m_log2).c_str());
    jobs.push_back(make_job(cands, config.l_log2, config.m_log2, config.q));
  }

  // Noisy frames whose list forks after a decided symbol with a one-chunk
  // g next: two survivors of one source, and a source without survivors
  for (Config config : {Config{1, 0, 2}, Config{2, 1, 4}, Config{3, 2, 4}, Config{3, 0, 2}}) {
    bool found = false;
    for (int tries = 0; tries < 50 && !found; ++tries) {
      uint32_t        init   = static_cast<uint32_t>(env.rng.bits(32));
      cfy::CodeParams cp     = constructed(7, 6, init, env.rng);
      CandSpec        cand   = make_candidate(cp, 1.0, env.rng);
      JobParams       params = job_params(config.l_log2, config.m_log2, config.q, cp);
      if (!reaches(model_points(cand, params), {"lookahead fork shared source", "lookahead source dies"})) {
        continue;
      }
      jobs.push_back(make_job({cand, make_candidate(cp, 100.0, env.rng)}, config.l_log2, config.m_log2,
                              config.q));
      found = true;
    }
    TB_CHECK(found, "lookahead: no fork after a look-ahead at %s",
             config_text(7, config.l_log2, config.m_log2).c_str());
  }

  // Early termination right after a decided symbol whose next g qualifies.
  // The threshold is the offset before that symbol, which it then exceeds.
  // Only a symbol with a frozen bit can raise the offset, as the best path's
  // cost is zero otherwise, so a decided one needs M = 2 or 4.
  for (Config config : {Config{0, 1, 1}, Config{2, 1, 2}, Config{3, 2, 4}}) {
    bool found = false;
    for (int tries = 0; tries < 50 && !found; ++tries) {
      uint32_t        init   = static_cast<uint32_t>(env.rng.bits(32));
      cfy::CodeParams cp     = constructed(8, 6, init, env.rng);
      CandSpec        cand   = make_candidate(cp, 0.0, env.rng);
      cand.llr               = noise_only(cp.e, env.rng);
      JobParams       params = job_params(config.l_log2, config.m_log2, config.q, cp);
      cfy::Trace      trace;
      model_points(cand, params, &trace);
      int symbols = static_cast<int>(trace.symbols.size());
      for (int s = symbols / 3; s + 1 < symbols && !found; ++s) {
        uint32_t before = trace.symbols[s - 1].offset;
        if (trace.symbols[s].all_frozen || before == 0 || trace.symbols[s].offset <= before) continue;
        params.et = before;
        if (!reaches(model_points(cand, params), {"lookahead early termination"})) continue;
        DecJob job    = make_job({cand}, config.l_log2, config.m_log2, config.q);
        job.params.et = before;
        jobs.push_back(job);
        found = true;
      }
    }
    TB_CHECK(found, "lookahead: no early termination after a look-ahead at %s",
             config_text(8, config.l_log2, config.m_log2).c_str());
  }

  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("lookahead", stats);
  env.sb.require_cover({"L1 M1 q1", "L8 M1 q2", "L1 M4 q1", "L8 M4 q8", "L4 M2 q4", "L2 M2 q2"});

  std::vector<std::string> points = {"lookahead into the leaf", "lookahead fork shared source",
                                     "lookahead source dies", "lookahead early termination",
                                     "lookahead fallback several chunks L2",
                                     "lookahead fallback several chunks L4",
                                     "lookahead fallback several chunks L8"};
  for (int m = 1; m <= 4; m *= 2) {
    for (int l = 1; l <= 8; l *= 2) {
      std::string config = " M" + std::to_string(m) + " L" + std::to_string(l);
      points.push_back("lookahead taken" + config);
      points.push_back("lookahead fallback" + config);
    }
  }
  env.sb.require_cover(points);
}

}  // namespace tb
