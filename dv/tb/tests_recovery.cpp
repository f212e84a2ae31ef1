// ============================================================================
// tests_recovery.cpp : errors, stream framing, abort and reset
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kCauseJobError    = 1u << CFY_IRQ_JOB_ERROR_LSB;
constexpr uint32_t kCauseResultError = 1u << CFY_IRQ_RESULT_ERROR_LSB;
constexpr uint32_t kCauseStatusError = 1u << CFY_IRQ_STATUS_ERROR_LSB;
constexpr uint32_t kCauseAbortMissed = 1u << CFY_IRQ_ABORT_MISSED_LSB;

cfy::CodeParams small_code(Rng& rng, int n_log2 = 7, int e = 0,
                           cfy::RrMode mode = cfy::RrMode::Repeat) {
  CodeChoice choice;
  choice.n_log2   = n_log2;
  choice.k        = (1 << n_log2) / 2;
  choice.e        = e ? e : (1 << n_log2);
  choice.mode     = mode;
  choice.crc_len  = 6;
  choice.crc_poly = crc_poly_for(6, rng);
  choice.id       = static_cast<uint16_t>(rng.bits(16));
  return make_code(choice, rng);
}

DecJob small_job(Rng& rng, int candidates, double snr = 2.0) {
  cfy::CodeParams       cp = small_code(rng);
  std::vector<CandSpec> cands;
  for (int c = 0; c < candidates; ++c) cands.push_back(make_candidate(cp, snr, rng));
  DecJob job;
  job.cands  = cands;
  job.params = job_params(1, 0, 2, cp);
  return job;
}

// A job that keeps the core busy for a while
DecJob long_job(Rng& rng, int candidates) {
  CodeChoice choice;
  choice.n_log2   = 10;
  choice.k        = 500;
  choice.e        = 1024;
  choice.crc_len  = 16;
  choice.crc_poly = 0x1021;
  cfy::CodeParams       cp = make_code(choice, rng);
  std::vector<CandSpec> cands;
  for (int c = 0; c < candidates; ++c) cands.push_back(make_candidate(cp, 1.0, rng));
  DecJob job;
  job.cands  = cands;
  job.params = job_params(3, 2, 16, cp);
  return job;
}

// Faulty job followed by an exact one
void with_next(Env& env, DecJob& faulty, uint32_t cause) {
  env.fw.causes_seen = 0;
  std::vector<DecJob> jobs = {faulty, small_job(env.rng, 2)};
  run_decode(env, jobs, 2);
  TB_CHECK((env.fw.causes_seen & cause) == cause, "interrupt causes 0x%02x lack 0x%02x",
           env.fw.causes_seen, cause);
  faulty = jobs[0];
}

}  // namespace

// ============================================================================
// Error outcomes
// ============================================================================

