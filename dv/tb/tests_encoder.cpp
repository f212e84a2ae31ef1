// ============================================================================
// tests_encoder.cpp : transmit encoder against the model
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

EncJob random_enc_job(Rng& rng, int n_log2, bool decodable = false) {
  const int crcs[] = {0, 6, 11, 16, 24, 32};
  int        n      = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2     = n_log2;
  // Decoded back, short codes keep short CRCs so that K fits in E / 2
  int        longest = n_log2 == 5 ? 4 : 5;
  if (decodable) longest = n_log2 <= 6 ? 1 : (n_log2 == 7 ? 3 : 5);
  choice.crc_len    = crcs[rng.range(0, longest)];
  choice.crc_poly   = crc_poly_for(choice.crc_len, rng);
  choice.crc_init   = choice.crc_len ? static_cast<uint32_t>(rng.bits(choice.crc_len)) : 0;
  choice.id         = static_cast<uint16_t>(rng.bits(16));
  choice.k          = rng.range(choice.crc_len + 1, n);
  choice.random_map = rng.chance(50);
  switch (rng.below(3)) {
    case 0:
      choice.mode = cfy::RrMode::Repeat;
      choice.e    = std::min(8192, n * rng.range(1, 8) + static_cast<int>(rng.below(n)));
      break;
    case 1:
      choice.mode = cfy::RrMode::Puncture;
      choice.e    = rng.range(std::max(1, n / 2), n);
      break;
    default:
      choice.mode = cfy::RrMode::Shorten;
      choice.e    = rng.range(n * 3 / 4, n);
      break;
  }
  // Decoded back without noise, the code rate stays at or below one half
  if (decodable) choice.k = std::max(choice.crc_len + 1, std::min(choice.k, choice.e / 2));
  EncJob job;
  job.cp        = make_code(choice, rng);
  job.payload   = random_bits(rng, job.cp.k - job.cp.crc_len);
  job.sent_bits = job.payload;
  return job;
}

// Run one encode job and check it, returning the code bits it sent
std::vector<uint8_t> run_encode(Env& env, EncJob& job) {
  env.fw.submit(job);
  env.fw.wait_encode(job, kJobLimit);
  // The interface does not order the status word against the last code
  // beat, so an expected packet is waited for.
  if (job.expect_job_status == kJobOk) {
    env.wait_until([&] { return !env.enc_out.packets.empty(); }, 200000, "encoder output packet");
  }
  job.done_cycle = write_response_cycle(env, enc_slot_addr(env, job) + CFY_JOB_STATUS_OFS, job.submit_cycle);
  const std::vector<EncBeat>* packet =
      env.enc_out.packets.empty() ? nullptr : &env.enc_out.packets.front();
  env.sb.check_encode(job, enc_slot_addr(env, job), packet);
  std::vector<uint8_t> bits;
  if (packet) {
    for (int e = 0; e < job.cp.e; ++e) bits.push_back(((*packet)[e / 64].data >> (e % 64)) & 1);
    env.enc_out.packets.pop_front();
  }
  return bits;
}

}  // namespace

TB_TEST(encoder) {
  bring_up(env);
  env.set_backpressure(30);
  int jobs = options.large ? 300 : 14;

  // Sweep, and every third job decoded back noiselessly
  uint64_t cycles = 0;
  for (int j = 0; j < jobs; ++j) {
    EncJob               job  = random_enc_job(env.rng, 5 + j % 6, j % 3 == 0);
    std::vector<uint8_t> bits = run_encode(env, job);
    cycles += job.done_cycle - job.submit_cycle;
    if (j % 3 != 0) continue;

    CandSpec cand;
    cand.cp      = job.cp;
    cand.payload = job.payload;
    for (uint8_t bit : bits) cand.llr.push_back((bit ? -1 : 1) * env.rng.range(20, 100));
    DecJob dec;
    dec.cands                = {cand};
    dec.params               = job_params(env.rng.range(0, 3), env.rng.range(0, 2), 1, job.cp);
    dec.params.q             = env.rng.range(1, 1 << (1 << dec.params.m_log2));
    std::vector<DecJob> list = {dec};
    run_decode(env, list, 1);
    auto got = env.sb.read_payload(list[0].cands[0].result_addr,
                                   static_cast<int>(job.payload.size()));
    TB_CHECK(got == job.payload, "encoder: job %d decoded back to a different payload", j);
  }
  std::printf("encoder: %d jobs, %.1f cycles per job from doorbell to status word\n", jobs,
              static_cast<double>(cycles) / jobs);

  // Table read error, then a malformed table: the packet is consumed and the
  // next job encodes its own payload
  for (int variant = 0; variant < 2; ++variant) {
    EncJob failing = random_enc_job(env.rng, 7);
    failing.expect_job_status = kJobEncTable;
    failing.frozen_addr       = env.fw.alloc(128, 16);
    AxiErrorRange error;
    if (variant == 0) {
      error.low   = failing.frozen_addr;
      error.high  = error.low + 16;
      error.write = false;
      env.mem.add_error(error);
    } else {
      for (auto& bit : failing.cp.frozen) {
        if (!bit) {
          bit = 1;
          break;
        }
      }
    }
    run_encode(env, failing);
    env.mem.clear_errors();
    EncJob next = random_enc_job(env.rng, 8);
    run_encode(env, next);
  }

  // Length is checked in whole bytes. A packet one byte short and one a
  // byte long give ENC_LENGTH, and one whose final byte carries set bits
  // past K - c encodes its K - c bits. Each is followed by an exact job.
  for (int variant = 0; variant < 3; ++variant) {
    EncJob wrong = random_enc_job(env.rng, 6);
    for (int tries = 0; tries < 100; ++tries) {
      int bits = static_cast<int>(wrong.payload.size());
      if (bits > 8 && (variant < 2 || bits % 8 != 0)) break;
      wrong = random_enc_job(env.rng, 6);
    }
    int bits = static_cast<int>(wrong.payload.size());
    TB_CHECK(bits > 8 && (variant < 2 || bits % 8 != 0), "encoder: no payload length for case %d",
             variant);
    if (variant == 0) {
      wrong.sent_bits.resize(bits - 8);
      wrong.expect_job_status = kJobEncLength;
    } else if (variant == 1) {
      for (int i = 0; i < 8; ++i) wrong.sent_bits.push_back(static_cast<uint8_t>(env.rng.bits(1)));
      wrong.expect_job_status = kJobEncLength;
    } else {
      while (wrong.sent_bits.size() % 8 != 0) wrong.sent_bits.push_back(1);
    }
    run_encode(env, wrong);
    if (variant == 2) ++env.sb.cover["encoder pad bits set"];
    EncJob next = random_enc_job(env.rng, 9);
    run_encode(env, next);
  }
  check_counters(env);
  env.sb.require_cover({"job status 0", "job status 6", "job status 7", "encode mode 0",
                        "encode mode 1", "encode mode 2", "encoder pad bits set"});
}

}  // namespace tb
