// ============================================================================
// tests_rings.cpp : ring moves, size changes and disables
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <set>

#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t kAreaBase    = 0x00'8100'0000ULL;
constexpr uint64_t kAreaBytes   = 0x1'0000;
constexpr uint64_t kAreaRing    = 0x4000;
constexpr int      kAreas       = 16;
constexpr uint8_t  kPoison      = 0xEE;
constexpr int      kDisableJobs = 8;
constexpr int      kDisableHold = 300;
constexpr int      kDelayFine   = 20;
constexpr int      kDelayMax    = 200;

RuleChecks g_rules;

template <class... Args>
void expect(bool condition, const char* format, Args... args) {
  g_rules.expect(condition, format, args...);
}

// ============================================================================
// Rings
// ============================================================================

struct Side {
  const char* name;
  bool        encode;
  uint16_t    base_lo;
  uint16_t    base_hi;
  uint16_t    size;
  uint16_t    head;
  uint16_t    tail;
  uint16_t    fetch;
  uint16_t    seq;
  uint32_t    enable;
  int         descriptor_id;

  Ring& ring(Env& env) const { return encode ? env.fw.enc : env.fw.dec; }
};

const Side kDecode = {"decode",          false,           CFY_REG_DEC_BASE_LO, CFY_REG_DEC_BASE_HI,
                      CFY_REG_DEC_SIZE,  CFY_REG_DEC_HEAD, CFY_REG_DEC_TAIL,    CFY_REG_DEC_FETCH,
                      CFY_REG_DEC_SEQ,   CFY_CTRL_DEC_ENABLE_MASK, 0};
const Side kEncode = {"encode",          true,            CFY_REG_ENC_BASE_LO, CFY_REG_ENC_BASE_HI,
                      CFY_REG_ENC_SIZE,  CFY_REG_ENC_HEAD, CFY_REG_ENC_TAIL,    CFY_REG_ENC_FETCH,
                      CFY_REG_ENC_SEQ,   CFY_CTRL_ENC_ENABLE_MASK, 3};

struct Indices {
  int head  = 0;
  int tail  = 0;
  int fetch = 0;
  int seq   = 0;
};

Indices read_indices(Env& env, const Side& side) {
  Indices at;
  at.head  = static_cast<int>(get(env.fw.read(side.head), CFY_DEC_HEAD_INDEX_MASK, CFY_DEC_HEAD_INDEX_LSB));
  at.tail  = static_cast<int>(get(env.fw.read(side.tail), CFY_DEC_TAIL_INDEX_MASK, CFY_DEC_TAIL_INDEX_LSB));
  at.fetch = static_cast<int>(get(env.fw.read(side.fetch), CFY_DEC_FETCH_INDEX_MASK, CFY_DEC_FETCH_INDEX_LSB));
  at.seq   = static_cast<int>(get(env.fw.read(side.seq), CFY_DEC_SEQ_TAG_MASK, CFY_DEC_SEQ_TAG_LSB));
  return at;
}

int read_fetch(Env& env, const Side& side) {
  return static_cast<int>(get(env.fw.read(side.fetch), CFY_DEC_FETCH_INDEX_MASK, CFY_DEC_FETCH_INDEX_LSB));
}

// HEAD, TAIL and FETCH all at index, and SEQ at the tag of the next job
void expect_indices(Env& env, const Side& side, int index, const char* when) {
  Indices at  = read_indices(env, side);
  int     tag = static_cast<int>(side.ring(env).fetched & 0xFF);
  expect(at.head == index && at.tail == index && at.fetch == index && at.seq == tag,
         "%s ring %s: HEAD %d TAIL %d FETCH %d SEQ %d, expected %d %d %d %d", side.name, when, at.head, at.tail,
         at.fetch, at.seq, index, index, index, tag);
}

// APB write, returning the cycle of its access phase with PREADY high
uint64_t timed_write(Env& env, uint16_t address, uint32_t data) {
  ApbAccess request;
  request.write = true;
  request.addr  = address;
  request.data  = data;
  env.apb.start(request);
  env.wait_until([&] { return env.apb.done(); }, 1000, "APB write");
  ApbAccess result = env.apb.take();
  TB_CHECK(!result.slverr, "APB write of 0x%03x: PSLVERR", address);
  return result.finish;
}

