// ============================================================================
// tests_coverage.cpp : shell corners, LLR saturation and early aborts
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <cstdlib>

#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kCauseAbortMissed = 1u << CFY_IRQ_ABORT_MISSED_LSB;
constexpr uint16_t kUnmapped         = 0x07C;

cfy::CodeParams code_at(Rng& rng, int n_log2, int k, int e, cfy::RrMode mode, int crc_len,
                        uint32_t crc_init = 0) {
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.k          = k;
  choice.e          = e;
  choice.mode       = mode;
  choice.crc_len    = crc_len;
  choice.crc_poly   = crc_poly_for(crc_len, rng);
  choice.crc_init   = crc_len ? crc_init & static_cast<uint32_t>((1ULL << crc_len) - 1) : 0;
  choice.id         = static_cast<uint16_t>(rng.bits(16));
  choice.random_map = true;
  return make_code(choice, rng);
}

EncJob enc_job(Rng& rng, int n_log2) {
  int    n = 1 << n_log2;
  EncJob job;
  job.cp        = code_at(rng, n_log2, rng.range(7, n), n * rng.range(1, 4), cfy::RrMode::Repeat, 6);
  job.payload   = random_bits(rng, job.cp.k - job.cp.crc_len);
  job.sent_bits = job.payload;
  return job;
}

// Wait for a submitted encode job and check it with its code packet
void finish_encode(Env& env, EncJob& job) {
  env.fw.wait_encode(job, kJobLimit);
  if (job.expect_job_status == kJobOk) {
    env.wait_until([&] { return !env.enc_out.packets.empty(); }, 200000, "encoder output packet");
  }
  const std::vector<EncBeat>* packet =
      env.enc_out.packets.empty() ? nullptr : &env.enc_out.packets.front();
  env.sb.check_encode(job, enc_slot_addr(env, job), packet);
  if (packet) env.enc_out.packets.pop_front();
}

DecJob dec_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

}  // namespace

// ============================================================================
// Register map and both rings at once
// ============================================================================

TB_TEST(shell_corners) {
  bring_up(env);

  // Unmapped offset: PSLVERR, zero read data, no effect
  uint32_t def_et = env.fw.read(CFY_REG_DEF_ET);
  uint32_t data   = env.fw.read(kUnmapped, true);
  TB_CHECK(data == 0, "read of unmapped 0x%03x returned 0x%08x", kUnmapped, data);
  env.fw.write(kUnmapped, 0xFFFFFFFFu, 0xF, true);
  TB_CHECK(env.fw.read(CFY_REG_DEF_ET) == def_et, "write of unmapped 0x%03x changed DEF_ET",
           kUnmapped);

  // Ring sizes outside 1 to 6, written with both rings disabled and empty:
  // PSLVERR, and the size is kept
  uint32_t ctrl = env.fw.read(CFY_REG_CTRL);
  env.fw.write(CFY_REG_CTRL, ctrl & ~(CFY_CTRL_DEC_ENABLE_MASK | CFY_CTRL_ENC_ENABLE_MASK));
  for (uint16_t reg : {CFY_REG_DEC_SIZE, CFY_REG_ENC_SIZE}) {
    uint32_t before = env.fw.read(reg) & CFY_DEC_SIZE_LOG2_MASK;
    for (uint32_t size : {0u, 7u}) {
      env.fw.write(reg, size, 0xF, true);
      uint32_t got = env.fw.read(reg) & CFY_DEC_SIZE_LOG2_MASK;
      TB_CHECK(got == before, "size register 0x%03x reads %u after a write of %u, expected %u",
               reg, got, size, before);
    }
  }
  env.fw.setup_decode(kDecRingBase, 4);
  env.fw.setup_encode(kEncRingBase, 4);

  // Encode descriptor read error, then an exact job
  {
    EncJob        failing = enc_job(env.rng, 7);
    uint64_t      slot    = env.fw.enc.base + 64ULL * env.fw.enc.tail;
    AxiErrorRange error;
    error.low                 = slot;
    error.high                = slot + 48;
    error.write               = false;
    error.count               = 1;
    failing.expect_job_status = kJobDescBus;
    env.mem.add_error(error);
    env.fw.submit(failing);
    finish_encode(env, failing);
    env.mem.clear_errors();
    EncJob next = enc_job(env.rng, 8);
    env.fw.submit(next);
    finish_encode(env, next);
  }

  // The encode descriptor error counts in CNT_ERRORS, then every counter
  // is cleared
  check_counters(env);
  for (uint16_t reg = CFY_REG_CNT_DECODED; reg <= CFY_REG_CNT_ERRORS; reg += 4) {
    env.fw.write(reg, 0);
    TB_CHECK(env.fw.read(reg) == 0, "counter 0x%03x not cleared by a write", reg);
  }
  env.sb.expected = Counters();

  // Decode and encode rings busy together, so that both fetchers meet on
  // the read port, with encode jobs queued behind a stalled output
  for (int round = 0; round < 3; ++round) {
    env.set_backpressure(round == 0 ? 20 : 60);
    std::vector<EncJob> encodes;
    for (int n_log2 = 5; n_log2 <= 10; ++n_log2) encodes.push_back(enc_job(env.rng, n_log2));
    std::vector<DecJob> decodes;
    for (int j = 0; j < 3; ++j) {
      uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
      std::vector<CandSpec> cands;
      for (int c = 0; c < 3; ++c) {
        int n_log2 = env.rng.range(8, 10);
        int n      = 1 << n_log2;
        cands.push_back(make_candidate(
            code_at(env.rng, n_log2, n / 2, n, cfy::RrMode::Repeat, 11, init), 2.0, env.rng));
      }
      decodes.push_back(dec_job(cands, 1, 1, 2));
    }
    for (auto& job : encodes) env.fw.submit(job, false);
    env.fw.doorbell_encode();
    run_decode(env, decodes, 3);
    for (auto& job : encodes) finish_encode(env, job);
  }
  check_counters(env);

  // Ring state once both rings are idle
  env.ticks(100);
  uint32_t status = env.fw.read(CFY_REG_STATUS);
  TB_CHECK(status == 0, "STATUS 0x%08x with both rings idle", status);
  uint32_t dec_seq   = env.fw.read(CFY_REG_DEC_SEQ) & 0xFFu;
  uint32_t enc_seq   = env.fw.read(CFY_REG_ENC_SEQ) & 0xFFu;
  uint32_t enc_fetch = env.fw.read(CFY_REG_ENC_FETCH) & CFY_ENC_FETCH_INDEX_MASK;
  TB_CHECK(dec_seq == (env.fw.dec.fetched & 0xFFu), "DEC_SEQ %u, expected %u", dec_seq,
           env.fw.dec.fetched & 0xFFu);
  TB_CHECK(enc_seq == (env.fw.enc.fetched & 0xFFu), "ENC_SEQ %u, expected %u", enc_seq,
           env.fw.enc.fetched & 0xFFu);
  TB_CHECK(enc_fetch == static_cast<uint32_t>(env.fw.enc.tail), "ENC_FETCH %u, expected %d",
           enc_fetch, env.fw.enc.tail);
}

