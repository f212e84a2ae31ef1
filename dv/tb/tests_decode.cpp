// ============================================================================
// tests_decode.cpp : decode sweeps, workloads and soft combining
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <cmath>

#include "tests.h"

namespace tb {

namespace {

const int kCrcLengths[] = {0, 6, 11, 16, 24, 32};

// Every candidate of a job shares the job's CRC, so the initial value comes
// from the caller.
CodeChoice random_choice(Rng& rng, int n_log2, int crc_len, uint32_t crc_init = 0) {
  int        n      = 1 << n_log2;
  CodeChoice choice = code_choice(rng, n_log2, crc_len, crc_init, n * 3 / 4);
  choice.random_map = rng.chance(50);
  switch (rng.below(3)) {
    case 0:
      choice.mode      = cfy::RrMode::Repeat;
      choice.e         = std::min(8192, n + static_cast<int>(rng.below(n + 1)));
      choice.llr_shift = rng.range(0, 1);
      break;
    case 1:
      choice.mode      = cfy::RrMode::Puncture;
      choice.e         = rng.range(std::max(choice.k, n * 5 / 8), n);
      choice.llr_shift = 0;
      break;
    default:
      choice.mode      = cfy::RrMode::Shorten;
      choice.e         = rng.range(n * 3 / 4, n);
      choice.llr_shift = 0;
      break;
  }
  return choice;
}

double random_snr(Rng& rng) { return rng.chance(40) ? 100.0 : 0.5 + 0.5 * rng.range(0, 8); }

DecJob make_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

void set_latency(Env& env, int read_max, int write_max) {
  env.mem.config.read_latency_max  = read_max;
  env.mem.config.write_latency_max = write_max;
}

}  // namespace

// ============================================================================
// M = 1 sweep
// ============================================================================

TB_TEST(m1_sweep) {
  bring_up(env);
  env.set_backpressure(30);
  set_latency(env, 20, 20);

  struct Point {
    int n_log2, l_log2, q, crc;
  };
  std::vector<Point> points;
  if (options.large) {
    for (int n_log2 = 5; n_log2 <= 10; ++n_log2)
      for (int l_log2 = 0; l_log2 < 4; ++l_log2)
        for (int q = 1; q <= 2; ++q)
          for (int crc : kCrcLengths) points.push_back({n_log2, l_log2, q, crc});
  } else {
    // Every N, L, q and CRC length, with L = 1 and 2 at N of 256 to 1,024
    for (int i = 0; i < 24; ++i) {
      points.push_back({5 + i % 6, (i / 6) % 4, 1 + (i / 3) % 2, kCrcLengths[(i * 5) % 6]});
    }
  }

  std::vector<DecJob> jobs;
  for (const auto& point : points) {
    int crc = point.crc;
    if (crc >= (1 << point.n_log2)) crc = 24;
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int c = 0; c < 2; ++c) {
      cfy::CodeParams cp = make_code(random_choice(env.rng, point.n_log2, crc, init), env.rng);
      cands.push_back(make_candidate(cp, c == 0 ? 100.0 : random_snr(env.rng), env.rng));
    }
    jobs.push_back(make_job(cands, point.l_log2, 0, point.q));
  }
  // N = 32 at K = N/2 with L = 1
  {
    CodeChoice choice = random_choice(env.rng, 5, 6, 0x2A);
    choice.k          = 16;
    choice.mode       = cfy::RrMode::Repeat;
    choice.e          = 32;
    cfy::CodeParams cp = make_code(choice, env.rng);
    jobs.push_back(make_job({make_candidate(cp, 100.0, env.rng), make_candidate(cp, 3.0, env.rng)},
                            0, 0, 1));
  }
  RunStats stats = run_decode(env, jobs, 3);
  check_counters(env);
  print_rate("m1_sweep", stats);
  env.sb.require_cover({"N 32", "N 64", "N 128", "N 256", "N 512", "N 1024", "crc 0", "crc 6",
                        "crc 11", "crc 16", "crc 24", "crc 32", "mode 0", "mode 1", "mode 2",
                        "L1 M1 q1", "L2 M1 q2", "L4 M1 q1", "L8 M1 q2"});
}

// ============================================================================
// Candidates of different N in one job
// ============================================================================

