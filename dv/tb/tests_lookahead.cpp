// ============================================================================
// tests_lookahead.cpp : first g after each decision, every M and L
// ============================================================================

#include <algorithm>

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

  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("lookahead", stats);
  env.sb.require_cover({"L1 M1 q1", "L8 M1 q2", "L1 M4 q1", "L8 M4 q8", "L4 M2 q4", "L2 M2 q2"});
}

}  // namespace tb