TB_TEST(errors) {
  bring_up(env);
  env.set_backpressure(20);
  int repeats = options.large ? 6 : 1;

  for (int repeat = 0; repeat < repeats; ++repeat) {
    // Malformed descriptors
    for (int variant = 0; variant < 6; ++variant) {
      DecJob job            = small_job(env.rng, 2);
      job.expect_job_status = kJobDescFormat;
      switch (variant) {
        case 0: job.count_override = 0; break;
        case 1: job.params.m_log2 = 3; break;
        case 2: job.params.q = 0; break;
        case 3: job.params.m_log2 = 1; job.params.q = 5; break;
        case 4: job.params.crc_len = 33; break;
        default: job.list_addr = env.fw.alloc(256, 64) + 8; break;
      }
      with_next(env, job, kCauseJobError);
    }

    // Malformed candidates among good ones
    {
      DecJob job = small_job(env.rng, 10);
      int    n   = 1 << job.cands[0].cp.n_log2;
      job.cands[1].cp.k = n + 1;
      job.cands[2].cp.map[5] = job.cands[2].cp.map[6];
      for (int i = 0; i < n; ++i) {
        if (job.cands[3].cp.frozen[i]) {
          job.cands[3].cp.frozen[i] = 0;
          break;
        }
      }
      job.cands[4].frozen_addr = (1ULL << 40) | env.fw.alloc(128, 16);
      job.cands[5].cp.mode     = static_cast<cfy::RrMode>(3);
      job.cands[6].cp.e        = n - 1;
      job.cands[6].llr.resize(n - 1);
      job.cands[7].cp.n_log2   = 11;
      job.cands[8].cp.e        = 8193;
      job.cands[8].llr.resize(8193, 5);
      for (int c = 1; c <= 8; ++c) {
        TB_CHECK(!Scoreboard::entry_error(job.cands[c], job.params).empty(),
                 "errors: candidate %d meant to be malformed passes the checks", c);
      }
      with_next(env, job, 0);
    }

    // Descriptor read error
    {
      DecJob        job = small_job(env.rng, 2);
      uint64_t      slot = env.fw.dec.base + 64ULL * env.fw.dec.tail;
      AxiErrorRange error;
      error.low             = slot;
      error.high            = slot + 48;
      error.write           = false;
      error.count           = 1;
      error.resp            = repeat % 2 ? 3 : 2;
      job.expect_job_status = kJobDescBus;
      env.mem.add_error(error);
      with_next(env, job, kCauseJobError);
      env.mem.clear_errors();
    }

    // Candidate list read error on entry 1 of 3. Candidate 0 is decoded,
    // candidate 1 consumes its packet without a record and candidate 2 is
    // dropped. The demapper sends all three packets, as it cannot know of
    // the error, and the next job must be exact.
    {
      DecJob job    = small_job(env.rng, 3, 100.0);
      job.list_addr = env.fw.alloc(64 * 3, 64);
      AxiErrorRange error;
      error.low             = job.list_addr + 64;
      error.high            = job.list_addr + 128;
      error.write           = false;
      error.resp            = 2;
      job.expect_job_status = kJobListBus;
      job.entries_read      = 1;
      env.mem.add_error(error);
      with_next(env, job, kCauseJobError);
      env.mem.clear_errors();
    }

    // Table and combining read errors
    {
      DecJob job               = small_job(env.rng, 4);
      job.cands[1].frozen_addr = env.fw.alloc(128, 16);
      job.cands[2].map_addr    = env.fw.alloc(32, 16);
      job.cands[3].comb_read   = true;
      job.cands[3].comb_addr   = env.fw.alloc(256, 16);
      for (int c = 1; c <= 3; ++c) job.cands[c].expect_status = kCandBusError;
      AxiErrorRange frozen, map, comb;
      frozen.low  = job.cands[1].frozen_addr;
      frozen.high = frozen.low + 16;
      map.low     = job.cands[2].map_addr;
      map.high    = map.low + 32;
      map.resp    = 3;
      comb.low    = job.cands[3].comb_addr;
      comb.high   = comb.low + 256;
      for (auto* error : {&frozen, &map, &comb}) {
        error->write = false;
        env.mem.add_error(*error);
      }
      with_next(env, job, 0);
      env.mem.clear_errors();
    }

    // Result write error
    {
      DecJob job               = small_job(env.rng, 3, 100.0);
      job.cands[1].result_addr = env.fw.alloc(160, 16);
      job.cands[1].result_lost = true;
      AxiErrorRange error;
      error.low             = job.cands[1].result_addr;
      error.high            = error.low + 16;
      error.read            = false;
      job.expect_job_status = kJobResultBus;
      job.expect_first_fail = 1;
      env.mem.add_error(error);
      with_next(env, job, kCauseResultError | kCauseJobError);
      env.mem.clear_errors();
    }

    // Status word write error
    {
      DecJob        job  = small_job(env.rng, 2);
      int           slot = env.fw.dec.tail;
      AxiErrorRange error;
      error.low       = env.fw.dec.base + 64ULL * slot + 48;
      error.high      = error.low + 16;
      error.read      = false;
      error.count     = 1;
      job.status_lost = true;
      env.mem.add_error(error);
      with_next(env, job, kCauseStatusError);
      env.mem.clear_errors();
      uint32_t capture = env.fw.read(CFY_REG_ERR_CAPTURE);
      uint32_t expect = (1u << CFY_ERR_CAPTURE_VALID_LSB) |
                        (static_cast<uint32_t>(slot) << CFY_ERR_CAPTURE_INDEX_LSB);
      TB_CHECK(capture == expect, "ERR_CAPTURE 0x%08x, expected 0x%08x (decode ring, index %d)",
               capture, expect, slot);
      env.fw.write(CFY_REG_ERR_CAPTURE, 1u << CFY_ERR_CAPTURE_VALID_LSB);
      capture = env.fw.read(CFY_REG_ERR_CAPTURE);
      TB_CHECK(((capture >> CFY_ERR_CAPTURE_VALID_LSB) & 1) == 0,
               "ERR_CAPTURE valid stays set after W1C (0x%08x)", capture);
    }

    // Read error on the reserved bytes 48 to 63 of entry 1 of 3. Those
    // bytes are never read, so the fault must not be seen and every
    // candidate must decode.
    {
      DecJob job    = small_job(env.rng, 3, 100.0);
      job.list_addr = env.fw.alloc(64 * 3, 64);
      AxiErrorRange error;
      error.low   = job.list_addr + 64 + 48;
      error.high  = job.list_addr + 128;
      error.write = false;
      error.resp  = 3;
      env.mem.add_error(error);
      with_next(env, job, 0);
      TB_CHECK(!(env.fw.causes_seen & kCauseJobError), "errors: job error cause with a fault on reserved entry "
               "bytes only");
      TB_CHECK(env.mem.error_hits() == 0, "errors: reserved bytes 48 to 63 of a candidate entry read %d times",
               env.mem.error_hits());
      env.mem.clear_errors();
    }
  }
  check_counters(env);
  env.sb.require_cover({"status 3", "status 4", "job status 1", "job status 2", "job status 3",
                        "job status 4"});
}