TB_TEST(multi_cand) {
  bring_up(env);
  env.set_backpressure(20);
  const int sizes[] = {7, 8, 6, 9, 5, 10, 7, 8};
  int       jobs_to_run = options.large ? 16 : 2;

  std::vector<DecJob> jobs;
  for (int j = 0; j < jobs_to_run; ++j) {
    int                   crc  = j == 0 ? 11 : kCrcLengths[env.rng.range(0, 4)];
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int c = 0; c < 8; ++c) {
      CodeChoice choice = random_choice(env.rng, sizes[(c + j) % 8], crc, init);
      choice.random_map = true;
      cands.push_back(make_candidate(make_code(choice, env.rng), c % 3 == 2 ? 100.0 : 2.0, env.rng));
    }
    int l_log2 = j == 0 ? 2 : env.rng.range(0, 3);
    int m_log2 = j == 0 ? 1 : env.rng.range(0, 2);
    int q      = j == 0 ? 4 : env.rng.range(1, 1 << (1 << m_log2));
    jobs.push_back(make_job(cands, l_log2, m_log2, q));
  }
  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("multi_cand", stats);
  env.sb.require_cover({"N 32", "N 64", "N 128", "N 256", "N 512", "N 1024"});
}

// ============================================================================
// Rate recovery and ingest rate
// ============================================================================

TB_TEST(rate_recovery) {
  bring_up(env);
  set_latency(env, 4, 4);
  env.set_backpressure(0);
  env.llr.gap_percent = 0;

  struct Case {
    int         n_log2, e;
    cfy::RrMode mode;
    int         shift;
    bool        rate;
  };
  std::vector<Case> cases = {
      {6, 64, cfy::RrMode::Repeat, 0, false},     {7, 1024, cfy::RrMode::Repeat, 3, true},
      {8, 777, cfy::RrMode::Repeat, 2, false},    {10, 8192, cfy::RrMode::Repeat, 3, true},
      {8, 201, cfy::RrMode::Puncture, 0, true},   {9, 441, cfy::RrMode::Puncture, 1, true},
      {5, 17, cfy::RrMode::Puncture, 0, false},   {8, 199, cfy::RrMode::Shorten, 0, false},
      {10, 700, cfy::RrMode::Shorten, 1, true},   {6, 33, cfy::RrMode::Shorten, 0, false},
  };
  if (options.large) {
    for (int i = 0; i < 60; ++i) {
      int  n_log2 = env.rng.range(5, 10);
      auto choice = random_choice(env.rng, n_log2, 0);
      cases.push_back({n_log2, choice.e, choice.mode, env.rng.range(0, 3), false});
    }
  }

  std::vector<DecJob> jobs;
  for (const auto& test_case : cases) {
    CodeChoice choice = random_choice(env.rng, test_case.n_log2, 6);
    choice.e          = test_case.e;
    choice.mode       = test_case.mode;
    choice.llr_shift  = test_case.shift;
    choice.k          = std::min(choice.k, std::max(7, test_case.e / 2));
    choice.random_map = true;
    cfy::CodeParams cp = make_code(choice, env.rng);
    jobs.push_back(make_job({make_candidate(cp, random_snr(env.rng), env.rng)}, 1, 1, 2));
  }
  RunStats stats = run_decode(env, jobs, 1);

  // LLRs per cycle over the second half of each measured packet, the block
  // being the only source of stalls. The first half is left out because the
  // marked beat can be taken before the candidate's tables have arrived.
  // The target is a whole beat for N of 512 and above and N/32 LLRs below.
  int measured = 0, missed = 0;
  for (size_t j = 0; j < cases.size(); ++j) {
    if (!cases[j].rate) continue;
    const auto& packet = env.llr.packets[jobs[j].packet_ids.front()];
    size_t      half   = packet.accepts.size() / 2;
    int         n      = 1 << cases[j].n_log2;
    double      target = std::min(16.0, n / 32.0);
    double      whole  = 16.0 * packet.beats / static_cast<double>(packet.last_accept - packet.first_accept + 1);
    double      steady = 16.0 * static_cast<double>(packet.accepts.size() - half) /
                    static_cast<double>(packet.last_accept - packet.accepts[half] + 1);
    bool        met    = steady >= target;
    std::printf("rate_recovery: N %d E %d mode %d ingest %.2f LLRs per cycle (%.2f over the whole "
                "packet), target %.0f%s\n",
                n, cases[j].e, static_cast<int>(cases[j].mode), steady, whole, target,
                met ? "" : ", missed");
    ++measured;
    if (!met) ++missed;
    ++env.sb.cover["ingest measured, N " + std::to_string(n)];
  }
  check_counters(env);
  print_rate("rate_recovery", stats);
  env.sb.require_cover({"mode 0", "mode 1", "mode 2", "ingest measured, N 128", "ingest measured, N 256",
                        "ingest measured, N 512", "ingest measured, N 1024"});
  TB_CHECK(missed == 0, "ingest rate below target on %d of %d measured packets", missed, measured);
}

