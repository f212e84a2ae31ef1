// ============================================================================
// tests_gate.cpp : short decodes for gate-level netlists
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <cinttypes>
#include <string>

#include "tests.h"

#if __has_include("Vdut_cfy_pkg.h")
#include "Vdut_cfy_pkg.h"
#endif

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

// ============================================================================
// Reduced top with unit netlists
// ============================================================================

namespace {

// The reduced build is recognized by its package, which stays RTL because
// cfy_top is never taken from a netlist.
#if __has_include("Vdut_cfy_pkg.h")
constexpr int kGateNmax = static_cast<int>(Vdut_cfy_pkg::NMAX);
constexpr int kGateLmax = static_cast<int>(Vdut_cfy_pkg::LMAX);
#else
constexpr int kGateNmax = 0;
constexpr int kGateLmax = 0;
#endif

constexpr int kGateNmaxLog2 = 8;
constexpr int kGateLmaxLog2 = 2;

CodeChoice gate_choice(Rng& rng, int n_log2, int crc_len, uint32_t crc_init, cfy::RrMode mode) {
  int        n      = 1 << n_log2;
  CodeChoice choice = code_choice(rng, n_log2, crc_len, crc_init, n / 2);
  choice.mode       = mode;
  switch (mode) {
    case cfy::RrMode::Repeat:
      choice.e = n + static_cast<int>(rng.below(n + 1));
      break;
    case cfy::RrMode::Puncture:
      choice.e = rng.range(n * 3 / 4, n);
      break;
    default:
      choice.e = rng.range(n * 7 / 8, n);
      break;
  }
  // Rate at or below one half, so that noiseless candidates pass their CRC
  choice.k = std::max(crc_len + 1, std::min(choice.k, choice.e / 2));
  return choice;
}

EncJob gate_enc_job(Rng& rng, int n_log2, int crc_len, cfy::RrMode mode) {
  uint32_t   init   = static_cast<uint32_t>(rng.bits(32));
  CodeChoice choice = gate_choice(rng, n_log2, crc_len, init, mode);
  choice.random_map = true;
  EncJob job;
  job.cp        = make_code(choice, rng);
  job.payload   = random_bits(rng, job.cp.k - job.cp.crc_len);
  job.sent_bits = job.payload;
  return job;
}

// Fast-node kinds by the names of the scoreboard's cover points
struct GateKind {
  cfy::NodeClass cls;
  uint8_t        flag;
  const char*    name;
};

const GateKind kGateKinds[] = {{cfy::NodeClass::Rate0, cfy::kFastRate0, "rate-0"},
                               {cfy::NodeClass::Rate1, cfy::kFastRate1, "rate-1"},
                               {cfy::NodeClass::Rep, cfy::kFastRep, "REP"},
                               {cfy::NodeClass::Spc, cfy::kFastSpc, "SPC"}};

// Code size and list of a fast-node job
struct GateShape {
  int n_log2;
  int l_log2;
  int m_log2;
  int q;
};

std::string list_name(int l_log2, int m_log2) {
  return " L" + std::to_string(1 << l_log2) + " M" + std::to_string(1 << m_log2);
}

// Nodes the model decodes fast in the job's code
std::vector<cfy::FastNode> gate_nodes(const DecJob& job) {
  return cfy::fast_nodes(Scoreboard::code_params(job.cands.front(), job.params),
                         Scoreboard::list_params(job.params));
}

// A noisy and a noiseless candidate of one code with nodes of every kind
// that fits the list, drawn again until the model decodes a node of each
// enabled kind fast
DecJob gate_fast_job(Rng& rng, const GateShape& shape, uint8_t kinds) {
  for (int tries = 0;; ++tries) {
    TB_CHECK(tries < 40, "gate_top: no code with fast nodes of kinds 0x%x at N %d%s", kinds, 1 << shape.n_log2,
             list_name(shape.l_log2, shape.m_log2).c_str());
    cfy::CodeParams cp = node_code(rng, shape.n_log2, shape.l_log2, shape.m_log2, 11);
    DecJob          job;
    job.cands       = {make_candidate(cp, 2.0, rng), make_candidate(cp, 100.0, rng)};
    job.params      = job_params(shape.l_log2, shape.m_log2, shape.q, cp);
    job.params.fast = kinds;
    uint8_t found   = 0;
    for (const auto& node : gate_nodes(job)) found |= cfy::fast_flag(node.cls);
    if (found == kinds) return job;
  }
}

}  // namespace