// ============================================================================
// Stream framing
// ============================================================================

TB_TEST(framing) {
  bring_up(env, 2);
  env.set_backpressure(15);
  int repeats = options.large ? 8 : 1;

  for (int repeat = 0; repeat < repeats; ++repeat) {
    // Missing marker, then a stale tag: the job gets the framing status
    for (int variant = 0; variant < 2; ++variant) {
      std::vector<DecJob> jobs = {small_job(env.rng, 2), small_job(env.rng, 2)};
      env.fw.submit(jobs[0]);
      env.fw.submit(jobs[1]);
      for (auto& cand : jobs[0].cands) cand.expect_status = kCandFraming;
      for (size_t c = 0; c < jobs[0].cands.size(); ++c) {
        auto beats = env.llr.make_packet(jobs[0].cands[c].llr, c == 0 && variant == 1,
                                         static_cast<uint8_t>(jobs[0].tag - 1));
        env.llr.push(beats);
      }
      env.fw.send_packets(jobs[1]);
      finish_decode(env, jobs[0]);
      finish_decode(env, jobs[1]);
    }

    // Marked beat inside a job: the next job's packets start in the middle
    // of candidate 1's packet
    {
      std::vector<DecJob> jobs = {small_job(env.rng, 3), small_job(env.rng, 2)};
      env.fw.submit(jobs[0]);
      env.fw.submit(jobs[1]);
      env.llr.send(jobs[0].cands[0].llr, true, jobs[0].tag);
      auto partial = env.llr.make_packet(jobs[0].cands[1].llr, false, 0);
      partial.resize(3);
      env.llr.push(partial);
      jobs[0].cands[1].expect_status = kCandFraming;
      jobs[0].cands[2].expect_status = kCandFraming;
      env.fw.send_packets(jobs[1]);
      finish_decode(env, jobs[0]);
      finish_decode(env, jobs[1]);
    }

    // Short and long packets
    {
      cfy::CodeParams       cp = small_code(env.rng, 7, 100, cfy::RrMode::Puncture);
      std::vector<CandSpec> cands;
      for (int c = 0; c < 3; ++c) cands.push_back(make_candidate(cp, 2.0, env.rng));
      DecJob job;
      job.cands  = cands;
      job.params = job_params(1, 1, 2, cp);
      env.fw.submit(job);
      auto first = env.llr.make_packet(job.cands[0].llr, true, job.tag);
      first.pop_back();
      first.back().last = true;
      env.llr.push(first);
      auto second = env.llr.make_packet(job.cands[1].llr, false, 0);
      second.back().last = false;
      second.push_back(second.back());
      second.back().last = true;
      env.llr.push(second);
      env.llr.send(job.cands[2].llr, false, 0);
      job.cands[0].expect_status = kCandLength;
      job.cands[1].expect_status = kCandLength;
      finish_decode(env, job);
    }

    // Abort at the ring wrap while the job's packets are still sent
    {
      while (env.fw.dec.tail != 2) {
        std::vector<DecJob> filler = {small_job(env.rng, 1)};
        run_decode(env, filler, 1);
      }
      std::vector<DecJob> jobs = {long_job(env.rng, 3), small_job(env.rng, 2), small_job(env.rng, 2)};
      for (auto& job : jobs) env.fw.submit(job);
      TB_CHECK(jobs[1].slot == 3 && jobs[2].slot == 0, "framing: ring wrap not reached");
      env.fw.write(CFY_REG_ABORT, jobs[1].slot);
      jobs[1].expect_job_status = kJobAborted;
      jobs[1].abort_race        = true;
      for (auto& job : jobs) env.fw.send_packets(job);
      for (auto& job : jobs) finish_decode(env, job);
      std::vector<DecJob> after = {small_job(env.rng, 2)};
      run_decode(env, after, 1);
    }
  }
  check_counters(env);

  // Reset in the middle of a packet
  std::vector<DecJob> jobs = {small_job(env.rng, 2)};
  env.fw.submit(jobs[0]);
  env.fw.send_packets(jobs[0]);
  int packet = jobs[0].packet_ids[0];
  env.wait_until([&] { return env.llr.packets[packet].beats >= 3; }, 100000, "first LLR beats");
  bring_up(env, 2);
  std::vector<DecJob> next = {small_job(env.rng, 2), small_job(env.rng, 1)};
  run_decode(env, next, 2);
  check_counters(env);
  env.sb.require_cover({"status 5", "status 6", "status 7", "job status 5"});
}