// ============================================================================
// One table address, two contents
// ============================================================================

TB_TEST(table_share) {
  bring_up(env);
  int rounds = options.large ? 20 : 2;
  for (int round = 0; round < rounds; ++round) {
    int      n_log2      = env.rng.range(6, 9);
    uint64_t frozen_addr = env.fw.alloc(128, 16);
    uint64_t map_addr    = env.fw.alloc(32, 16);

    // Same K and address. The second set swaps one frozen and one free
    // position of the first, and the map changes too.
    CodeChoice choice = random_choice(env.rng, n_log2, 11, static_cast<uint32_t>(env.rng.bits(32)));
    choice.mode       = cfy::RrMode::Repeat;
    choice.e          = 1 << n_log2;
    choice.llr_shift  = 0;
    cfy::CodeParams first  = make_code(choice, env.rng);
    cfy::CodeParams second = first;
    std::vector<int> frozen, free;
    for (int i = 0; i < (1 << n_log2); ++i) (first.frozen[i] ? frozen : free).push_back(i);
    std::swap(second.frozen[env.rng.pick(frozen)], second.frozen[env.rng.pick(free)]);
    std::swap(second.map[0], second.map[31]);

    std::vector<DecJob> jobs;
    for (const auto& cp : {first, second}) {
      std::vector<CandSpec> cands;
      for (int c = 0; c < 3; ++c) {
        CandSpec cand     = make_candidate(cp, 100.0, env.rng);
        cand.frozen_addr  = frozen_addr;
        cand.map_addr     = map_addr;
        cand.write_tables = c == 0;
        cands.push_back(cand);
      }
      jobs.push_back(make_job(cands, 1, 1, 4));
    }
    TB_CHECK(jobs[0].cands[0].cp.frozen != jobs[1].cands[0].cp.frozen,
             "table_share built equal frozen sets");

    // The second job is queued only once the first has completed, as the
    // table rule requires, so no prefetch can see the new contents early.
    run_decode(env, jobs, 1);
    TB_CHECK(env.sb.crc_pass_seen >= 6ULL * (round + 1), "noiseless candidates failed the CRC");
  }
  check_counters(env);
}

// ============================================================================
// Symbol decisions
// ============================================================================