// The middle candidate of a job is noisy, and in every second job it is
// noise alone, so that some CRCs fail.
TB_TEST(gate_top) {
  TB_CHECK(kGateNmax == 1 << kGateNmaxLog2 && kGateLmax == 1 << kGateLmaxLog2,
           "gate_top: needs the reduced package (NMAX %d LMAX %d read)", kGateNmax, kGateLmax);
  bring_up(env);
  env.set_backpressure(20);

  // Decode sweep
  std::vector<DecJob>      jobs;
  std::vector<std::string> points;
  const int                crc_lengths[] = {6, 11, 16};
  int                      count         = 0;
  for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
    for (int l_log2 = 0; l_log2 <= kGateLmaxLog2; ++l_log2) {
      int      crc_len = crc_lengths[count % 3];
      uint32_t init    = static_cast<uint32_t>(env.rng.bits(32));
      int      sizes[] = {kGateNmaxLog2, 5 + count % 3, 6 + (count + 1) % 3};
      DecJob   job;
      for (int c = 0; c < 3; ++c) {
        auto            mode = static_cast<cfy::RrMode>((count + c) % 3);
        cfy::CodeParams cp   = make_code(gate_choice(env.rng, sizes[c], crc_len, init, mode), env.rng);
        CandSpec        cand = make_candidate(cp, c == 1 ? 2.0 : 100.0, env.rng);
        if (c == 1 && count % 2 == 1) cand.llr = noise_only(cp.e, env.rng);
        job.cands.push_back(cand);
      }
      int q      = std::min(1 << (1 << m_log2), 1 + count % 4);
      job.params = job_params(l_log2, m_log2, q, job.cands.front().cp);
      jobs.push_back(job);
      points.push_back("L" + std::to_string(1 << l_log2) + " M" + std::to_string(1 << m_log2) + " q" +
                       std::to_string(q));
      ++count;
    }
  }
  RunStats stats = run_decode(env, jobs, 2);
  print_rate("gate_top", stats);

  // Encode and decode back
  const cfy::RrMode modes[] = {cfy::RrMode::Repeat, cfy::RrMode::Puncture, cfy::RrMode::Shorten};
  for (int j = 0; j < 3; ++j) {
    EncJob               enc  = gate_enc_job(env.rng, 6 + j, crc_lengths[j], modes[j]);
    std::vector<uint8_t> bits = encode_and_check(env, enc);

    CandSpec cand;
    cand.cp      = enc.cp;
    cand.payload = enc.payload;
    for (uint8_t bit : bits) cand.llr.push_back((bit ? -1 : 1) * env.rng.range(20, 100));
    DecJob dec;
    dec.cands                = {cand};
    dec.params               = job_params(kGateLmaxLog2, j % 3, 1, enc.cp);
    std::vector<DecJob> list = {dec};
    run_decode(env, list, 1);
    auto got = env.sb.read_payload(list[0].cands[0].result_addr, static_cast<int>(enc.payload.size()));
    TB_CHECK(got == enc.payload, "gate_top: encode job %d decoded back to a different payload", j);
  }

  // Fast nodes. Their frames come from a generator of their own, so that
  // they do not follow the cycles of the runs before them.
  Rng                 stimulus = frame_rng(g_seed, 0);
  std::vector<DecJob> fast_jobs;
  const GateShape     every[]  = {{kGateNmaxLog2, kGateLmaxLog2, 1, 2}, {kGateNmaxLog2, 1, 2, 16}};
  for (const GateShape& shape : every) {
    fast_jobs.push_back(gate_fast_job(stimulus, shape, cfy::kFastAll));
    for (const auto& kind : kGateKinds) {
      points.push_back(std::string("fast ") + kind.name + list_name(shape.l_log2, shape.m_log2));
    }
  }

  // One kind alone, each at a list and symbol size of its own
  const GateShape alone[] = {
      {7, 0, 2, 3}, {kGateNmaxLog2, 1, 1, 4}, {6, kGateLmaxLog2, 0, 2}, {kGateNmaxLog2, 0, 0, 1}};
  for (int k = 0; k < 4; ++k) {
    fast_jobs.push_back(gate_fast_job(stimulus, alone[k], kGateKinds[k].flag));
    points.push_back(std::string("fast ") + kGateKinds[k].name + list_name(alone[k].l_log2, alone[k].m_log2));
  }

  // Early termination at the end of a node, the noisy candidate stopping
  uint32_t threshold = 0;
  DecJob   node_stop;
  for (int tries = 0; threshold == 0; ++tries) {
    TB_CHECK(tries < 40, "gate_top: no node end to stop at");
    node_stop = gate_fast_job(stimulus, {7, 1, 0, 2}, cfy::kFastAll);
    threshold = node_end_threshold(node_stop.cands[0], node_stop.params, stimulus);
  }
  node_stop.params.et = threshold;
  cfy::Trace     trace;
  cfy::DecResult stop = model_run(node_stop.cands[0], node_stop.params, &trace);
  TB_CHECK(stop.early_term && !trace.nodes.empty() && trace.nodes.back().early_term,
           "gate_top: threshold %u does not stop the model at a node end", threshold);
  fast_jobs.push_back(node_stop);

  uint64_t stops_before = env.sb.cover["status 2"];
  uint64_t by_kind[4]   = {};
  for (const auto& job : fast_jobs) {
    for (const auto& node : gate_nodes(job)) by_kind[static_cast<int>(node.cls) - 1] += job.cands.size();
  }
  run_decode(env, fast_jobs, 2);

  // Early termination of a walked decode, the threshold taken from DEF_ET
  DecJob walk_stop;
  for (int tries = 0; walk_stop.params.et == 0; ++tries) {
    TB_CHECK(tries < 40, "gate_top: no walked decode to stop");
    cfy::CodeParams cp = make_code(gate_choice(stimulus, kGateNmaxLog2, 6, static_cast<uint32_t>(stimulus.bits(32)),
                                               cfy::RrMode::Repeat),
                                   stimulus);
    walk_stop.cands    = {make_candidate(cp, 0.0, stimulus), make_candidate(cp, 100.0, stimulus)};
    walk_stop.params   = job_params(1, 1, 3, cp);
    uint32_t offset    = model_run(walk_stop.cands[0], walk_stop.params).offset;
    JobParams stopped  = walk_stop.params;
    stopped.et         = offset / 2;
    if (offset >= 4 && model_run(walk_stop.cands[0], stopped).early_term) walk_stop.params.et = stopped.et;
  }
  JobParams defaults;
  defaults.et = walk_stop.params.et;
  env.fw.write_defaults(defaults, Firmware::kDefEt);
  walk_stop.params.et  = 0;
  walk_stop.use_def_et = true;
  std::vector<DecJob> walk = {walk_stop};
  run_decode(env, walk, 1);
  defaults.et = 0;
  env.fw.write_defaults(defaults, Firmware::kDefEt);
  check_counters(env);

  uint64_t stops = env.sb.cover["status 2"] - stops_before;
  std::printf("gate_top: %zu fast-node jobs and 1 walked job with early termination, %" PRIu64
              " early terminations; nodes decoded fast in the model: rate-0 %" PRIu64 ", rate-1 %" PRIu64
              ", REP %" PRIu64 ", SPC %" PRIu64 "\n",
              fast_jobs.size(), stops, by_kind[0], by_kind[1], by_kind[2], by_kind[3]);
  TB_CHECK(stops >= 2, "gate_top: %" PRIu64 " early terminations, where two candidates stop in the model", stops);
  points.push_back("fast early termination right after a node");
  points.push_back("status 2");

  for (int n_log2 = 5; n_log2 <= kGateNmaxLog2; ++n_log2) {
    points.push_back("N " + std::to_string(1 << n_log2));
  }
  for (const char* point : {"status 0", "status 1", "mode 0", "mode 1", "mode 2", "encode mode 0", "encode mode 1",
                            "encode mode 2"}) {
    points.push_back(point);
  }
  env.sb.require_cover(points);

  std::printf("gate_top: %zu decode jobs and 3 encode jobs, %" PRIu64 " CRC passes, %" PRIu64
              " CRC failures, %" PRIu64 " early terminations\n",
              jobs.size() + fast_jobs.size() + walk.size(), env.sb.cover["status 0"], env.sb.cover["status 1"],
              env.sb.cover["status 2"]);
}

}  // namespace tb
