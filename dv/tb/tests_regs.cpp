// ============================================================================
// tests_regs.cpp : ring size writes and encode error counting
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>

#include "tests.h"

namespace tb {

namespace {

RuleChecks g_rules;

template <class... Args>
void expect(bool condition, const char* format, Args... args) {
  g_rules.expect(condition, format, args...);
}

ApbAccess access(Env& env, bool write, uint16_t addr, uint32_t data, uint8_t strobe = 0xF) {
  ApbAccess request;
  request.write  = write;
  request.addr   = addr;
  request.data   = data;
  request.strobe = strobe;
  env.apb.start(request);
  env.wait_until([&] { return env.apb.done(); }, 1000, "APB access");
  return env.apb.take();
}

struct SizeReg {
  const char* name;
  uint16_t    addr;
  uint32_t    enable;
};

const SizeReg kSizeRegs[] = {
    {"DEC_SIZE", CFY_REG_DEC_SIZE, 1u << CFY_CTRL_DEC_ENABLE_LSB},
    {"ENC_SIZE", CFY_REG_ENC_SIZE, 1u << CFY_CTRL_ENC_ENABLE_LSB},
};

uint32_t size_field(Env& env, const SizeReg& reg) {
  return get(env.fw.read(reg.addr), CFY_DEC_SIZE_LOG2_MASK, CFY_DEC_SIZE_LOG2_LSB);
}

// The field after byte merging decides: 0 and 7 are refused with PSLVERR
// and leave the field, 1 to 6 are taken without an error
void size_write(Env& env, const SizeReg& reg, uint32_t data, uint8_t strobe = 0xF) {
  uint32_t  before = size_field(env, reg);
  uint32_t  merged = (strobe & 1) ? (data & CFY_DEC_SIZE_LOG2_MASK) : before;
  bool      refuse = merged == 0 || merged == 7;
  ApbAccess result = access(env, true, reg.addr, data, strobe);
  expect(result.slverr == refuse, "%s write of 0x%08x with strobes 0x%x: PSLVERR %d, expected %d",
         reg.name, data, strobe, result.slverr, refuse);
  uint32_t after = size_field(env, reg);
  uint32_t want  = refuse ? before : merged;
  expect(after == want, "%s write of 0x%08x with strobes 0x%x: field reads %u, expected %u",
           reg.name, data, strobe, after, want);
}

void check_size_rules(Env& env, const SizeReg& reg) {
  TB_CHECK(size_field(env, reg) == 1, "%s reads %u after reset, expected 1", reg.name,
           size_field(env, reg));
  size_write(env, reg, 0);
  size_write(env, reg, 7);
  for (uint32_t value = 1; value <= 6; ++value) {
    size_write(env, reg, value);
    size_write(env, reg, 0);
    size_write(env, reg, 7);
  }

  // Bits above the field are ignored
  size_write(env, reg, 0xFFFFFFF8u | 3);
  size_write(env, reg, 0xFFFFFFF8u);
  size_write(env, reg, 0x0000000Fu);
  size_write(env, reg, 0x00000102u, 0x1);

  // Strobes: without byte 0 the field stays and no error is given
  size_write(env, reg, 0, 0xE);
  size_write(env, reg, 5, 0xE);
  size_write(env, reg, 7, 0x1);
  size_write(env, reg, 4, 0x1);
  for (int strobe = 0; strobe < 16; ++strobe) {
    size_write(env, reg, static_cast<uint32_t>(env.rng.range(0, 7)), static_cast<uint8_t>(strobe));
  }
}

// Write in the first cycle after the internal reset ends: started before
// rst_ni rises, it is held until the synchronizer has released the core
void size_write_at_reset(Env& env, const SizeReg& reg, uint32_t value) {
  env.reset_assert();
  env.ticks(env.rng.range(1, 5));
  ApbAccess request;
  request.write = true;
  request.addr  = reg.addr;
  request.data  = value;
  env.apb.start(request);
  env.reset_release();
  env.wait_until([&] { return env.apb.done(); }, 1000, "APB write after reset");
  ApbAccess result = env.apb.take();
  bool      refuse = value == 0 || value == 7;
  expect(result.slverr == refuse,
           "%s write of %u in the first cycle after reset: PSLVERR %d, expected %d", reg.name,
           value, result.slverr, refuse);
  uint32_t want = refuse ? 1 : value;
  expect(size_field(env, reg) == want, "%s write of %u in the first cycle after reset: reads %u, "
           "expected %u", reg.name, value, size_field(env, reg), want);
  TB_CHECK(env.fw.read(CFY_REG_IRQ_STATUS) == 0, "IRQ_STATUS set after a %s write", reg.name);
}

// ============================================================================
// Jobs
// ============================================================================

EncJob enc_job(Rng& rng, int n_log2) {
  return repeat_enc_job(rng, n_log2, 11, 3);
}

DecJob small_dec_job(Rng& rng) {
  CodeChoice choice;
  choice.n_log2   = 5;
  choice.k        = 16;
  choice.e        = 32;
  choice.crc_len  = 6;
  choice.crc_poly = crc_poly_for(6, rng);
  choice.crc_init = static_cast<uint32_t>(rng.bits(6));
  choice.id       = static_cast<uint16_t>(rng.bits(16));
  cfy::CodeParams cp = make_code(choice, rng);
  DecJob          job;
  job.cands  = {make_candidate(cp, 100.0, rng)};
  job.params = job_params(0, 0, 1, cp);
  return job;
}

const uint32_t kOtherCauses = CFY_IRQ_DEC_DONE_MASK | CFY_IRQ_RESULT_ERROR_MASK |
                              CFY_IRQ_STATUS_ERROR_MASK | CFY_IRQ_ABORT_MISSED_MASK;

// Wait for an encode job, check its status word, output, causes and the
// counters. The scoreboard adds one to the expected CNT_ERRORS for a job
// with any status but OK.
void finish_encode(Env& env, EncJob& job, const char* what) {
  env.fw.wait_encode(job, kJobLimit);
  if (job.expect_job_status == kJobOk) {
    env.wait_until([&] { return !env.enc_out.packets.empty(); }, 200000, "encoder output packet");
  } else {
    env.ticks(200);
  }
  const std::vector<EncBeat>* packet = env.enc_out.packets.empty() ? nullptr : &env.enc_out.packets.front();
  env.sb.check_encode(job, enc_slot_addr(env, job), packet);
  if (packet) env.enc_out.packets.pop_front();
  TB_CHECK(env.enc_in.idle(), "%s: input packet not consumed", what);

  bool     error  = job.expect_job_status != kJobOk;
  uint32_t causes = env.fw.causes_seen | env.fw.read(CFY_REG_IRQ_STATUS);
  uint32_t want   = CFY_IRQ_ENC_DONE_MASK | (error ? CFY_IRQ_JOB_ERROR_MASK : 0);
  expect((causes & ~kOtherCauses) == want, "%s: causes 0x%02x, expected 0x%02x", what,
         causes & ~kOtherCauses, want);
  TB_CHECK((causes & kOtherCauses) == 0, "%s: unexpected causes 0x%02x", what, causes & kOtherCauses);
  Counters got = read_counters(env);
  std::printf("regs_rules: %s, job status %d, causes 0x%02x, CNT_ERRORS %u (expected %u)\n", what,
              job.expect_job_status, causes, got.errors, env.sb.expected.errors);
  expect(got.errors == env.sb.expected.errors, "%s: CNT_ERRORS %u, expected %u", what, got.errors,
         env.sb.expected.errors);
  env.sb.expected.errors = got.errors;
  env.sb.check_counters(got);
  env.fw.causes_seen = 0;
}

void run_encode(Env& env, EncJob& job, const char* what) {
  env.fw.causes_seen = 0;
  env.fw.submit(job);
  finish_encode(env, job, what);
}

}  // namespace

// ============================================================================
// Ring size writes and encode job errors
// ============================================================================

TB_TEST(regs_rules) {
  bring_up(env);
  env.set_backpressure(10);

  // Size rules on each ring from reset, with both rings disabled and empty
  for (const auto& reg : kSizeRegs) {
    env.reset(env.rng.range(2, 6));
    check_size_rules(env, reg);
    TB_CHECK(env.fw.read(CFY_REG_IRQ_STATUS) == 0, "IRQ_STATUS set after the %s writes", reg.name);
  }
  for (const auto& reg : kSizeRegs) {
    size_write_at_reset(env, reg, 0);
    size_write_at_reset(env, reg, 7);
    size_write_at_reset(env, reg, static_cast<uint32_t>(env.rng.range(2, 6)));
  }
  std::printf("regs_rules: DEC_SIZE and ENC_SIZE writes checked, %d mismatches so far\n", g_rules.count());

  // Two-slot rings after refused writes: the jobs wrap the ring as size 1
  env.reset(env.rng.range(2, 6));
  env.fw.reset_state();
  env.sb.expected = Counters();
  env.fw.setup_decode(kDecRingBase, 1);
  env.fw.setup_encode(kEncRingBase, 1);
  env.fw.write(CFY_REG_CTRL, 0);
  for (const auto& reg : kSizeRegs) {
    size_write(env, reg, 0);
    size_write(env, reg, 7);
    if (size_field(env, reg) != 1) env.fw.write(reg.addr, 1);
  }
  env.fw.write(CFY_REG_CTRL, kSizeRegs[0].enable | kSizeRegs[1].enable);
  for (int j = 0; j < 3; ++j) {
    std::vector<DecJob> jobs = {small_dec_job(env.rng)};
    run_decode(env, jobs, 1);
    EncJob job = enc_job(env.rng, 6);
    run_encode(env, job, "two-slot ring");
  }
  check_counters(env);

  // Encode jobs with each error status, each followed by an exact job
  env.fw.setup_decode(kDecRingBase, 4);
  env.fw.setup_encode(kEncRingBase, 4);
  env.fw.causes_seen = 0;

  {
    EncJob job            = enc_job(env.rng, 7);
    job.expect_job_status = kJobDescFormat;
    env.fw.causes_seen    = 0;
    env.fw.submit(job, false);
    uint64_t word0 = enc_slot_addr(env, job) + 4 * CFY_EDESC_MODE_WORD;
    env.mem.write32(word0, env.mem.read32(word0) | CFY_EDESC_MODE_MASK);
    env.fw.doorbell_encode();
    finish_encode(env, job, "encode mode 3");
    EncJob next = enc_job(env.rng, 7);
    run_encode(env, next, "exact after DESC_FORMAT");
  }
  {
    EncJob        job = enc_job(env.rng, 8);
    uint64_t      slot = env.fw.enc.base + 64ULL * env.fw.enc.tail;
    AxiErrorRange error;
    error.low             = slot;
    error.high            = slot + 48;
    error.write           = false;
    error.count           = 1;
    job.expect_job_status = kJobDescBus;
    env.mem.add_error(error);
    run_encode(env, job, "encode descriptor read error");
    env.mem.clear_errors();
    EncJob next = enc_job(env.rng, 8);
    run_encode(env, next, "exact after DESC_BUS");
  }
  for (int variant = 0; variant < 2; ++variant) {
    EncJob job = enc_job(env.rng, 7);
    int    bits = static_cast<int>(job.payload.size());
    if (variant == 0) {
      job.sent_bits.resize(bits - 8);
    } else {
      for (int i = 0; i < 8; ++i) job.sent_bits.push_back(static_cast<uint8_t>(env.rng.bits(1)));
    }
    job.expect_job_status = kJobEncLength;
    run_encode(env, job, variant == 0 ? "payload a byte short" : "payload a byte long");
    EncJob next = enc_job(env.rng, 6);
    run_encode(env, next, "exact after ENC_LENGTH");
  }
  for (int variant = 0; variant < 2; ++variant) {
    EncJob job            = enc_job(env.rng, 7);
    job.expect_job_status = kJobEncTable;
    job.frozen_addr       = env.fw.alloc(128, 16);
    if (variant == 0) {
      AxiErrorRange error;
      error.low   = job.frozen_addr;
      error.high  = error.low + 16;
      error.write = false;
      env.mem.add_error(error);
    } else {
      auto free_bit = std::find(job.cp.frozen.begin(), job.cp.frozen.end(), 0);
      TB_CHECK(free_bit != job.cp.frozen.end(), "regs_rules: no unfrozen position");
      *free_bit = 1;
    }
    run_encode(env, job, variant == 0 ? "frozen-set read error" : "frozen set with K - 1 free");
    env.mem.clear_errors();
    EncJob next = enc_job(env.rng, 7);
    run_encode(env, next, "exact after ENC_TABLE");
  }

  // Errors of both rings together: a decode descriptor error and an encode
  // length error in flight at once
  {
    DecJob failing = small_dec_job(env.rng);
    failing.params.q = 0;
    failing.cands[0].send_packet = false;
    EncJob job = enc_job(env.rng, 6);
    job.sent_bits.resize(job.payload.size() - 8);
    job.expect_job_status = kJobEncLength;
    env.fw.causes_seen    = 0;
    env.fw.submit(failing, false);
    env.fw.submit(job, false);
    env.fw.doorbell_decode();
    env.fw.doorbell_encode();
    env.fw.wait_decode(failing, kJobLimit);
    env.fw.wait_encode(job, kJobLimit);
    env.ticks(200);
    env.sb.check_decode(failing, dec_slot_addr(env, failing));
    env.sb.check_encode(job, enc_slot_addr(env, job), env.enc_out.packets.empty() ? nullptr
                                                                               : &env.enc_out.packets.front());
    uint32_t causes = env.fw.causes_seen | env.fw.read(CFY_REG_IRQ_STATUS);
    uint32_t want   = CFY_IRQ_DEC_DONE_MASK | CFY_IRQ_ENC_DONE_MASK | CFY_IRQ_JOB_ERROR_MASK;
    expect(causes == want, "both rings failing: causes 0x%02x, expected 0x%02x", causes, want);
    Counters got = read_counters(env);
    std::printf("regs_rules: decode DESC_FORMAT and encode ENC_LENGTH together, CNT_ERRORS %u "
                "(expected %u)\n",
                got.errors, env.sb.expected.errors);
    expect(got.errors == env.sb.expected.errors, "both rings failing: CNT_ERRORS %u, expected %u",
           got.errors, env.sb.expected.errors);
    env.sb.expected.errors = got.errors;
    env.sb.check_counters(got);
    std::vector<DecJob> jobs = {small_dec_job(env.rng)};
    run_decode(env, jobs, 1);
    EncJob next = enc_job(env.rng, 6);
    run_encode(env, next, "exact after both rings failed");
  }

  check_counters(env);
  env.sb.require_cover({"job status 0", "job status 1", "job status 2", "job status 6",
                        "job status 7"});
  g_rules.finish("the register rules");
}

}  // namespace tb