TB_TEST(symbol_sweep) {
  bring_up(env);
  env.set_backpressure(25);
  struct Point {
    int m_log2, q, l_log2;
  };
  std::vector<Point> points;
  if (options.large) {
    for (int m_log2 = 1; m_log2 <= 2; ++m_log2)
      for (int q = 1; q <= (1 << (1 << m_log2)); ++q)
        for (int l_log2 = 0; l_log2 < 4; ++l_log2) points.push_back({m_log2, q, l_log2});
  } else {
    for (int i = 0; i < 16; ++i) {
      int m_log2 = 1 + i % 2;
      int hyps   = 1 << (1 << m_log2);
      points.push_back({m_log2, 1 + (i * 7) % hyps, (i / 2) % 4});
    }
    points.push_back({2, 16, 3});
    points.push_back({2, 1, 3});
  }

  std::vector<DecJob> jobs;
  for (const auto& point : points) {
    int                   crc  = kCrcLengths[env.rng.range(0, 5)];
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int c = 0; c < 2; ++c) {
      cfy::CodeParams cp = make_code(random_choice(env.rng, env.rng.range(6, 9), crc, init), env.rng);
      cands.push_back(make_candidate(cp, random_snr(env.rng), env.rng));
    }
    jobs.push_back(make_job(cands, point.l_log2, point.m_log2, point.q));
  }
  // Early termination on the last symbol: a noise frame whose offset last
  // grows at its final symbol, with the threshold just below that step. The
  // best path's cost is zero on a symbol without frozen bits, so u_{N-1} is
  // frozen in place of the highest frozen index.
  for (int found = 0, tries = 0; found < 2 && tries < 200; ++tries) {
    cfy::CodeParams cp = make_code(random_choice(env.rng, env.rng.range(5, 7), 6, 0), env.rng);
    int             n  = 1 << cp.n_log2;
    for (int i = n - 2; i >= 0 && !cp.frozen[n - 1]; --i) {
      if (!cp.frozen[i]) continue;
      cp.frozen[i]     = 0;
      cp.frozen[n - 1] = 1;
    }
    CandSpec cand = make_candidate(cp, 0.0, env.rng);
    cand.llr      = noise_only(cp.e, env.rng);
    JobParams       params = job_params(env.rng.range(0, 3), 1 + found, 2, cp);
    cfy::Trace      trace;
    auto            rx = cfy::rate_recover(cp, cand.llr, nullptr);
    cfy::decode_fixed(cp, Scoreboard::list_params(params), rx.llr, &trace);
    size_t symbols = trace.symbols.size();
    if (symbols < 2) continue;
    uint32_t before = trace.symbols[symbols - 2].offset;
    uint32_t last   = trace.symbols[symbols - 1].offset;
    if (last <= before || before == 0) continue;
    DecJob job    = make_job({cand}, params.l_log2, params.m_log2, params.q);
    job.params.et = before;
    auto check = cfy::decode_fixed(cp, Scoreboard::list_params(job.params), rx.llr);
    if (check.status != cfy::CandStatus::EarlyTerm ||
        check.symbols != (1 << cp.n_log2) / (1 << job.params.m_log2)) {
      continue;
    }
    jobs.push_back(job);
    ++found;
  }
  RunStats stats = run_decode(env, jobs, 3);
  check_counters(env);
  print_rate("symbol_sweep", stats);
  env.sb.require_cover({"L1 M2 q1", "L8 M4 q16", "L8 M4 q1", "early termination, last symbol"});
}

// ============================================================================
// Blind search
// ============================================================================

TB_TEST(blind_search) {
  bring_up(env);
  set_latency(env, 8, 8);
  env.set_backpressure(5);
  env.llr.gap_percent = 0;
  int lists = options.large ? 20 : 1;
  if (options.frames > 0) lists = options.frames;

  uint64_t worst = 0;
  for (int list = 0; list < lists; ++list) {
    std::vector<int>      valid = {env.rng.range(0, 9), env.rng.range(10, 20), env.rng.range(21, 31)};
    std::vector<CandSpec> cands;
    for (int c = 0; c < 32; ++c) {
      CodeChoice choice;
      choice.n_log2   = env.rng.range(7, 9);
      choice.crc_len  = 24;
      choice.crc_poly = crc_poly_for(24, env.rng);
      choice.k        = env.rng.range(25, std::min(140, (1 << choice.n_log2) - 1));
      choice.mode     = cfy::RrMode::Repeat;
      choice.e        = 1 << choice.n_log2;
      choice.id       = static_cast<uint16_t>(0x1000 + 37 * c + list);
      cfy::CodeParams cp = make_code(choice, env.rng);
      bool is_valid = std::find(valid.begin(), valid.end(), c) != valid.end();
      CandSpec cand = make_candidate(cp, is_valid ? 2.0 : 0.0, env.rng);
      if (!is_valid) cand.llr = noise_only(cp.e, env.rng);
      cands.push_back(cand);
    }
    DecJob job = make_job(cands, 3, 2, 4);

    // Early-termination threshold above every valid frame's final offset
    uint32_t threshold = 0;
    for (int c : valid) {
      cfy::CodeParams cp = Scoreboard::code_params(cands[c], job.params);
      auto            rx = cfy::rate_recover(cp, cands[c].llr, nullptr);
      auto dec = cfy::decode_fixed(cp, Scoreboard::list_params(job.params), rx.llr);
      threshold = std::max(threshold, dec.offset);
    }
    job.params.et = threshold + threshold / 4 + 16;

    std::vector<DecJob> jobs = {job};
    uint64_t            early_before = env.sb.early_term_seen;
    uint64_t            pass_before  = env.sb.crc_pass_seen;
    env.fw.submit(jobs[0]);
    uint64_t doorbell = g_cycle;
    env.fw.send_packets(jobs[0]);
    finish_decode(env, jobs[0]);
    uint64_t cycles = jobs[0].done_cycle - doorbell;
    worst           = std::max(worst, cycles);
    std::printf("blind_search: list %d in %" PRIu64 " cycles (%.1f per candidate), %" PRIu64
                " passed, %" PRIu64 " stopped early\n",
                list, cycles, cycles / 32.0, env.sb.crc_pass_seen - pass_before,
                env.sb.early_term_seen - early_before);
    for (int c : valid) {
      auto got = env.sb.read_payload(jobs[0].cands[c].result_addr,
                                     static_cast<int>(jobs[0].cands[c].payload.size()));
      TB_CHECK(got == jobs[0].cands[c].payload, "blind_search: valid candidate %d payload differs "
                                                "from the one sent", c);
    }
  }
  check_counters(env);
  env.sb.require_cover({"status 0", "status 2"});
  TB_CHECK(worst <= 36000, "blind_search: a list took %" PRIu64 " cycles, target 36,000", worst);
}