// Base of a ring of 2^log2size slots in an area of its own, at a slot offset
// drawn inside the area. Everything in the area outside the ring holds
// poisoned descriptors and is fenced, and so is the ring it replaces.
uint64_t place_ring(Env& env, const Side& side, int area, int log2size) {
  uint64_t low  = kAreaBase + kAreaBytes * static_cast<uint64_t>(area);
  uint64_t base = low + kAreaRing + CFY_RING_SLOT_BYTES * env.rng.range(0, 63);
  uint64_t end  = base + (CFY_RING_SLOT_BYTES << log2size);
  Ring&    ring = side.ring(env);
  env.mem.fill(low, kAreaBytes, kPoison);
  env.mem.clear_fences();
  env.mem.fence(low, base);
  env.mem.fence(end, low + kAreaBytes);
  env.mem.fence(ring.base, ring.base + (CFY_RING_SLOT_BYTES << ring.log2size));
  return base;
}

// Moves the disabled and empty ring. The indices keep their values modulo
// the new slot count.
void move_ring(Env& env, const Side& side, uint64_t base, int log2size) {
  Ring& ring  = side.ring(env);
  int   index = ring.tail;
  env.fw.write(side.base_lo, static_cast<uint32_t>(base) & CFY_DEC_BASE_LO_ADDR_MASK);
  env.fw.write(side.base_hi, put(static_cast<uint32_t>(base >> 32), CFY_DEC_BASE_HI_ADDR_MASK,
                                 CFY_DEC_BASE_HI_ADDR_LSB));
  env.fw.write(side.size, put(log2size, CFY_DEC_SIZE_LOG2_MASK, CFY_DEC_SIZE_LOG2_LSB));
  int  wrapped = index & ((1 << log2size) - 1);
  char when[64];
  std::snprintf(when, sizeof when, "after SIZE %d -> %d at index %d", ring.log2size, log2size, index);
  expect_indices(env, side, wrapped, when);
  ring.base     = base;
  ring.log2size = log2size;
  ring.head     = wrapped;
  ring.tail     = wrapped;
  std::printf("%s: %s ring moved to 0x%010" PRIx64 " with %d slots, index %d -> %d\n", g_test.c_str(),
              side.name, base, 1 << log2size, index, wrapped);
}

// ============================================================================
// Jobs
// ============================================================================