// ============================================================================
// Rate recovery past the LLR range
// ============================================================================

TB_TEST(llr_saturation) {
  bring_up(env);
  env.set_backpressure(10);

  // Full-scale LLRs repeated up to E = 8,192 drive the accumulators to both
  // limits, and every shift then clamps the channel LLR
  std::vector<DecJob> jobs;
  for (int n_log2 = 5; n_log2 <= 10; ++n_log2) {
    int                   n    = 1 << n_log2;
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int shift = 0; shift <= 3; shift += 3) {
      CodeChoice choice;
      choice.n_log2     = n_log2;
      choice.k          = n / 2;
      choice.e          = 8192;
      choice.mode       = cfy::RrMode::Repeat;
      choice.llr_shift  = shift;
      choice.crc_len    = 6;
      choice.crc_poly   = crc_poly_for(6, env.rng);
      choice.crc_init   = init & 0x3F;
      choice.id         = static_cast<uint16_t>(env.rng.bits(16));
      choice.random_map = env.rng.chance(50);
      CandSpec cand     = make_candidate(make_code(choice, env.rng), 100.0, env.rng);
      for (int& llr : cand.llr) llr = llr < 0 ? -128 : 127;
      cands.push_back(cand);
    }
    jobs.push_back(dec_job(cands, 2, 1, 4));
  }

  // Combining buffers holding any 16-bit value start the accumulators
  // clamped, in every recovery mode
  const cfy::RrMode modes[] = {cfy::RrMode::Repeat, cfy::RrMode::Puncture, cfy::RrMode::Shorten};
  for (int m = 0; m < 3; ++m) {
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int c = 0; c < 2; ++c) {
      int      e    = modes[m] == cfy::RrMode::Repeat ? 160 : 112;
      CandSpec cand = make_candidate(code_at(env.rng, 7, 40, e, modes[m], 6, init), 2.0, env.rng);
      cand.comb_read  = true;
      cand.comb_write = c == 0;
      cand.comb_addr  = env.fw.alloc(256, 16);
      std::vector<uint8_t> bytes(256);
      for (auto& byte : bytes) byte = static_cast<uint8_t>(env.rng.bits(8));
      env.mem.write_bytes(cand.comb_addr, bytes.data(), bytes.size());
      cands.push_back(cand);
    }
    jobs.push_back(dec_job(cands, 1, 0, 2));
  }
  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("llr_saturation", stats);
}

