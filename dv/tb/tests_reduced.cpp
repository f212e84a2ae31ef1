// ============================================================================
// tests_reduced.cpp : decode smoke test at the built capacity
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>

#include "tests.h"

#if __has_include("Vdut_cfy_pkg.h")
#include "Vdut_cfy_pkg.h"
#endif

namespace tb {

namespace {

// Capacity of the RTL build, from the package parameters that dv/tb/tb_public.vlt
// makes public. A build without the package (a netlist) has none.
#if __has_include("Vdut_cfy_pkg.h")
constexpr int kNmax = static_cast<int>(Vdut_cfy_pkg::NMAX);
constexpr int kLmax = static_cast<int>(Vdut_cfy_pkg::LMAX);
#else
constexpr int kNmax = 0;
constexpr int kLmax = 0;
#endif

constexpr int log2_of(int value) { return value > 1 ? 1 + log2_of(value / 2) : 0; }

constexpr int kLog2Nmax = log2_of(kNmax);
constexpr int kLog2Lmax = log2_of(kLmax);

CodeChoice smoke_choice(Rng& rng, int n_log2, int crc_len, uint32_t crc_init) {
  int        n      = 1 << n_log2;
  CodeChoice choice = code_choice(rng, n_log2, crc_len, crc_init, n / 2);
  choice.mode       = cfy::RrMode::Repeat;
  choice.e          = n + static_cast<int>(rng.below(n / 2 + 1));
  return choice;
}

DecJob smoke_job(Rng& rng, const std::vector<int>& n_log2s, int l_log2, int m_log2, int q,
                 int crc_len) {
  uint32_t              init = static_cast<uint32_t>(rng.bits(32));
  std::vector<CandSpec> cands;
  for (size_t c = 0; c < n_log2s.size(); ++c) {
    cfy::CodeParams cp = make_code(smoke_choice(rng, n_log2s[c], crc_len, init), rng);
    cands.push_back(make_candidate(cp, c % 2 ? 2.0 : 100.0, rng));
  }
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

}  // namespace

// ============================================================================
// Every list and symbol size up to the capacity, then jobs above it
// ============================================================================

TB_TEST(reduced_smoke) {
  TB_CHECK(kNmax >= 32 && kNmax <= 1024 && (1 << kLog2Nmax) == kNmax && kLmax >= 1 && kLmax <= 8 &&
               (1 << kLog2Lmax) == kLmax,
           "reduced_smoke: capacity NMAX %d LMAX %d not read from the package", kNmax, kLmax);
  std::printf("reduced_smoke: capacity NMAX %d LMAX %d\n", kNmax, kLmax);
  bring_up(env);
  env.set_backpressure(20);

  // Each list and symbol size, with candidates of every N up to NMAX
  std::vector<DecJob>      jobs;
  std::vector<std::string> points;
  const int                crc_lengths[] = {6, 11, 16};
  int                      count         = 0;
  for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
    for (int l_log2 = 0; l_log2 <= kLog2Lmax; ++l_log2) {
      std::vector<int> sizes;
      sizes.push_back(kLog2Nmax);
      sizes.push_back(5 + count % (kLog2Nmax - 4));
      int q = std::min(1 << (1 << m_log2), 1 + count % 4);
      jobs.push_back(smoke_job(env.rng, sizes, l_log2, m_log2, q, crc_lengths[count % 3]));
      points.push_back("L" + std::to_string(1 << l_log2) + " M" + std::to_string(1 << m_log2) +
                       " q" + std::to_string(q));
      ++count;
    }
  }
  RunStats stats = run_decode(env, jobs, 2);
  print_rate("reduced_smoke", stats);

  // A list size above LMAX fails the descriptor check (not reachable at
  // LMAX = 8, where the field holds no larger size)
  if (kLog2Lmax < 3) {
    DecJob refused            = smoke_job(env.rng, {6, 7}, kLog2Lmax + 1, 0, 1, 6);
    refused.expect_job_status = kJobDescFormat;
    DecJob next               = smoke_job(env.rng, {7}, kLog2Lmax, 1, 2, 11);
    std::vector<DecJob> pair  = {refused, next};
    run_decode(env, pair, 2);
  }

  // A candidate above NMAX is malformed, and its neighbours decode. Past
  // N = 1,024 the model builds no code, so the entry's size is raised alone.
  {
    int    above = std::min(kLog2Nmax + 1, 10);
    DecJob job   = smoke_job(env.rng, {6, above, kLog2Nmax}, kLog2Lmax, 0, 2, 6);
    job.cands[1].cp.n_log2     = kLog2Nmax + 1;
    job.cands[1].expect_status = kCandMalformed;
    std::vector<DecJob> single = {job};
    run_decode(env, single, 1);
  }

  check_counters(env);

  for (int n_log2 = 5; n_log2 <= kLog2Nmax; ++n_log2) {
    points.push_back("N " + std::to_string(1 << n_log2));
  }
  points.push_back("status " + std::to_string(kCandMalformed));
  if (kLog2Lmax < 3) points.push_back("job status " + std::to_string(kJobDescFormat));
  env.sb.require_cover(points);
}

}  // namespace tb
