// ============================================================================
// tests_regs.cpp : ring size writes and encode job errors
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
  std::printf("%s: %s, job status %d, causes 0x%02x, CNT_ERRORS %u (expected %u)\n", g_test.c_str(),
              what, job.expect_job_status, causes, got.errors, env.sb.expected.errors);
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

// Submit a job, replace the bits under mask in one word of its descriptor,
// ring and expect DESC_FORMAT
void run_patched(Env& env, EncJob& job, uint32_t word, uint32_t mask, uint32_t bits, const char* what) {
  job.expect_job_status = kJobDescFormat;
  env.fw.causes_seen    = 0;
  env.fw.submit(job, false);
  uint64_t address = enc_slot_addr(env, job) + 4 * word;
  uint32_t before  = env.mem.read32(address);
  TB_CHECK((before & mask) != (bits & mask), "%s: descriptor word %u already holds 0x%08x under 0x%08x", what,
           word, bits & mask, mask);
  env.mem.write32(address, (before & ~mask) | (bits & mask));
  env.fw.doorbell_encode();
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
    EncJob job = enc_job(env.rng, 7);
    run_patched(env, job, CFY_EDESC_MODE_WORD, CFY_EDESC_MODE_MASK, CFY_EDESC_MODE_MASK, "encode mode 3");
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

// ============================================================================
// Encode descriptor checks
// ============================================================================

namespace {

const std::vector<int> kCrcLengths  = {0, 6, 11, 16, 24, 32};
const int              kEMax        = CFY_E_MAX;
const char* const      kModeNames[] = {"repetition", "puncture", "shorten"};

int crc_up_to(Rng& rng, int limit, int least = 0) {
  std::vector<int> lengths;
  for (int length : kCrcLengths) {
    if (length >= least && length <= limit) lengths.push_back(length);
  }
  return rng.pick(lengths);
}

// Encode job of exactly the N, mode, E, CRC length and K given
EncJob code_job(Rng& rng, int n_log2, cfy::RrMode mode, int e, int crc_len, int k) {
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.mode       = mode;
  choice.e          = e;
  choice.crc_len    = crc_len;
  choice.crc_poly   = crc_poly_for(crc_len, rng);
  choice.crc_init   = static_cast<uint32_t>(rng.bits(crc_len));
  choice.id         = static_cast<uint16_t>(rng.bits(16));
  choice.k          = k;
  choice.random_map = rng.chance(50);
  EncJob job;
  job.cp = make_code(choice, rng);

  // make_code lowers K rather than drop a random map that shortens too many
  // u indices, so the bit-reversal map is tried before giving up
  if (job.cp.k != k && choice.random_map) {
    choice.random_map = false;
    job.cp            = make_code(choice, rng);
  }
  TB_CHECK(job.cp.k == k, "%s: no frozen set for N %d K %d E %d mode %d", g_test.c_str(), 1 << n_log2, k,
           e, static_cast<int>(mode));
  job.payload   = random_bits(rng, k - crc_len);
  job.sent_bits = job.payload;
  return job;
}

// Valid job at N in the mode given, E and K drawn within the rules
EncJob mode_job(Rng& rng, int n_log2, cfy::RrMode mode) {
  int n     = 1 << n_log2;
  int e     = 0;
  int k_max = n;
  switch (mode) {
    case cfy::RrMode::Repeat:
      e = rng.range(n, std::min(4 * n, kEMax));
      break;
    case cfy::RrMode::Puncture:
      e     = rng.range(n / 2, n);
      k_max = e;
      break;
    default:
      e     = rng.range(3 * n / 4, n);
      k_max = e / 2;
      break;
  }
  int crc_len = crc_up_to(rng, 3 * n / 8 - 1);
  int k       = rng.range(crc_len + 1, k_max);
  return code_job(rng, n_log2, mode, e, crc_len, k);
}

cfy::RrMode any_mode(Rng& rng) { return static_cast<cfy::RrMode>(rng.range(0, 2)); }

struct DescField {
  uint32_t word;
  uint32_t mask;
  uint32_t lsb;
};

const DescField kFieldLog2N    = {CFY_EDESC_N_LOG2_WORD, CFY_EDESC_N_LOG2_MASK, CFY_EDESC_N_LOG2_LSB};
const DescField kFieldK        = {CFY_EDESC_K_WORD, CFY_EDESC_K_MASK, CFY_EDESC_K_LSB};
const DescField kFieldCrcLen   = {CFY_EDESC_CRC_LEN_WORD, CFY_EDESC_CRC_LEN_MASK, CFY_EDESC_CRC_LEN_LSB};
const DescField kFieldE        = {CFY_EDESC_E_WORD, CFY_EDESC_E_MASK, CFY_EDESC_E_LSB};
const DescField kFieldFrozenB3 = {CFY_EDESC_FROZEN_LO_WORD, 1u << 3, 3};
const DescField kFieldMapB0    = {CFY_EDESC_MAP_LO_WORD, 1u << 0, 0};

void print_case(const char* what, const EncJob& job) {
  std::printf("%s: %s, N %d K %d E %d mode %d CRC length %d\n", g_test.c_str(), what, 1 << job.cp.n_log2,
              job.cp.k, job.cp.e, static_cast<int>(job.cp.mode), job.cp.crc_len);
}

}  // namespace

TB_TEST(enc_desc_checks) {
  bring_up(env);
  env.set_backpressure(10);
  using cfy::RrMode;
  Rng& rng = env.rng;

  // Each refused descriptor is a valid one with a single field replaced.
  // The valid one then runs unchanged, which shows that the other fields
  // pass every check.
  auto refuse = [&](const std::string& what, EncJob job, const DescField& field, uint32_t value) {
    uint32_t bits = put(value, field.mask, field.lsb);
    TB_CHECK(get(bits, field.mask, field.lsb) == value, "%s: %u does not fit the field", what.c_str(), value);
    std::string label = "refused, " + what;
    print_case(label.c_str(), job);
    EncJob unchanged = job;
    run_patched(env, job, field.word, field.mask, bits, label.c_str());
    run_encode(env, unchanged, "the same descriptor unchanged");
    ++env.sb.cover[label];
  };
  auto accept = [&](const std::string& what, EncJob job) {
    std::string label = "accepted, " + what;
    print_case(label.c_str(), job);
    run_encode(env, job, label.c_str());
    ++env.sb.cover[label];
  };

  // E of 0, and above 8,192
  refuse("E 0 in puncture mode", mode_job(rng, rng.range(5, 10), RrMode::Puncture), kFieldE, 0);
  refuse("E 0 in shorten mode", mode_job(rng, rng.range(5, 10), RrMode::Shorten), kFieldE, 0);
  refuse("E 8193", mode_job(rng, rng.range(5, 10), RrMode::Repeat), kFieldE, kEMax + 1);
  refuse("E 16383", mode_job(rng, rng.range(5, 10), RrMode::Repeat), kFieldE, CFY_EDESC_E_MASK);

  // log2 N outside 5 to 10. K stays within the smaller N, and E stays in
  // range against the larger one, so only log2 N fails.
  {
    int crc_len = crc_up_to(rng, 11);
    int k       = rng.range(crc_len + 1, 16);
    int e       = rng.range(32, 128);
    refuse("log2 N 4", code_job(rng, 5, RrMode::Repeat, e, crc_len, k), kFieldLog2N, 4);
  }
  refuse("log2 N 0", code_job(rng, 5, RrMode::Repeat, rng.range(32, 128), 0, 1), kFieldLog2N, 0);
  {
    int crc_len = crc_up_to(rng, 32);
    int k       = rng.range(crc_len + 1, 1024);
    int e       = rng.range(2048, kEMax);
    refuse("log2 N 11", code_job(rng, 10, RrMode::Repeat, e, crc_len, k), kFieldLog2N, 11);
  }
  refuse("log2 N 15", mode_job(rng, 10, RrMode::Puncture), kFieldLog2N, 15);

  // CRC length above 32, with K above the refused length
  {
    int n_log2 = rng.range(6, 10);
    int k      = rng.range(34, 1 << n_log2);
    int e      = rng.range(1 << n_log2, kEMax);
    refuse("CRC length 33", code_job(rng, n_log2, RrMode::Repeat, e, 32, k), kFieldCrcLen, 33);
  }
  {
    int n_log2 = rng.range(7, 10);
    int k      = rng.range(64, 1 << n_log2);
    int e      = rng.range(1 << n_log2, kEMax);
    refuse("CRC length 63", code_job(rng, n_log2, RrMode::Repeat, e, 32, k), kFieldCrcLen, 63);
  }

  // K outside CRC length + 1 to N
  {
    int    n_log2  = rng.range(6, 10);
    int    crc_len = crc_up_to(rng, 32, 6);
    int    k       = rng.range(crc_len + 1, 1 << n_log2);
    RrMode mode    = any_mode(rng);
    refuse("K equal to the CRC length", code_job(rng, n_log2, mode, 1 << n_log2, crc_len, k), kFieldK,
           crc_len);
  }
  {
    int n_log2 = rng.range(5, 10);
    int k      = rng.range(1, 1 << n_log2);
    refuse("K 0 with CRC length 0", code_job(rng, n_log2, RrMode::Repeat, 1 << n_log2, 0, k), kFieldK, 0);
  }
  {
    int    n_log2 = rng.range(5, 10);
    RrMode mode   = any_mode(rng);
    refuse("K N + 1", mode_job(rng, n_log2, mode), kFieldK, (1 << n_log2) + 1);
  }

  // E out of range against N by mode, from E = N
  for (RrMode mode : {RrMode::Repeat, RrMode::Puncture, RrMode::Shorten}) {
    int    n_log2  = rng.range(5, 10);
    int    n       = 1 << n_log2;
    int    crc_len = crc_up_to(rng, n / 2 - 1);
    int    k       = rng.range(crc_len + 1, n);
    EncJob job     = code_job(rng, n_log2, mode, n, crc_len, k);
    if (mode == RrMode::Repeat) {
      refuse("E N - 1 in repetition mode", job, kFieldE, n - 1);
    } else {
      refuse(mode == RrMode::Puncture ? "E N + 1 in puncture mode" : "E N + 1 in shorten mode", job, kFieldE,
             n + 1);
    }
  }

  // Table addresses 8-byte and 1-byte aligned
  {
    int    n_log2 = rng.range(5, 10);
    RrMode mode   = any_mode(rng);
    refuse("frozen-set address bit 3", mode_job(rng, n_log2, mode), kFieldFrozenB3, 1);
  }
  {
    int    n_log2 = rng.range(5, 10);
    RrMode mode   = any_mode(rng);
    refuse("map address bit 0", mode_job(rng, n_log2, mode), kFieldMapB0, 1);
  }

  // Boundaries of every rule, encoded exactly
  {
    int n_log2  = rng.range(5, 10);
    int crc_len = crc_up_to(rng, 11);
    int k       = rng.range(crc_len + 1, std::min(64, 1 << n_log2));
    accept("E 1 in puncture mode", code_job(rng, n_log2, RrMode::Puncture, 1, crc_len, k));
  }
  accept("E 1 in shorten mode", code_job(rng, rng.range(5, 10), RrMode::Shorten, 1, 0, 1));
  for (RrMode mode : {RrMode::Repeat, RrMode::Puncture, RrMode::Shorten}) {
    int n_log2  = rng.range(5, 10);
    int n       = 1 << n_log2;
    int crc_len = crc_up_to(rng, n / 2 - 1);
    int k       = rng.range(crc_len + 1, n);
    accept(std::string("E N in ") + kModeNames[static_cast<int>(mode)] + " mode",
           code_job(rng, n_log2, mode, n, crc_len, k));
  }
  {
    int crc_len = crc_up_to(rng, 32);
    int k       = rng.range(crc_len + 1, 1024);
    accept("E 8192 at N 1024", code_job(rng, 10, RrMode::Repeat, kEMax, crc_len, k));
  }
  {
    int n_log2  = rng.range(6, 10);
    int crc_len = crc_up_to(rng, 32, 6);
    int e       = rng.range(1 << n_log2, kEMax);
    accept("K CRC length + 1", code_job(rng, n_log2, RrMode::Repeat, e, crc_len, crc_len + 1));
  }
  {
    int n_log2  = rng.range(5, 10);
    int n       = 1 << n_log2;
    int crc_len = crc_up_to(rng, n / 2 - 1);
    int e       = rng.range(n, kEMax);
    accept("K N", code_job(rng, n_log2, RrMode::Repeat, e, crc_len, n));
  }
  {
    int n_log2 = rng.range(6, 10);
    int k      = rng.range(33, 1 << n_log2);
    int e      = rng.range(1 << n_log2, kEMax);
    accept("CRC length 32", code_job(rng, n_log2, RrMode::Repeat, e, 32, k));
  }
  for (int n_log2 : {5, 10}) {
    RrMode mode = any_mode(rng);
    accept("log2 N " + std::to_string(n_log2), mode_job(rng, n_log2, mode));
  }

  check_counters(env);
  env.sb.require_cover({"refused, E 0 in puncture mode", "refused, E 0 in shorten mode", "refused, E 8193",
                        "refused, E 16383", "refused, log2 N 4", "refused, log2 N 0", "refused, log2 N 11",
                        "refused, log2 N 15", "refused, CRC length 33", "refused, CRC length 63",
                        "refused, K equal to the CRC length", "refused, K 0 with CRC length 0",
                        "refused, K N + 1", "refused, E N - 1 in repetition mode",
                        "refused, E N + 1 in puncture mode", "refused, E N + 1 in shorten mode",
                        "refused, frozen-set address bit 3", "refused, map address bit 0"});
  env.sb.require_cover({"accepted, E 1 in puncture mode", "accepted, E 1 in shorten mode",
                        "accepted, E N in repetition mode", "accepted, E N in puncture mode",
                        "accepted, E N in shorten mode",
                        "accepted, E 8192 at N 1024", "accepted, K CRC length + 1", "accepted, K N",
                        "accepted, CRC length 32", "accepted, log2 N 5", "accepted, log2 N 10"});
  env.sb.require_cover({"job status 0", "job status 1", "encode mode 0", "encode mode 1", "encode mode 2"});
  g_rules.finish("the encode descriptor checks");
}

}  // namespace tb
