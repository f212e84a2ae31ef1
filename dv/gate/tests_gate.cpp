// ============================================================================
// tests_gate.cpp : short decode for gate-level netlists
// ============================================================================

#include "tests.h"

namespace tb {

// ============================================================================
// Short decode
// ============================================================================

// Two small jobs by default (+frames=N for more), so that a netlist of the
// full design still finishes. Job i alternates N = 32 and 64, L = 1 and 2.
TB_TEST(gate_decode) {
  bring_up(env);

  int                 count = options.frames > 0 ? options.frames : 2;
  std::vector<DecJob> jobs;
  for (int i = 0; i < count; ++i) {
    CodeChoice choice;
    choice.n_log2   = 5 + i % 2;
    choice.k        = 16 + 8 * (i % 2);
    choice.e        = 1 << choice.n_log2;
    choice.mode     = cfy::RrMode::Repeat;
    choice.crc_len  = 6;
    choice.crc_poly = crc_poly_for(choice.crc_len, env.rng);
    choice.crc_init = static_cast<uint32_t>(env.rng.bits(choice.crc_len));
    choice.id       = static_cast<uint16_t>(env.rng.bits(16));
    cfy::CodeParams cp = make_code(choice, env.rng);

    DecJob job;
    job.cands  = {make_candidate(cp, i == 0 ? 100.0 : 3.0, env.rng)};
    job.params = job_params(i % 2, 0, 1, cp);
    jobs.push_back(job);
  }

  RunStats stats = run_decode(env, jobs, 1);
  check_counters(env);
  print_rate("gate_decode", stats);
}

}  // namespace tb