// ============================================================================
// Abort
// ============================================================================

TB_TEST(abort) {
  bring_up(env);
  int repeats = options.large ? 6 : 1;

  for (int repeat = 0; repeat < repeats; ++repeat) {
    // Mid-decode while the next bank loads
    {
      env.set_backpressure(10);
      std::vector<DecJob> jobs = {long_job(env.rng, 4), small_job(env.rng, 2)};
      env.fw.causes_seen = 0;
      env.fw.submit(jobs[0]);
      env.fw.submit(jobs[1]);
      env.fw.send_packets(jobs[0]);
      env.fw.send_packets(jobs[1]);
      int loading = jobs[0].packet_ids[1];
      env.wait_until([&] { return env.llr.packets[loading].beats > 0; }, 200000,
                     "second candidate's first beat");
      env.fw.write(CFY_REG_ABORT, jobs[0].slot);
      jobs[0].expect_job_status = kJobAborted;
      jobs[0].abort_race        = true;
      finish_decode(env, jobs[0]);
      finish_decode(env, jobs[1]);
      TB_CHECK(!(env.fw.causes_seen & kCauseAbortMissed), "abort of a running job reported missed");
    }

    // Naming a queued job, and an empty slot
    {
      std::vector<DecJob> jobs = {long_job(env.rng, 2), small_job(env.rng, 1), small_job(env.rng, 2)};
      env.fw.causes_seen = 0;
      for (auto& job : jobs) env.fw.submit(job);
      env.fw.write(CFY_REG_ABORT, jobs[2].slot);
      int empty = (env.fw.dec.tail + 2) & (env.fw.dec.size() - 1);
      env.fw.write(CFY_REG_ABORT, empty);
      for (auto& job : jobs) env.fw.send_packets(job);
      jobs[2].expect_job_status = kJobAborted;
      for (auto& cand : jobs[2].cands) cand.expect_status = kCandAborted;
      for (auto& job : jobs) finish_decode(env, job);
      TB_CHECK(env.fw.causes_seen & kCauseAbortMissed, "abort of an empty slot not reported missed");
    }
  }

  // Racing completion. A dry run times the job with no random stalls, then
  // the abort is written at cycles around its completion.
  env.set_backpressure(0);
  env.llr.gap_percent                = 0;
  env.mem.config.read_latency_min    = 4;
  env.mem.config.read_latency_max    = 4;
  env.mem.config.write_latency_min   = 4;
  env.mem.config.write_latency_max   = 4;
  env.mem.config.interleave_reads    = false;
  cfy::CodeParams cp  = small_code(env.rng, 8);
  auto            make = [&] {
    DecJob job;
    job.cands  = {make_candidate(cp, 100.0, env.rng), make_candidate(cp, 100.0, env.rng)};
    job.params = job_params(1, 1, 2, cp);
    return job;
  };
  std::vector<DecJob> dry = {make(), make()};
  for (auto& job : dry) env.fw.submit(job);
  uint64_t doorbell = g_cycle;
  for (auto& job : dry) env.fw.send_packets(job);
  for (auto& job : dry) finish_decode(env, job);
  uint64_t done = dry[0].done_cycle - doorbell;

  int step = options.large ? 1 : 4;
  int missed_runs = 0, aborted_runs = 0;
  for (int offset = -48; offset <= 8; offset += step) {
    std::vector<DecJob> jobs = {make(), make()};
    env.fw.causes_seen = 0;
    for (auto& job : jobs) env.fw.submit(job);
    uint64_t start = g_cycle;
    for (auto& job : jobs) env.fw.send_packets(job);
    env.ticks(static_cast<uint64_t>(std::max<int64_t>(0, static_cast<int64_t>(done) + offset -
                                                             static_cast<int64_t>(g_cycle - start))));
    env.fw.write(CFY_REG_ABORT, jobs[0].slot);
    env.fw.wait_decode(jobs[1], kJobLimit);
    uint32_t status = get(env.mem.read32(dec_slot_addr(env, jobs[0]) + CFY_JOB_STATUS_OFS), CFY_JSW_STATUS_MASK,
                          CFY_JSW_STATUS_LSB);
    bool     missed = (env.fw.causes_seen & kCauseAbortMissed) != 0;
    if (status == kJobAborted) {
      jobs[0].expect_job_status = kJobAborted;
      jobs[0].abort_race        = true;
      ++aborted_runs;
      TB_CHECK(!missed, "abort at offset %d aborted the job and was also reported missed", offset);
    } else {
      ++missed_runs;
      TB_CHECK(missed, "abort at offset %d: job completed (status %u) without abort-missed",
               offset, status);
    }
    for (auto& job : jobs) finish_decode(env, job);
  }
  std::printf("abort: race window gave %d aborted and %d missed outcomes\n", aborted_runs,
              missed_runs);
  check_counters(env);
  env.sb.require_cover({"status 7", "job status 5"});
  TB_CHECK(aborted_runs > 0 && missed_runs > 0,
           "abort: race window gave %d aborted and %d missed outcomes, both are needed", aborted_runs,
           missed_runs);
}