// ============================================================================
// Long codeword
// ============================================================================

TB_TEST(long_codeword) {
  bring_up(env);
  set_latency(env, 8, 8);
  env.set_backpressure(5);
  env.llr.gap_percent = 0;
  int frames = options.frames > 0 ? options.frames : (options.large ? 2000 : 4);

  CodeChoice choice;
  choice.n_log2   = 10;
  choice.k        = 480;
  choice.e        = 1024;
  choice.crc_len  = 32;
  choice.crc_poly = 0x1EDC6F41;
  choice.design_db = 0.0;
  cfy::CodeParams cp = make_code(choice, env.rng);
  TB_CHECK(cp.k == 480, "long_codeword: K became %d", cp.k);

  // Eb/N0 per payload bit, chosen so that about a quarter of the frames
  // fail the CRC
  const double eb_n0 = 1.35;
  double       es_n0 = eb_n0 + 10.0 * std::log10(static_cast<double>(cp.k - cp.crc_len) / 1024.0);
  std::printf("long_codeword: Eb/N0 %.2f dB per payload bit, Es/N0 %.2f dB\n", eb_n0, es_n0);

  uint64_t worst = 0, sum = 0, crc_fail = 0, digest = kFrameDigestInit;
  RunStats total;
  for (int frame = 0; frame < frames; ++frame) {
    CandSpec cand = frame_candidate(cp, es_n0, g_seed, static_cast<uint64_t>(frame));
    digest        = frame_digest(digest, cand);
    std::vector<DecJob> jobs = {make_job({cand}, 2, 2, 4)};
    RunStats            stats = run_decode(env, jobs, 1);
    const auto& packet  = env.llr.packets[jobs[0].packet_ids.front()];
    uint64_t    result  = write_response_cycle(env, jobs[0].cands[0].result_addr, packet.last_accept);
    TB_CHECK(result > packet.last_accept, "long_codeword: no result write after the last LLR");
    worst = std::max(worst, result - packet.last_accept);
    sum += result - packet.last_accept;
    uint32_t word = env.mem.read32(jobs[0].cands[0].result_addr);
    if (get(word, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandCrcFail) ++crc_fail;
    total.candidates += stats.candidates;
    total.cycles += stats.cycles;
  }
  std::printf("long_codeword: %d frames at Eb/N0 %.2f dB, %" PRIu64 " failed the CRC, worst %" PRIu64
              " and mean %.1f cycles from the last LLR to the result, target 2,000\n",
              frames, eb_n0, crc_fail, worst, static_cast<double>(sum) / frames);
  std::printf("long_codeword: frame digest %016" PRIx64 "\n", digest);
  print_rate("long_codeword", total);
  check_counters(env);
  TB_CHECK(worst <= 2000, "long_codeword: %" PRIu64 " cycles from the last LLR to the result, target 2,000",
           worst);
  if (frames >= 100) {
    TB_CHECK(crc_fail * 20 >= static_cast<uint64_t>(frames) && crc_fail * 20 <= 19ULL * frames,
             "long_codeword: %" PRIu64 " of %d frames failed the CRC, outside 5%% to 95%%", crc_fail,
             frames);
  }
}

// ============================================================================
// Soft combining
// ============================================================================

TB_TEST(soft_combine) {
  bring_up(env);
  // Slow write responses and a fast read path, so a combining read issued
  // ahead of the earlier write-back's response would see old data
  env.mem.config.read_latency_min  = 1;
  env.mem.config.read_latency_max  = 2;
  env.mem.config.write_latency_min = 60;
  env.mem.config.write_latency_max = 200;
  env.set_backpressure(10);

  int rounds = options.large ? 24 : 3;
  for (int round = 0; round < rounds; ++round) {
    CodeChoice choice = random_choice(env.rng, env.rng.range(6, 10), 16);
    choice.mode       = round % 2 ? cfy::RrMode::Repeat : cfy::RrMode::Puncture;
    choice.e          = round % 2 ? (1 << choice.n_log2) * 2 : (1 << choice.n_log2) - 11;
    choice.llr_shift  = 1;
    cfy::CodeParams cp   = make_code(choice, env.rng);
    uint64_t        comb = env.fw.alloc(2ULL << cp.n_log2, 16);

    // Stale buffer contents, which the first reception overwrites
    for (int i = 0; i < (1 << cp.n_log2); ++i) {
      int16_t value = static_cast<int16_t>(env.rng.range(-600, 600));
      uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
      env.mem.write_bytes(comb + 2ULL * i, bytes, 2);
    }
    env.sb.comb_state.erase(comb);

    CandSpec first   = make_candidate(cp, -2.0, env.rng);
    first.comb_addr  = comb;
    first.comb_read  = round % 3 == 2;
    first.comb_write = true;
    CandSpec second  = first;
    second.llr       = channel(cfy::encode(cp, first.payload), -2.0, 2.0, env.rng);
    second.comb_read = true;
    second.comb_write = true;
    second.result_addr = 0;

    std::vector<DecJob> jobs = {make_job({first}, 2, 1, 4), make_job({second}, 2, 1, 4)};
    run_decode(env, jobs, 2);
  }

  // Short packet and abort: the buffer keeps its contents and the record
  // says it was not updated
  for (int variant = 0; variant < 2; ++variant) {
    CodeChoice      choice = random_choice(env.rng, 8, 6);
    cfy::CodeParams cp     = make_code(choice, env.rng);
    CandSpec        cand   = make_candidate(cp, 2.0, env.rng);
    cand.comb_write        = true;
    cand.comb_addr         = env.fw.alloc(2ULL << cp.n_log2, 16);
    std::vector<uint8_t> before(2ULL << cp.n_log2);
    for (auto& byte : before) byte = static_cast<uint8_t>(env.rng.bits(8));
    env.mem.write_bytes(cand.comb_addr, before.data(), before.size());
    env.sb.comb_state.erase(cand.comb_addr);
    DecJob job = make_job({cand}, 1, 1, 2);
    if (variant == 0) {
      job.cands[0].expect_status = kCandLength;
      env.fw.submit(job);
      auto beats = env.llr.make_packet(job.cands[0].llr, true, job.tag);
      beats.pop_back();
      beats.back().last = true;
      env.llr.push(beats);
      finish_decode(env, job);
    } else {
      // Queued behind a long job and aborted before it starts
      CodeChoice long_choice = random_choice(env.rng, 10, 6);
      long_choice.mode       = cfy::RrMode::Repeat;
      long_choice.e          = 1024;
      cfy::CodeParams long_cp = make_code(long_choice, env.rng);
      DecJob front = make_job({make_candidate(long_cp, 1.0, env.rng), make_candidate(long_cp, 1.0, env.rng)},
                              3, 2, 16);
      env.fw.submit(front);
      env.fw.submit(job);
      env.fw.write(CFY_REG_ABORT, job.slot);
      env.fw.send_packets(front);
      env.fw.send_packets(job);
      job.expect_job_status      = kJobAborted;
      job.cands[0].expect_status = kCandAborted;
      finish_decode(env, front);
      finish_decode(env, job);
    }
    std::vector<uint8_t> after(before.size());
    env.mem.read_bytes(cand.comb_addr, after.data(), after.size());
    TB_CHECK(after == before, "soft_combine: %s candidate changed its combining buffer",
             variant == 0 ? "short-packet" : "aborted");
  }

  // Write-back failure
  CodeChoice choice = random_choice(env.rng, 7, 6);
  cfy::CodeParams cp = make_code(choice, env.rng);
  CandSpec cand      = make_candidate(cp, 100.0, env.rng);
  cand.comb_write    = true;
  cand.comb_addr     = env.fw.alloc(256, 16);
  cand.expect_status = kCandBusError;
  AxiErrorRange error;
  error.low  = cand.comb_addr;
  error.high = cand.comb_addr + 256;
  error.read = false;
  env.mem.add_error(error);
  std::vector<DecJob> jobs = {make_job({cand}, 1, 0, 2),
                              make_job({make_candidate(cp, 100.0, env.rng)}, 1, 0, 2)};
  run_decode(env, jobs, 2);
  env.mem.clear_errors();
  check_counters(env);
  env.sb.require_cover({"combining read", "combining write-back", "status 4", "status 5", "status 7"});
}

// ============================================================================
// Defaults captured at fetch
// ============================================================================

TB_TEST(defaults) {
  bring_up(env);
  int rounds = options.large ? 16 : 3;
  int kept   = 0;
  for (int round = 0; round < rounds; ++round) {
    JobParams before;
    before.l_log2   = 1;
    before.m_log2   = 1;
    before.q        = 2;
    before.crc_len  = 16;
    before.crc_poly = 0x1021;
    before.crc_init = 0xFFFF;
    before.et       = 0;
    env.fw.write_defaults(before, Firmware::kDefList | Firmware::kDefCrc | Firmware::kDefEt);

    // A long job in front keeps the second one queued
    CodeChoice long_choice = random_choice(env.rng, 10, 16);
    long_choice.mode       = cfy::RrMode::Repeat;
    long_choice.e          = 1024;
    long_choice.crc_poly   = 0x1021;
    long_choice.crc_init   = 0xFFFF;
    std::vector<CandSpec> long_cands;
    for (int c = 0; c < 4; ++c) {
      long_cands.push_back(make_candidate(make_code(long_choice, env.rng), 1.0, env.rng));
    }
    DecJob front = make_job(long_cands, 3, 2, 16);

    CodeChoice choice = random_choice(env.rng, 7, 16);
    choice.crc_poly   = 0x1021;
    choice.crc_init   = 0xFFFF;
    cfy::CodeParams cp = make_code(choice, env.rng);
    DecJob queued      = make_job({make_candidate(cp, 1.0, env.rng)}, 0, 0, 1);
    queued.use_def_list = true;
    queued.use_def_crc  = true;
    queued.use_def_et   = true;

    env.fw.submit(front);
    env.fw.submit(queued);
    env.fw.send_packets(front);
    env.fw.send_packets(queued);

    // New defaults. DEC_FETCH read before and after the write tells which
    // values the queued job captured. A change in between leaves it open, and
    // the round is only checked for completion.
    JobParams after = before;
    after.l_log2    = 2;
    after.m_log2    = 2;
    after.q         = 3;
    after.et        = 1;
    int  slot_after = (queued.slot + 1) & (env.fw.dec.size() - 1);
    auto fetched    = [&](uint32_t fetch) {
      return static_cast<int>(fetch & 0x3F) == slot_after;
    };
    env.ticks(env.rng.range(0, 400));
    bool fetched_before = fetched(env.fw.read(CFY_REG_DEC_FETCH));
    env.fw.write_defaults(after, Firmware::kDefList | Firmware::kDefEt);
    bool fetched_after = fetched(env.fw.read(CFY_REG_DEC_FETCH));

    finish_decode(env, front);
    env.fw.wait_decode(queued, kJobLimit);
    bool use_after = !fetched_after;
    if (fetched_before != fetched_after) {
      // The fetch met the write, and either set of defaults is allowed. The
      // early-termination status tells which one the block captured.
      use_after = get(env.mem.read32(queued.cands[0].result_addr), CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB) == kCandEarlyTerm;
    }
    if (use_after) {
      queued.effective.l_log2 = after.l_log2;
      queued.effective.m_log2 = after.m_log2;
      queued.effective.q      = after.q;
      queued.effective.et     = after.et;
    }
    if (!use_after) ++kept;
    std::printf("defaults: round %d, queued job fetched %s the write%s\n", round,
                use_after ? "after" : "before",
                fetched_before != fetched_after ? " (fetch met the write)" : "");
    finish_decode(env, queued);

    // A job queued after the write takes the new values
    DecJob later       = make_job({make_candidate(cp, 1.0, env.rng)}, 0, 0, 1);
    later.use_def_list = true;
    later.use_def_crc  = true;
    later.use_def_et   = true;
    env.fw.submit(later);
    env.fw.send_packets(later);
    finish_decode(env, later);
  }
  check_counters(env);
  TB_CHECK(kept > 0, "defaults: no queued job was fetched before the write");
}

}  // namespace tb