DecJob decode_job(Rng& rng, int n_log2) {
  int        n = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2   = n_log2;
  choice.k        = rng.range(12, n - 8);
  choice.e        = n;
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

EncJob encode_job(Rng& rng, int n_log2) {
  return repeat_enc_job(rng, n_log2, 6, 2);
}

// Jobs queued and completed on the enabled ring
void run_jobs(Env& env, const Side& side, int count) {
  int depth = std::min(4, side.ring(env).size() - 1);
  if (side.encode) {
    for (int j = 0; j < count; ++j) {
      EncJob job = encode_job(env.rng, 5);
      encode_and_check(env, job);
    }
    return;
  }
  std::vector<DecJob> jobs;
  for (int j = 0; j < count; ++j) jobs.push_back(decode_job(env.rng, 5));
  run_decode(env, jobs, depth);
}

// ============================================================================
// Ring indices after a SIZE write
// ============================================================================

// One job in the slot at the moved ring's index. Its descriptor is the only
// descriptor read and its status word the only status write from the
// enable on, both in that slot.
void single_job(Env& env, const Side& side) {
  Ring&    ring  = side.ring(env);
  int      slot  = ring.tail;
  uint64_t since = g_cycle;
  if (side.encode) {
    EncJob job = encode_job(env.rng, 5);
    env.fw.submit(job, false);
    env.fw.doorbell_encode();
    env.fw.write(CFY_REG_CTRL, side.enable);
    finish_encode_job(env, job);
  } else {
    DecJob job = decode_job(env.rng, 5);
    env.fw.submit(job, false);
    env.fw.doorbell_decode();
    env.fw.write(CFY_REG_CTRL, side.enable);
    env.fw.send_packets(job);
    finish_decode(env, job);
  }

  uint64_t low         = ring.base + CFY_RING_SLOT_BYTES * static_cast<uint64_t>(slot);
  int      descriptors = 0;
  for (const auto& event : env.mem.read_log) {
    if (event.cycle_accept < since || event.id != side.descriptor_id) continue;
    uint64_t high = event.address + 16ULL * event.beats;
    if (high <= kAreaBase || event.address >= kAreaBase + kAreaBytes * kAreas) continue;
    ++descriptors;
    expect(event.address >= low && high <= low + CFY_RING_SLOT_BYTES,
           "%s descriptor read at 0x%010" PRIx64 " of %d beats outside slot %d at 0x%010" PRIx64, side.name,
           event.address, event.beats, slot, low);
  }
  expect(descriptors > 0, "%s job in slot %d: no descriptor read at 0x%010" PRIx64, side.name, slot, low);
  int statuses = 0;
  for (const auto& event : env.mem.write_log) {
    if (event.cycle_accept < since || event.id != AxiMem::kIdStatus) continue;
    ++statuses;
    expect(event.address == low + CFY_JOB_STATUS_OFS, "%s status word written at 0x%010" PRIx64 ", expected 0x%010" PRIx64,
           side.name, event.address, low + CFY_JOB_STATUS_OFS);
  }
  expect(statuses == 1, "%s job in slot %d: %d status word writes, expected 1", side.name, slot, statuses);
  expect_indices(env, side, (slot + 1) & (ring.size() - 1), "after the job in the moved ring");
}

// Jobs fill the ring from its index up to a drawn one, the ring is disabled,
// moved to a fresh area with a new SIZE, and one job runs there
void size_round(Env& env, const Side& side, int area, int old_log2, int new_log2, int jobs) {
  Ring& ring = side.ring(env);
  std::printf("%s: %s ring, SIZE %d -> %d after %d jobs\n", g_test.c_str(), side.name, old_log2, new_log2, jobs);
  if (ring.log2size != old_log2) {
    env.fw.write(CFY_REG_CTRL, 0);
    move_ring(env, side, place_ring(env, side, area, old_log2), old_log2);
    ++area;
    env.fw.write(CFY_REG_CTRL, side.enable);
  }
  run_jobs(env, side, jobs);
  env.fw.write(CFY_REG_CTRL, 0);
  expect_indices(env, side, ring.tail, "full round before the move");
  move_ring(env, side, place_ring(env, side, area, new_log2), new_log2);
  single_job(env, side);
}

void size_test(Env& env, const Side& side, const Options& options) {
  bring_up(env, 6);
  env.set_backpressure(10);
  env.fw.write(CFY_REG_CTRL, side.enable);

  // The reviewed case first, then rounds drawn from the seed: smaller and
  // larger SIZE, indices left above the new slot count
  size_round(env, side, 0, 6, 3, 41);
  int rounds = options.large ? 6 : 2;
  for (int round = 0; round < rounds; ++round) {
    bool grow     = round % 2 == 1;
    int  old_log2 = grow ? env.rng.range(1, 5) : env.rng.range(2, 6);
    int  new_log2 = grow ? env.rng.range(old_log2 + 1, 6) : env.rng.range(1, old_log2 - 1);
    int  old_size = 1 << old_log2;
    int  start    = side.ring(env).tail & (old_size - 1);
    int  target   = grow ? env.rng.range(1, old_size - 1) : env.rng.range(1 << new_log2, old_size - 1);
    int  jobs     = (target - start) & (old_size - 1);
    if (old_log2 < 6 && env.rng.chance(50)) jobs += old_size;
    if (jobs == 0) jobs = old_size;
    size_round(env, side, 2 + 2 * round, old_log2, new_log2, jobs);
  }
  env.mem.clear_fences();
  check_counters(env);
  g_rules.finish("the ring rules");
}

// ============================================================================
// Ring disable with a descriptor request pending
// ============================================================================

struct DisableTally {
  int rounds  = 0;
  int pending = 0;  // a descriptor burst on AR across the CTRL write
  int issued  = 0;  // a descriptor burst first on AR after the CTRL write
  int late    = 0;  // FETCH one past its value just after the CTRL write
};

// Bus and stream timing of a round, ARREADY high one cycle in ten in each
struct Profile {
  const char* name;
  int         latency_min;
  int         latency_max;
  int         sink_stall;
  bool        other_busy;  // jobs on the other ring, which stays enabled
};

const Profile kProfiles[] = {
    {"short latency", 1, 3, 0, false},
    {"other ring busy", 1, 3, 0, true},
    {"latency 20 to 40", 20, 40, 0, false},
    {"code bits stalled", 1, 3, 90, false},
};

void set_profile(Env& env, const Profile& profile) {
  env.set_backpressure(0);
  env.mem.config.ar_stall_percent  = 90;
  env.mem.config.read_latency_min  = profile.latency_min;
  env.mem.config.read_latency_max  = profile.latency_max;
  env.mem.config.write_latency_min = 1;
  env.mem.config.write_latency_max = 4;
  env.enc_out.stall_percent        = profile.sink_stall;
}

struct Batch {
  std::vector<DecJob> dec;
  std::vector<EncJob> enc;

  void build(Env& env, bool encode) {
    for (int j = 0; j < kDisableJobs; ++j) {
      if (encode) {
        enc.push_back(encode_job(env.rng, env.rng.range(5, 6)));
      } else {
        dec.push_back(decode_job(env.rng, env.rng.range(5, 6)));
      }
    }
    for (auto& job : dec) env.fw.submit(job, false);
    for (auto& job : enc) env.fw.submit(job, false);
  }

  void send(Env& env) {
    for (auto& job : dec) env.fw.send_packets(job);
  }

  void finish(Env& env) {
    for (auto& job : dec) finish_decode(env, job);
    for (auto& job : enc) finish_encode_job(env, job);
  }
};

// Eight jobs queued by one TAIL write, and the ring disabled delay cycles
// after it. The ring is enabled again after 300 cycles and every job must
// complete exactly, in ring order.
void disable_round(Env& env, const Side& side, const Side& other_side, const Profile& profile, int delay,
                   DisableTally& tally) {
  Ring&    ring  = side.ring(env);
  int      start = ring.tail;
  int      mask  = ring.size() - 1;
  uint32_t other = profile.other_busy || env.rng.chance(50) ? other_side.enable : 0;
  set_profile(env, profile);
  env.fw.write(CFY_REG_CTRL, side.enable | other);

  Batch batch;
  Batch beside;
  batch.build(env, side.encode);
  if (profile.other_busy) {
    beside.build(env, other_side.encode);
    env.fw.write(other_side.tail, put(other_side.ring(env).tail, CFY_DEC_TAIL_INDEX_MASK, CFY_DEC_TAIL_INDEX_LSB));
    beside.send(env);
  }
  uint64_t queued = g_cycle;
  timed_write(env, side.tail, put(ring.tail, CFY_DEC_TAIL_INDEX_MASK, CFY_DEC_TAIL_INDEX_LSB));
  env.ticks(delay);
  uint64_t disabled = timed_write(env, CFY_REG_CTRL, other);
  note("%s ring disabled %d cycles after TAIL, %s, CTRL write in cycle %" PRIu64, side.name, delay, profile.name,
       disabled);
  int      after    = read_fetch(env, side);
  batch.send(env);
  while (g_cycle < disabled + kDisableHold) env.tick();
  int held = read_fetch(env, side);

  // Descriptor reads of the round up to the enable, by slot
  uint64_t      ring_end = ring.base + (CFY_RING_SLOT_BYTES << ring.log2size);
  std::set<int> slots;
  bool          pending = false;
  bool          issued  = false;
  for (const auto& event : env.mem.read_log) {
    if (event.cycle_accept < queued || event.id != side.descriptor_id) continue;
    if (event.address < ring.base || event.address >= ring_end) continue;
    slots.insert(static_cast<int>((event.address - ring.base) / CFY_RING_SLOT_BYTES));
    pending |= event.cycle_valid <= disabled && event.cycle_accept > disabled;
    issued |= event.cycle_valid > disabled;
  }
  int fetched = static_cast<int>(slots.size());
  int moved   = (held - after) & mask;
  expect(moved <= 1, "%s ring, %s, disable %d cycles after TAIL: FETCH %d just after the CTRL write and %d after %d "
         "cycles", side.name, profile.name, delay, after, held, kDisableHold);
  expect(held == ((start + fetched) & mask),
         "%s ring, %s, disable %d cycles after TAIL: FETCH %d with descriptors of %d slots from slot %d read",
         side.name, profile.name, delay, held, fetched, start);
  for (int slot : slots) {
    expect(((slot - start) & mask) < ((held - start) & mask),
           "%s ring, %s, disable %d cycles after TAIL: descriptor of slot %d read while disabled, FETCH %d",
           side.name, profile.name, delay, slot, held);
  }
  ++tally.rounds;
  tally.pending += pending;
  tally.issued += issued;
  tally.late += moved == 1;

  env.fw.write(CFY_REG_CTRL, side.enable | other);
  batch.finish(env);
  beside.finish(env);

  uint64_t previous = 0;
  for (int j = 0; j < kDisableJobs; ++j) {
    uint64_t slot  = side.encode ? enc_slot_addr(env, batch.enc[j]) : dec_slot_addr(env, batch.dec[j]);
    uint64_t since = side.encode ? batch.enc[j].submit_cycle : batch.dec[j].submit_cycle;
    uint64_t done  = write_response_cycle(env, slot + CFY_JOB_STATUS_OFS, since);
    expect(done > previous, "%s ring, %s, disable %d cycles after TAIL: status word of slot %d answered in cycle %"
           PRIu64 ", the slot ahead's in %" PRIu64, side.name, profile.name, delay, (start + j) & mask, done,
           previous);
    previous = done;
  }
  expect_indices(env, side, ring.tail, "after the round");
  std::printf("%s: %s ring, %s, disabled %3d cycles after TAIL: FETCH %d then %d, %d slots fetched of %d%s%s\n",
              g_test.c_str(), side.name, profile.name, delay, (after - start) & mask, (held - start) & mask, fetched,
              kDisableJobs, pending ? ", a descriptor burst pending on AR" : "",
              issued ? ", a descriptor burst issued after the CTRL write" : "");
}

void disable_test(Env& env, const Side& side, const Side& other_side, const Options& options) {
  bring_up(env, 6);

  // Every delay up to 20 cycles under each profile, then every second one
  // up to 200. The encode ring reads the next descriptor once the tables of
  // the job ahead have returned, later than 20 cycles after the TAIL write.
  DisableTally tally;
  int          sweeps = options.large ? 4 : 1;
  for (int sweep = 0; sweep < sweeps; ++sweep) {
    for (const Profile& profile : kProfiles) {
      for (int delay = 0; delay <= kDelayMax; delay += delay < kDelayFine ? 1 : 2) {
        disable_round(env, side, other_side, profile, delay, tally);
      }
    }
  }
  std::printf("%s: %d rounds, %d with a descriptor burst pending on AR across the CTRL write, %d with one issued "
              "after it, %d with FETCH moving after it\n",
              g_test.c_str(), tally.rounds, tally.pending, tally.issued, tally.late);
  check_counters(env);
  g_rules.finish("the ring rules");
  TB_CHECK(tally.issued > 0, "no round had a descriptor burst issued on AR after the CTRL write");
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

TB_TEST(rings_size_dec) { size_test(env, kDecode, options); }

TB_TEST(rings_size_enc) { size_test(env, kEncode, options); }

TB_TEST(rings_disable_dec) { disable_test(env, kDecode, kEncode, options); }

TB_TEST(rings_disable_enc) { disable_test(env, kEncode, kDecode, options); }

}  // namespace tb