// ============================================================================
// Reset under traffic
// ============================================================================

TB_TEST(reset) {
  bring_up(env);
  env.set_backpressure(20);
  int rounds = options.large ? 20 : 3;

  for (int round = 0; round < rounds; ++round) {
    // Traffic on every interface
    std::vector<DecJob> jobs = {small_job(env.rng, 3), long_job(env.rng, 2), small_job(env.rng, 2)};
    for (auto& job : jobs) env.fw.submit(job);
    for (auto& job : jobs) env.fw.send_packets(job);
    EncJob enc;
    enc.cp        = small_code(env.rng, 8);
    enc.payload   = random_bits(env.rng, enc.cp.k - enc.cp.crc_len);
    enc.sent_bits = enc.payload;
    env.fw.submit(enc);
    env.ticks(env.rng.range(50, 3000));
    env.wait_until([&] { return env.mem.outstanding_reads() + env.mem.outstanding_writes() > 0; },
                   100000, "AXI transfer in flight for the reset");
    std::printf("reset: round %d at cycle %" PRIu64 ", %d reads and %d writes outstanding\n", round,
                g_cycle, env.mem.outstanding_reads(), env.mem.outstanding_writes());

    env.reset_assert();
    env.ticks(env.rng.range(1, 5));

    // First cycle after reset: the doorbell of a job in slot 0 of the reset
    // ring (base 0, two slots) and its marked LLR beat
    env.fw.reset_state();
    env.sb.expected  = Counters();
    env.fw.dec.base  = 0;
    env.fw.dec.log2size = 1;
    std::vector<DecJob> first = {small_job(env.rng, 2)};
    env.fw.submit(first[0], false);
    env.fw.send_packets(first[0]);
    ApbAccess doorbell;
    doorbell.write = true;
    doorbell.addr  = CFY_REG_DEC_TAIL;
    doorbell.data  = 1;
    env.apb.start(doorbell);
    env.reset_release();
    env.wait_until([&] { return env.apb.done(); }, 1000, "APB doorbell after reset");
    ApbAccess result = env.apb.take();
    TB_CHECK(!result.slverr, "doorbell in the first cycle after reset got PSLVERR");
    env.fw.irq_enable = Firmware::all_causes();
    env.fw.write(CFY_REG_IRQ_ENABLE, env.fw.irq_enable);
    env.fw.write(CFY_REG_CTRL, 1u << CFY_CTRL_DEC_ENABLE_LSB);
    finish_decode(env, first[0]);

    // Register read in the first cycle after reset
    env.reset_assert();
    env.ticks(env.rng.range(1, 5));
    ApbAccess id;
    id.addr = CFY_REG_ID;
    env.apb.start(id);
    env.reset_release();
    env.wait_until([&] { return env.apb.done(); }, 1000, "APB read after reset");
    result = env.apb.take();
    TB_CHECK(result.rdata == CFY_ID_VALUE && !result.slverr,
             "ID read in the first cycle after reset gave 0x%08x (PSLVERR %d)", result.rdata,
             result.slverr);

    // The next jobs exact
    env.fw.reset_state();
    env.sb.expected = Counters();
    env.fw.setup_decode(kDecRingBase, 4);
    env.fw.setup_encode(kEncRingBase, 4);
    std::vector<DecJob> next = {small_job(env.rng, 2), small_job(env.rng, 1)};
    run_decode(env, next, 2);
    EncJob check;
    check.cp        = small_code(env.rng, 7);
    check.payload   = random_bits(env.rng, check.cp.k - check.cp.crc_len);
    check.sent_bits = check.payload;
    env.enc_out.packets.clear();
    env.fw.submit(check);
    env.fw.wait_encode(check, kJobLimit);
    env.wait_until([&] { return !env.enc_out.packets.empty(); }, 200000, "encoder output packet");
    env.sb.check_encode(check, enc_slot_addr(env, check),
                        env.enc_out.packets.empty() ? nullptr : &env.enc_out.packets.front());
    env.enc_out.packets.clear();
    check_counters(env);
  }
}

}  // namespace tb