// ============================================================================
// Aborts while tables and combining buffers load
// ============================================================================

TB_TEST(abort_sweep) {
  bring_up(env);
  env.set_backpressure(0);
  env.llr.gap_percent = 0;

  // Each job fetches its own tables and reads a zeroed combining buffer, and
  // the abort is written at a growing delay after the doorbell
  int step          = options.large ? 1 : 6;
  int aborted_runs  = 0;
  int missed_runs   = 0;
  for (int delay = 0; delay <= 240; delay += step) {
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> cands;
    for (int c = 0; c < 2; ++c) {
      cfy::CodeParams cp   = code_at(env.rng, 10, 512, 1024, cfy::RrMode::Repeat, 16, init);
      CandSpec        cand = make_candidate(cp, 100.0, env.rng);
      cand.comb_read       = true;
      cand.comb_addr       = env.fw.alloc(2048, 16);
      env.mem.fill(cand.comb_addr, 2048, 0);
      cands.push_back(cand);
    }
    std::vector<DecJob> jobs = {dec_job(cands, 1, 1, 2),
                                dec_job({make_candidate(code_at(env.rng, 7, 64, 128,
                                                                cfy::RrMode::Repeat, 6, init),
                                                        100.0, env.rng)},
                                        0, 0, 1)};
    env.fw.causes_seen = 0;
    for (auto& job : jobs) env.fw.submit(job);
    for (auto& job : jobs) env.fw.send_packets(job);
    env.ticks(static_cast<uint64_t>(delay));
    env.fw.write(CFY_REG_ABORT, jobs[0].slot);
    env.fw.wait_decode(jobs[1], kJobLimit);
    uint32_t status = get(env.mem.read32(dec_slot_addr(env, jobs[0]) + CFY_JOB_STATUS_OFS),
                          CFY_JSW_STATUS_MASK, CFY_JSW_STATUS_LSB);
    bool     missed = (env.fw.causes_seen & kCauseAbortMissed) != 0;
    if (status == kJobAborted) {
      jobs[0].expect_job_status = kJobAborted;
      jobs[0].abort_race        = true;
      ++aborted_runs;
      TB_CHECK(!missed, "abort after %d cycles aborted the job and was also reported missed", delay);
    } else {
      ++missed_runs;
      TB_CHECK(missed, "abort after %d cycles: job completed (status %u) without abort-missed", delay,
               status);
    }
    for (auto& job : jobs) finish_decode(env, job);
  }
  std::printf("abort_sweep: %d aborted and %d missed outcomes\n", aborted_runs, missed_runs);
  TB_CHECK(aborted_runs > 0, "abort_sweep: no abort took effect");

  // A job queued behind a long decode, aborted while its tables and
  // combining buffer load ahead of its turn. It cannot complete first.
  env.set_backpressure(20);
  env.llr.gap_percent = 10;
  for (int delay = 0; delay <= 600; delay += options.large ? 5 : 40) {
    uint32_t              init = static_cast<uint32_t>(env.rng.bits(32));
    std::vector<CandSpec> first, second;
    for (int c = 0; c < 2; ++c) {
      first.push_back(make_candidate(code_at(env.rng, 10, 500, 1024, cfy::RrMode::Repeat, 16, init),
                                     1.0, env.rng));
      CandSpec cand  = make_candidate(code_at(env.rng, 9, 256, 384, cfy::RrMode::Puncture, 16, init),
                                      100.0, env.rng);
      cand.comb_read = true;
      cand.comb_addr = env.fw.alloc(1024, 16);
      env.mem.fill(cand.comb_addr, 1024, 0);
      second.push_back(cand);
    }
    std::vector<DecJob> jobs = {dec_job(first, 3, 2, 16), dec_job(second, 1, 0, 2)};
    for (auto& job : jobs) env.fw.submit(job);
    for (auto& job : jobs) env.fw.send_packets(job);
    env.ticks(static_cast<uint64_t>(delay));
    env.fw.write(CFY_REG_ABORT, jobs[1].slot);
    jobs[1].expect_job_status = kJobAborted;
    jobs[1].abort_race        = true;
    for (auto& job : jobs) finish_decode(env, job);
  }
  check_counters(env);
}

}  // namespace tb
