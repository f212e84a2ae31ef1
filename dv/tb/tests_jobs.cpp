// ============================================================================
// tests_jobs.cpp : jobs fetched ahead of the job decoding
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <array>
#include <iterator>
#include <map>

#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kCauseJobError    = 1u << CFY_IRQ_JOB_ERROR_LSB;
constexpr uint32_t kCauseAbortMissed = 1u << CFY_IRQ_ABORT_MISSED_LSB;
constexpr uint64_t kWaitLimit        = 400'000;
constexpr size_t   kJobsInFlight     = 8;

// ============================================================================
// Read completions
// ============================================================================

// Last beat of every read burst by ID, in order, from reset on. Bursts of
// one ID return in order, so burst i of an ID in the read log ends at
// entry i of its list.
struct ReadWatch {
  std::map<int, std::vector<uint64_t>> done;

  void attach(Env& env) {
    env.on_sample = [this, &env] {
      Vdut* dut = env.dut;
      if (dut->m_axi_rvalid_i && dut->m_axi_rready_o && dut->m_axi_rlast_i) {
        done[dut->m_axi_rid_i].push_back(g_cycle);
      }
    };
  }

  // Every burst of one ID touching [low, high) issued at or after since has
  // returned, and there is at least one
  bool returned(const Env& env, int id, uint64_t low, uint64_t high, uint64_t since) const {
    size_t order = 0;
    int    found = 0;
    auto   list  = done.find(id);
    size_t ended = list == done.end() ? 0 : list->second.size();
    for (const auto& event : env.mem.read_log) {
      if (event.id != id) continue;
      size_t index = order++;
      if (event.cycle_accept < since) continue;
      if (event.address >= high || event.address + 16ULL * event.beats <= low) continue;
      if (index >= ended) return false;
      ++found;
    }
    return found > 0;
  }
};

// AR accepts of one ID touching [low, high) at or after since
std::vector<uint64_t> reads_at(const Env& env, int id, uint64_t low, uint64_t high, uint64_t since) {
  std::vector<uint64_t> cycles;
  for (const auto& event : env.mem.read_log) {
    if (event.id != id || event.cycle_accept < since) continue;
    if (event.address >= high || event.address + 16ULL * event.beats <= low) continue;
    cycles.push_back(event.cycle_accept);
  }
  return cycles;
}

// AW accept and response of a job's status word
struct StatusWrite {
  uint64_t accept   = 0;
  uint64_t response = 0;
};

StatusWrite status_write(const Env& env, const DecJob& job) {
  StatusWrite found;
  uint64_t    address = dec_slot_addr(env, job) + CFY_JOB_STATUS_OFS;
  for (const auto& event : env.mem.write_log) {
    if (event.id != AxiMem::kIdStatus || event.address != address) continue;
    if (event.cycle_accept < job.submit_cycle) continue;
    found.accept   = event.cycle_accept;
    found.response = event.cycle_response;
    break;
  }
  return found;
}

// Every packet of a job taken at the port
void check_drained(const Env& env, const DecJob& job, const char* what) {
  for (size_t c = 0; c < job.packet_ids.size(); ++c) {
    TB_CHECK(env.llr.packets[job.packet_ids[c]].done, "%s: packet %zu of job %u not taken", what, c, job.number);
  }
}

// Status words issued and answered in ring order
void check_ring_order(const Env& env, const std::vector<DecJob*>& jobs, const char* what) {
  StatusWrite previous;
  for (size_t j = 0; j < jobs.size(); ++j) {
    StatusWrite write = status_write(env, *jobs[j]);
    TB_CHECK(write.accept > 0, "%s: no status word write of job %u", what, jobs[j]->number);
    if (j > 0) {
      TB_CHECK(write.accept > previous.accept && write.response > previous.response,
               "%s: status word of job %u (slot %d) accepted in cycle %" PRIu64 " and answered in %" PRIu64
               ", the job ahead's in %" PRIu64 " and %" PRIu64,
               what, jobs[j]->number, jobs[j]->slot, write.accept, write.response, previous.accept,
               previous.response);
    }
    previous = write;
  }
}

// ============================================================================
// Jobs
// ============================================================================

cfy::CodeParams code(Rng& rng, int n_log2, int crc_len, int k) {
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.k          = k;
  choice.e          = 1 << n_log2;
  choice.crc_len    = crc_len;
  choice.crc_poly   = crc_poly_for(crc_len, rng);
  choice.id         = static_cast<uint16_t>(rng.bits(16));
  choice.random_map = true;
  return make_code(choice, rng);
}

DecJob make_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

// A job that keeps the decoder busy for some thousand cycles per candidate
DecJob long_job(Env& env, int candidates) {
  cfy::CodeParams       cp = code(env.rng, 10, 16, 500);
  std::vector<CandSpec> cands;
  for (int c = 0; c < candidates; ++c) cands.push_back(make_candidate(cp, 1.5, env.rng));
  return make_job(cands, 3, 1, 4);
}

// Short candidates, each with its own tables, and a fresh combining buffer
// to read when asked
DecJob short_job(Env& env, int candidates, bool combine = false) {
  std::vector<CandSpec> cands;
  int                   crc_len = 6;
  for (int c = 0; c < candidates; ++c) {
    cfy::CodeParams cp = code(env.rng, 7, crc_len, env.rng.range(20, 64));
    cp.crc_poly        = crc_poly_for(crc_len, env.rng);
    CandSpec cand      = make_candidate(cp, 100.0, env.rng);
    if (combine) {
      cand.comb_read  = true;
      cand.comb_write = true;
      cand.comb_addr  = env.fw.alloc(256, 16);
      env.mem.fill(cand.comb_addr, 256, 0);
      env.sb.comb_state.erase(cand.comb_addr);
    }
    cands.push_back(cand);
  }
  return make_job(cands, 1, 2, 4);
}

// Packets first to last - 1 of a job, the job-start marker on packet 0
void send_some(Env& env, DecJob& job, size_t first, size_t last) {
  for (size_t c = first; c < last && c < job.cands.size(); ++c) {
    job.packet_ids.push_back(env.llr.send(job.cands[c].llr, c == 0, job.tag));
  }
}

int read_index(Env& env, uint16_t address, uint32_t mask, uint32_t lsb) {
  return static_cast<int>(get(env.fw.read(address), mask, lsb));
}

int dec_fetch(Env& env) { return read_index(env, CFY_REG_DEC_FETCH, CFY_DEC_FETCH_INDEX_MASK, CFY_DEC_FETCH_INDEX_LSB); }
int dec_head(Env& env) { return read_index(env, CFY_REG_DEC_HEAD, CFY_DEC_HEAD_INDEX_MASK, CFY_DEC_HEAD_INDEX_LSB); }

// Slots fetched from the job ahead on, read from DEC_FETCH
int fetched_from(Env& env, const DecJob& ahead) {
  return (dec_fetch(env) - ahead.slot) & (env.fw.dec.size() - 1);
}

// Waits until job behind is fetched ahead of job ahead and its descriptor
// has returned, with the job ahead not complete
void wait_fetched_ahead(Env& env, const ReadWatch& watch, const DecJob& ahead, const DecJob& behind,
                        const char* what) {
  int      distance = (behind.slot - ahead.slot) & (env.fw.dec.size() - 1);
  uint64_t start    = g_cycle;
  while (fetched_from(env, ahead) <= distance) {
    TB_CHECK(g_cycle - start < kWaitLimit, "%s: job %u (slot %d) not fetched while job %u decodes, "
             "DEC_FETCH %d after %" PRIu64 " cycles", what, behind.number, behind.slot, ahead.number,
             dec_fetch(env), kWaitLimit);
    env.ticks(8);
  }
  uint64_t slot = dec_slot_addr(env, behind);
  env.wait_until([&] { return watch.returned(env, 0, slot, slot + 32, behind.submit_cycle); }, kWaitLimit,
                 "descriptor read of the job fetched ahead");
  TB_CHECK(dec_head(env) == ahead.slot, "%s: job %u completed before job %u was fetched ahead", what,
           ahead.number, behind.number);
}

void prepare_run(Env& env, ReadWatch& watch) {
  bring_up(env);
  watch.attach(env);
  env.set_backpressure(10);
}

// ============================================================================
// Abort of a job fetched ahead
// ============================================================================

// Job A holds back its last tokens, as only its first packets are sent, so
// job B is fetched ahead and none of its tokens can be issued when it is
// aborted. B must issue no combining read, complete as ABORTED after A,
// and the jobs around it must be exact.
void abort_held(Env& env, ReadWatch& watch) {
  std::vector<DecJob> jobs = {long_job(env, 6), short_job(env, 3, true), short_job(env, 2)};
  DecJob &ahead = jobs[0], &aborted = jobs[1];
  env.fw.causes_seen = 0;
  for (auto& job : jobs) env.fw.submit(job);
  send_some(env, ahead, 0, 2);
  int first = ahead.packet_ids.front();
  env.wait_until([&] { return env.llr.packets[first].done; }, kWaitLimit, "first packet of the job ahead");
  wait_fetched_ahead(env, watch, ahead, aborted, "abort_ahead");

  env.fw.write(CFY_REG_ABORT, aborted.slot);
  aborted.expect_job_status = kJobAborted;
  aborted.expect_completed  = static_cast<int>(aborted.cands.size());
  for (auto& cand : aborted.cands) cand.expect_status = kCandAborted;
  send_some(env, ahead, 2, ahead.cands.size());
  env.fw.send_packets(aborted);
  env.fw.send_packets(jobs[2]);
  for (auto& job : jobs) finish_decode(env, job);

  for (const auto& cand : aborted.cands) {
    auto issued = reads_at(env, AxiMem::kIdComb, cand.comb_addr, cand.comb_addr + 256, aborted.submit_cycle);
    TB_CHECK(issued.empty(), "abort_ahead: aborted job %u read a combining buffer in cycle %" PRIu64,
             aborted.number, issued.front());
  }
  TB_CHECK(!(env.fw.causes_seen & kCauseAbortMissed), "abort_ahead: abort of a job fetched ahead reported missed");
  check_drained(env, aborted, "abort_ahead");
  check_ring_order(env, {&jobs[0], &jobs[1], &jobs[2]}, "abort_ahead");
}

uint64_t write_abort(Env& env, int slot);

// Job A ahead at L = 8, job B aborted, job C behind. B's candidates read
// and write back buffers of their own.
std::vector<DecJob> race_jobs(Env& env) {
  std::vector<DecJob> jobs = {short_job(env, 2), short_job(env, 2, true), short_job(env, 1)};
  jobs[0].params.l_log2 = 3;
  return jobs;
}

// Cycles after the doorbell, from a run without the abort
struct RaceTiming {
  int64_t last_packet = 0;  // first beat of A's last packet
  int64_t ahead_done  = 0;
  int64_t first_done  = 0;  // record of B's first candidate
  std::vector<std::pair<int64_t, int64_t>> write_backs;  // B's, first AW to last response
};

RaceTiming race_timing(Env& env) {
  env.set_backpressure(0);
  env.mem.config.read_latency_min  = 4;
  env.mem.config.read_latency_max  = 4;
  env.mem.config.write_latency_min = 4;
  env.mem.config.write_latency_max = 4;

  std::vector<DecJob> dry = race_jobs(env);
  for (auto& job : dry) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  uint64_t doorbell = g_cycle;
  for (auto& job : dry) env.fw.send_packets(job);
  for (auto& job : dry) finish_decode(env, job);

  RaceTiming timing;
  timing.last_packet = static_cast<int64_t>(env.llr.packets[dry[0].packet_ids.back()].first_accept - doorbell);
  timing.ahead_done  = static_cast<int64_t>(dry[0].done_cycle - doorbell);
  timing.first_done  = static_cast<int64_t>(
      write_response_cycle(env, dry[1].cands[0].result_addr, dry[1].submit_cycle) - doorbell);
  for (const auto& cand : dry[1].cands) {
    int64_t first = -1, last = -1;
    for (const auto& event : env.mem.write_log) {
      if (event.id != AxiMem::kIdComb || event.cycle_accept < dry[1].submit_cycle) continue;
      if (event.address < cand.comb_addr || event.address >= cand.comb_addr + 256) continue;
      if (first < 0) first = static_cast<int64_t>(event.cycle_accept - doorbell);
      last = static_cast<int64_t>(event.cycle_response - doorbell);
    }
    TB_CHECK(first >= 0, "abort_ahead: no combining write-back of job %u in the run without the abort",
             dry[1].number);
    timing.write_backs.push_back({first, last});
  }
  return timing;
}

// Outcomes of B's candidates over the aborts of a sweep
struct RaceTally {
  int partial     = 0;  // B's first candidate completed ahead of the abort
  int kept        = 0;  // aborted with the buffer written back
  int kept_inside = 0;  // the same, with the abort seen inside the write-back
  int stopped     = 0;  // aborted before the write-back
  int bus_errors  = 0;  // failing write-back reported
  int bus_errors_inside = 0;
  int failing_aborted   = 0;  // failing write-back never started
};

// One abort of B at offset cycles after the doorbell. With fail_write_back
// every write to the buffer of B's first candidate gets SLVERR.
void race_run(Env& env, int64_t offset, bool fail_write_back, RaceTally& tally) {
  std::vector<DecJob> jobs = race_jobs(env);
  DecJob&             b    = jobs[1];
  if (fail_write_back) {
    AxiErrorRange error;
    error.low  = b.cands[0].comb_addr;
    error.high = b.cands[0].comb_addr + 256;
    error.read = false;
    env.mem.add_error(error);
    b.cands[0].expect_status = kCandBusError;
  }
  env.fw.causes_seen = 0;
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  uint64_t start = g_cycle;
  for (auto& job : jobs) env.fw.send_packets(job);
  int64_t wait = offset - static_cast<int64_t>(g_cycle - start);
  if (wait > 0) env.ticks(static_cast<uint64_t>(wait));
  int head = dec_head(env);
  TB_CHECK(head == jobs[0].slot || head == b.slot,
           "abort_ahead: DEC_HEAD %d before the abort at offset %" PRId64 ", job %u already complete", head, offset,
           b.number);
  uint64_t seen       = write_abort(env, b.slot);
  b.expect_job_status = kJobAborted;
  b.abort_race        = true;
  env.fw.wait_decode(b, kWaitLimit);

  // Outcome of each of B's candidates, and whether the front end saw the
  // abort between the first AW of its write-back and the last response
  for (size_t c = 0; c < b.cands.size(); ++c) {
    const CandSpec& cand    = b.cands[c];
    uint32_t        record  = env.mem.read32(cand.result_addr);
    uint32_t        status  = get(record, CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB);
    bool            updated = get(record, CFY_REC_COMB_UPDATED_MASK, CFY_REC_COMB_UPDATED_LSB) != 0;
    uint64_t        first = 0, last = 0;
    for (const auto& event : env.mem.write_log) {
      if (event.id != AxiMem::kIdComb || event.cycle_accept < b.submit_cycle) continue;
      if (event.address < cand.comb_addr || event.address >= cand.comb_addr + 256) continue;
      if (first == 0) first = event.cycle_accept;
      last = event.cycle_response;
    }
    bool inside = first != 0 && seen > first && seen <= last;
    if (c == 0 && status != kCandAborted) ++tally.partial;
    if (fail_write_back && c == 0) {
      if (status == kCandBusError) {
        ++tally.bus_errors;
        tally.bus_errors_inside += inside ? 1 : 0;
      } else if (first == 0) {
        ++tally.failing_aborted;
      } else {
        std::printf("abort_bus_error: ABORT written at offset %" PRId64 " and seen in cycle %" PRIu64
                    ", write-back of job %u cand 0 from AW %" PRIu64 " to its SLVERR response in %" PRIu64
                    ", record status %u with the updated flag %d\n",
                    offset, seen, b.number, first, last, status, updated);
      }
      continue;
    }
    if (status != kCandAborted) continue;
    ++(updated ? tally.kept : tally.stopped);
    tally.kept_inside += updated && inside ? 1 : 0;
  }

  for (auto& job : jobs) finish_decode(env, job);
  env.mem.clear_errors();
  TB_CHECK(!(env.fw.causes_seen & kCauseAbortMissed), "abort_ahead: abort at offset %" PRId64
           " of job %u, queued and not complete, reported missed", offset, b.number);
  check_ring_order(env, {&jobs[0], &jobs[1], &jobs[2]}, "abort_ahead");
}

// Abort of job B at cycles around the first beat of job A's last packet,
// where B's tokens may start, and around A's completion. B cannot complete
// before A, so every abort in the window must take, B's candidates being
// exact up to the first aborted one. Further aborts are swept across each
// of B's write-backs, which must complete whole once started, with the
// updated flag set on the aborted record.
void abort_race(Env& env, int step) {
  RaceTiming timing = race_timing(env);

  // Around A's last packet and completion, then around the record of B's
  // first candidate, which an abort after it leaves exact
  std::vector<int64_t> offsets;
  for (int64_t offset = timing.last_packet - 48; offset <= timing.last_packet + 160; offset += step) {
    offsets.push_back(offset);
  }
  for (int64_t offset : {timing.ahead_done - 16, timing.ahead_done, timing.ahead_done + 16}) offsets.push_back(offset);
  for (int64_t offset : {timing.first_done - 16, timing.first_done, timing.first_done + 16}) offsets.push_back(offset);

  RaceTally tally;
  for (int64_t offset : offsets) race_run(env, offset, false, tally);
  std::printf("abort_ahead: %zu aborts from cycle %" PRId64 " to %" PRId64 " after the doorbell, %d with "
              "candidates decoded ahead of the abort\n",
              offsets.size(), offsets.front(), offsets.back(), tally.partial);

  // The ABORT write starts up to 24 cycles ahead of the first AW, so that
  // the abort is also seen inside the write-back
  int fine   = std::max(1, step / 4);
  int aborts = 0;
  for (const auto& [first, last] : timing.write_backs) {
    for (int64_t offset = first - 24; offset <= last + 4; offset += fine, ++aborts) race_run(env, offset, false, tally);
  }
  std::printf("abort_ahead: %d aborts across B's write-backs (cycles %" PRId64 " to %" PRId64 " and %" PRId64
              " to %" PRId64 "), aborted candidates with the buffer written back %d (%d with the abort seen inside "
              "the write-back), without a write-back %d\n",
              aborts, timing.write_backs[0].first, timing.write_backs[0].second, timing.write_backs[1].first,
              timing.write_backs[1].second, tally.kept, tally.kept_inside, tally.stopped);
  TB_CHECK(tally.kept_inside > 0 && tally.stopped > 0,
           "abort_ahead: %d aborted candidates kept a write-back during which the abort was seen and %d made "
           "none, some of each are needed",
           tally.kept_inside, tally.stopped);
}

// Aborts of job B swept back from after to before a write-back of its first
// candidate that fails with SLVERR. A failed write-back must give BUS_ERROR
// with the updated flag clear, as without the abort, since the buffer is
// undefined.
void abort_bus_error(Env& env, int step) {
  RaceTiming timing = race_timing(env);
  RaceTally  tally;
  int        fine   = std::max(1, step / 4);
  int        aborts = 0;
  const auto& [first, last] = timing.write_backs[0];
  for (int64_t offset = last + 24; offset >= first - 24; offset -= fine, ++aborts) race_run(env, offset, true, tally);
  std::printf("abort_bus_error: %d aborts across a failing write-back (cycles %" PRId64 " to %" PRId64
              "), BUS_ERROR %d (%d with the abort seen inside the write-back), aborted before it %d\n",
              aborts, first, last, tally.bus_errors, tally.bus_errors_inside, tally.failing_aborted);
  TB_CHECK(tally.bus_errors_inside > 0, "abort_bus_error: no abort seen inside a failing write-back");
}

// ============================================================================
// Faults of a job fetched ahead
// ============================================================================

enum class Fault { kFormat, kDescriptorRead, kFirstEntryRead, kSecondEntryRead };

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kFormat: return "malformed descriptor";
    case Fault::kDescriptorRead: return "descriptor SLVERR";
    case Fault::kFirstEntryRead: return "list SLVERR on entry 0";
    default: return "list SLVERR on entry 1";
  }
}

void fault_ahead(Env& env, Fault fault) {
  std::vector<DecJob> jobs = {long_job(env, 3), short_job(env, 3), short_job(env, 2)};
  DecJob& faulty = jobs[1];
  faulty.list_addr = env.fw.alloc(64 * 3, 64);

  AxiErrorRange error;
  error.write = false;
  error.resp  = 2;
  switch (fault) {
    case Fault::kFormat:
      faulty.params.q          = 0;
      faulty.expect_job_status = kJobDescFormat;
      break;
    case Fault::kDescriptorRead:
      error.low                = env.fw.dec.base + 64ULL * ((env.fw.dec.tail + 1) & (env.fw.dec.size() - 1));
      error.high               = error.low + 48;
      error.count              = 1;
      faulty.expect_job_status = kJobDescBus;
      break;
    case Fault::kFirstEntryRead:
      error.low                = faulty.list_addr;
      error.high               = faulty.list_addr + 64;
      faulty.expect_job_status = kJobListBus;
      faulty.entries_read      = 0;
      break;
    case Fault::kSecondEntryRead:
      error.low                = faulty.list_addr + 64;
      error.high               = faulty.list_addr + 128;
      faulty.expect_job_status = kJobListBus;
      faulty.entries_read      = 1;
      break;
  }
  if (fault != Fault::kFormat) env.mem.add_error(error);

  env.fw.causes_seen = 0;
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  for (auto& job : jobs) env.fw.send_packets(job);
  for (auto& job : jobs) finish_decode(env, job);
  env.mem.clear_errors();

  // The faulty job's descriptor read issued before the job ahead completed
  uint64_t slot        = dec_slot_addr(env, faulty);
  auto     descriptor  = reads_at(env, 0, slot, slot + 32, faulty.submit_cycle);
  uint64_t ahead_done  = status_write(env, jobs[0]).accept;
  TB_CHECK(!descriptor.empty() && descriptor.front() < ahead_done,
           "error_ahead (%s): descriptor of job %u read in cycle %" PRIu64 ", not ahead of job %u's status word "
           "in cycle %" PRIu64, fault_name(fault), faulty.number, descriptor.empty() ? 0 : descriptor.front(),
           jobs[0].number, ahead_done);
  TB_CHECK(env.fw.causes_seen & kCauseJobError, "error_ahead (%s): no job error cause", fault_name(fault));
  check_drained(env, faulty, fault_name(fault));
  check_ring_order(env, {&jobs[0], &jobs[1], &jobs[2]}, fault_name(fault));
}

// ============================================================================
// Ring disable and TAIL write with a job fetched ahead
// ============================================================================

// Job A holds back its last tokens while nine jobs are queued behind it.
// The seven behind A are fetched ahead, and the last two are held by the
// limit of jobs in flight. The ring is disabled, the eight fetched jobs
// complete, and the two held jobs stay unfetched until the ring is enabled
// again.
void disable_ahead(Env& env, ReadWatch& watch) {
  std::vector<DecJob> jobs = {long_job(env, 6), short_job(env, 2, true)};
  while (jobs.size() < kJobsInFlight + 2) jobs.push_back(short_job(env, static_cast<int>(jobs.size() % 2) + 1));
  DecJob &ahead = jobs[0], &last_fetched = jobs[kJobsInFlight - 1], &held = jobs[kJobsInFlight];
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  send_some(env, ahead, 0, 2);
  wait_fetched_ahead(env, watch, ahead, last_fetched, "ring_ahead");

  // The limit holds while A keeps its tokens
  env.ticks(500);
  TB_CHECK(fetched_from(env, ahead) == kJobsInFlight && dec_head(env) == ahead.slot,
           "ring_ahead: DEC_FETCH %d and DEC_HEAD %d with job %u holding tokens, %d jobs in flight expected from "
           "slot %d", dec_fetch(env), dec_head(env), ahead.number, static_cast<int>(kJobsInFlight), ahead.slot);

  uint32_t ctrl = env.fw.read(CFY_REG_CTRL);
  env.fw.write(CFY_REG_CTRL, ctrl & ~CFY_CTRL_DEC_ENABLE_MASK);
  uint64_t disabled = g_cycle;
  send_some(env, ahead, 2, ahead.cands.size());
  for (size_t j = 1; j < kJobsInFlight; ++j) env.fw.send_packets(jobs[j]);
  for (size_t j = 0; j < kJobsInFlight; ++j) finish_decode(env, jobs[j]);

  // The held jobs stay unfetched
  env.ticks(3000);
  for (size_t j = kJobsInFlight; j < jobs.size(); ++j) {
    uint64_t slot = dec_slot_addr(env, jobs[j]);
    TB_CHECK(reads_at(env, 0, slot, slot + 32, disabled).empty(),
             "ring_ahead: job %u's descriptor read while the ring is disabled", jobs[j].number);
    TB_CHECK(!get(env.mem.read32(slot + CFY_JOB_STATUS_OFS), CFY_JSW_DONE_MASK, CFY_JSW_DONE_LSB),
             "ring_ahead: job %u completed with the ring disabled", jobs[j].number);
  }
  TB_CHECK(dec_fetch(env) == held.slot && dec_head(env) == held.slot,
           "ring_ahead: DEC_FETCH %d and DEC_HEAD %d with the ring disabled, both %d expected", dec_fetch(env),
           dec_head(env), held.slot);

  env.fw.write(CFY_REG_CTRL, ctrl);
  for (size_t j = kJobsInFlight; j < jobs.size(); ++j) env.fw.send_packets(jobs[j]);
  for (size_t j = kJobsInFlight; j < jobs.size(); ++j) finish_decode(env, jobs[j]);
  std::vector<DecJob*> order;
  for (auto& job : jobs) order.push_back(&job);
  check_ring_order(env, order, "ring_ahead disable");
}

// Job B is fetched ahead of A, then one TAIL write queues C and D. Both are
// fetched ahead too, as the limit is not reached, B's descriptor is not read
// again and every job is exact.
void tail_ahead(Env& env, ReadWatch& watch) {
  std::vector<DecJob> jobs = {long_job(env, 6), short_job(env, 2, true), short_job(env, 1),
                              short_job(env, 2)};
  DecJob &ahead = jobs[0], &behind = jobs[1];
  env.fw.submit(ahead, false);
  env.fw.submit(behind, false);
  env.fw.doorbell_decode();
  send_some(env, ahead, 0, 2);
  wait_fetched_ahead(env, watch, ahead, behind, "ring_ahead");

  env.fw.submit(jobs[2], false);
  env.fw.submit(jobs[3], true);
  uint64_t tail_write = g_cycle;
  wait_fetched_ahead(env, watch, ahead, jobs[3], "ring_ahead");
  send_some(env, ahead, 2, ahead.cands.size());
  for (size_t j = 1; j < jobs.size(); ++j) env.fw.send_packets(jobs[j]);
  for (auto& job : jobs) finish_decode(env, job);

  uint64_t slot = dec_slot_addr(env, behind);
  auto     again = reads_at(env, 0, slot, slot + 32, tail_write);
  TB_CHECK(again.empty(), "ring_ahead: job %u's descriptor read again in cycle %" PRIu64 " after the TAIL write",
           behind.number, again.empty() ? 0 : again.front());
  check_ring_order(env, {&jobs[0], &jobs[1], &jobs[2], &jobs[3]}, "ring_ahead tail");
}

// ============================================================================
// Combining reads of aborted candidates
// ============================================================================

constexpr int kBody = 0;
constexpr int kTail = 1;

struct Burst {
  uint64_t address = 0;
  int      beats   = 0;
  int      part    = kBody;
};

// Bursts of the combining read of N entries at address, in address order:
// four-beat steps from the buffer start, each split at a 4 KB boundary
std::vector<Burst> comb_bursts(uint64_t address, int n) {
  std::vector<Burst> bursts;
  uint64_t           end  = address + 2ULL * n;
  uint64_t           tail = end - 64;
  for (uint64_t at = address; at < end; at += 64) {
    int      part = at < tail ? kBody : kTail;
    uint64_t page = (at | 0xFFF) + 1;
    if (page < at + 64) {
      bursts.push_back({at, static_cast<int>((page - at) / 16), part});
      bursts.push_back({page, static_cast<int>((at + 64 - page) / 16), part});
    } else {
      bursts.push_back({at, 4, part});
    }
  }
  return bursts;
}

// One candidate with the read flag, in list order across the round's jobs
struct Reader {
  DecJob* job   = nullptr;
  int     index = 0;
  int     order = 0;

  // Spec outcome known from the stimulus: the job issued no token before
  // the abort was seen, or the candidate held no bank then
  bool none    = false;
  bool no_tail = false;

  // Observed
  int      status      = -1;
  int      parts       = 0;  // 0 none, 1 body, 2 body and tail
  uint64_t body_accept = 0;
  uint64_t tail_accept = 0;
  uint64_t tail_valid  = 0;

  const CandSpec& cand() const { return job->cands[index]; }
  int             n() const { return 1 << cand().cp.n_log2; }
};

struct AbortTally {
  int      rounds        = 0;
  int      aborted       = 0;  // aborted candidates judged
  int      none          = 0;
  int      body_only     = 0;
  int      body_and_tail = 0;
  int      strict_none   = 0;  // judged against a job that had issued no token
  int      strict_body   = 0;  // body read, judged against a candidate without a bank
  int      late_tails    = 0;  // tails whose ARVALID rose after the abort was seen
  int      missed        = 0;
  uint64_t late_tail_max = 0;

  // Rounds and aborted candidates reading none, the body, both, by trigger
  std::map<int, std::array<int, 4>> by_trigger;
};

// Memory and AXI timing of a round
struct BusTiming {
  int  latency_min;
  int  latency_max;
  int  stall;
  bool interleave;
};

constexpr BusTiming kBusTimings[] = {
    {1, 1, 0, true}, {1, 12, 10, true}, {12, 12, 0, false}, {4, 30, 30, true}, {30, 30, 10, false}};

void set_timing(Env& env, const BusTiming& timing) {
  env.set_backpressure(timing.stall);
  env.mem.config.read_latency_min  = timing.latency_min;
  env.mem.config.read_latency_max  = timing.latency_max;
  env.mem.config.write_latency_min = timing.latency_min;
  env.mem.config.write_latency_max = timing.latency_max;
  env.mem.config.interleave_reads  = timing.interleave;
}

// Fresh buffer of n entries in [-60, 60]. One in four starts 16 to 112
// bytes below a 4 KB boundary, off the 64-byte grid, so that a burst is
// split there.
uint64_t fresh_buffer(Env& env, int n) {
  uint64_t address;
  if (env.rng.chance(25)) {
    uint64_t region = env.fw.alloc(2ULL * n + 8192, 4096);
    int      below  = env.rng.pick(std::vector<int>{1, 2, 3, 5, 6, 7});
    address         = region + 4096 - 16ULL * below;
  } else {
    address = env.fw.alloc(2ULL * n, 64);
  }
  for (int i = 0; i < n; ++i) {
    int16_t value    = static_cast<int16_t>(env.rng.range(-60, 60));
    uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(static_cast<uint16_t>(value) >> 8)};
    env.mem.write_bytes(address + 2ULL * i, bytes, 2);
  }
  env.sb.comb_state.erase(address);
  return address;
}

// Combined candidate of N = 2^n_log2 in a random rate-recovery mode
CandSpec comb_candidate(Env& env, int n_log2, int crc_len, uint32_t crc_poly, bool write_back,
                        uint64_t buffer = 0) {
  int        n = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.crc_len    = crc_len;
  choice.crc_poly   = crc_poly;
  choice.k          = env.rng.range(crc_len + 8, n / 2);
  choice.llr_shift  = env.rng.range(0, 3);
  choice.id         = static_cast<uint16_t>(env.rng.bits(16));
  choice.random_map = true;
  switch (env.rng.range(0, 2)) {
    case 0:
      choice.mode = cfy::RrMode::Repeat;
      choice.e    = env.rng.range(n, 2 * n);
      break;
    case 1:
      choice.mode = cfy::RrMode::Puncture;
      choice.e    = env.rng.range(n * 5 / 8, n);
      break;
    default:
      choice.mode = cfy::RrMode::Shorten;
      choice.e    = env.rng.range(n * 5 / 8, n);
      break;
  }
  CandSpec cand   = make_candidate(make_code(choice, env.rng), env.rng.chance(50) ? 100.0 : 2.0, env.rng);
  cand.comb_read  = true;
  cand.comb_write = write_back;
  cand.comb_addr  = buffer != 0 ? buffer : fresh_buffer(env, n);
  return cand;
}

DecJob comb_job(Env& env, const std::vector<int>& n_log2s, bool write_back, int l_log2, int m_log2) {
  int                   crc_len  = env.rng.pick(std::vector<int>{6, 11, 16});
  uint32_t              crc_poly = crc_poly_for(crc_len, env.rng);
  std::vector<CandSpec> cands;
  for (int n_log2 : n_log2s) cands.push_back(comb_candidate(env, n_log2, crc_len, crc_poly, write_back));
  int q = env.rng.range(1, 1 << (1 << m_log2));
  return make_job(cands, l_log2, m_log2, std::min(q, 4));
}

// ABORT write, returning the cycle in which the front end sees it: the
// second after the APB completion
uint64_t write_abort(Env& env, int slot) {
  ApbAccess access;
  access.write = true;
  access.addr  = CFY_REG_ABORT;
  access.data  = static_cast<uint32_t>(slot);
  env.apb.start(access);
  env.wait_until([&] { return env.apb.done(); }, 1000, "APB write of ABORT");
  ApbAccess result = env.apb.take();
  TB_CHECK(!result.slverr, "ABORT write completed with PSLVERR");
  return result.finish + 2;
}

// Reads of every reader's buffer since the round started, matched against
// the body and tail bursts in list order. A buffer named by several readers
// (a write-back read again by a later job) is read whole by each in turn.
void match_reads(const Env& env, std::vector<Reader>& readers, uint64_t since, const char* what) {
  std::map<uint64_t, std::vector<Reader*>> groups;
  for (auto& reader : readers) groups[reader.cand().comb_addr].push_back(&reader);

  // Order of every matched burst, by its place in the read log
  std::map<size_t, std::pair<int, int>> sequence;
  for (auto& [address, group] : groups) {
    int n = group.front()->n();
    for (Reader* reader : group) {
      TB_CHECK(reader->n() == n, "%s: buffer 0x%010" PRIx64 " named with N %d and %d", what, address, n, reader->n());
    }
    std::vector<Burst>  expected = comb_bursts(address, n);
    std::vector<size_t> events;
    for (size_t i = 0; i < env.mem.read_log.size(); ++i) {
      const AxiReadEvent& event = env.mem.read_log[i];
      if (event.cycle_accept < since) continue;
      if (event.address >= address + 2ULL * n || event.address + 16ULL * event.beats <= address) continue;
      events.push_back(i);
    }
    size_t body_bursts = 0;
    for (const Burst& burst : expected) body_bursts += burst.part == kBody ? 1 : 0;

    size_t position = 0;
    for (Reader* reader : group) {
      size_t matched = 0;
      while (position < events.size() && matched < expected.size()) {
        const AxiReadEvent& event = env.mem.read_log[events[position]];
        const Burst&        want  = expected[matched];
        if (event.id != AxiMem::kIdComb || event.address != want.address || event.beats != want.beats) {
          TB_CHECK(matched == 0 || matched == body_bursts,
                   "%s: job %u cand %d (N %d, buffer 0x%010" PRIx64 "): read ID %d at 0x%010" PRIx64 " of %d beats "
                   "in cycle %" PRIu64 ", expected its %s burst at 0x%010" PRIx64 " of %d beats",
                   what, reader->job->number, reader->index, n, address, event.id, event.address, event.beats,
                   event.cycle_accept, want.part == kBody ? "body" : "tail", want.address, want.beats);
          break;
        }
        if (matched == 0) reader->body_accept = event.cycle_accept;
        if (want.part == kTail && reader->tail_accept == 0) {
          reader->tail_accept = event.cycle_accept;
          reader->tail_valid  = event.cycle_valid;
        }
        sequence[events[position]] = {reader->order, want.part};
        ++matched;
        ++position;
      }
      TB_CHECK(matched == 0 || matched == body_bursts || matched == expected.size(),
               "%s: job %u cand %d (N %d, buffer 0x%010" PRIx64 "): %zu of the %zu body bursts and %zu of the "
               "tail's read, a part is read whole or not at all",
               what, reader->job->number, reader->index, n, address, std::min(matched, body_bursts), body_bursts,
               matched > body_bursts ? matched - body_bursts : 0);
      reader->parts = matched == 0 ? 0 : (matched == body_bursts ? 1 : 2);
    }
    if (position < events.size()) {
      const AxiReadEvent& event = env.mem.read_log[events[position]];
      fail("%s: read ID %d at 0x%010" PRIx64 " of %d beats in cycle %" PRIu64 " on the buffer at 0x%010" PRIx64
           " (N %d) of job %u cand %d, past the parts its readers may make",
           what, event.id, event.address, event.beats, event.cycle_accept, address, n, group.back()->job->number,
           group.back()->index);
    }
  }

  // One buffer at a time in list order, the tail after the body
  std::pair<int, int> last{-1, -1};
  for (const auto& [index, place] : sequence) {
    if (place < last) {
      const AxiReadEvent& event = env.mem.read_log[index];
      const Reader&       later = readers[place.first];
      const Reader&       ahead = readers[last.first];
      fail("%s: %s burst at 0x%010" PRIx64 " of job %u cand %d read in cycle %" PRIu64 " after a %s burst of job %u "
           "cand %d, reads are issued in list order",
           what, place.second == kBody ? "body" : "tail", event.address, later.job->number, later.index,
           event.cycle_accept, last.second == kBody ? "body" : "tail", ahead.job->number, ahead.index);
    }
    last = place;
  }
}

// Spec outcome of every reader once the round's jobs are checked
void judge_reads(Env& env, std::vector<Reader>& readers, const DecJob& aborted, uint64_t seen, bool took,
                 AbortTally& tally, std::array<int, 4>& outcomes, uint64_t since, const char* what) {
  for (auto& reader : readers) {
    reader.status = static_cast<int>(get(env.mem.read32(reader.cand().result_addr), CFY_REC_STATUS_MASK,
                                         CFY_REC_STATUS_LSB));
  }
  match_reads(env, readers, since, what);

  // Fewest parts read so far by a candidate of the aborted job
  int shortest = 2;
  for (auto& reader : readers) {
    bool of_aborted = took && reader.job == &aborted;
    if (!of_aborted || reader.status != kCandAborted) {
      TB_CHECK(reader.parts == 2, "%s: job %u cand %d with status %d read %s of its buffer, the whole is expected",
               what, reader.job->number, reader.index, reader.status, reader.parts == 0 ? "none" : "only the body");
      continue;
    }

    // Aborted candidate
    ++tally.aborted;
    const char* outcome = reader.parts == 0 ? "none" : (reader.parts == 1 ? "the body only" : "body and tail");
    TB_CHECK(!reader.none || reader.parts == 0,
             "%s: job %u cand %d read %s (first burst accepted in cycle %" PRIu64 "), its job had issued no token "
             "when the abort was seen in cycle %" PRIu64,
             what, reader.job->number, reader.index, outcome, reader.body_accept, seen);
    TB_CHECK(!reader.no_tail || reader.parts < 2,
             "%s: job %u cand %d (N %d) read its tail, ARVALID from cycle %" PRIu64 " and accepted in %" PRIu64
             " (body from %" PRIu64 "), though it held no bank when the abort was seen in cycle %" PRIu64,
             what, reader.job->number, reader.index, reader.n(), reader.tail_valid, reader.tail_accept,
             reader.body_accept, seen);
    TB_CHECK(shortest == 2 || reader.parts == 0,
             "%s: job %u cand %d read %s although a candidate ahead of it in the aborted job read %s", what,
             reader.job->number, reader.index, outcome, shortest == 0 ? "none" : "only its body");
    shortest = std::min(shortest, reader.parts);
    ++outcomes[1 + reader.parts];

    if (reader.none) ++tally.strict_none;
    if (reader.no_tail && reader.parts == 1) ++tally.strict_body;
    switch (reader.parts) {
      case 0: ++tally.none; break;
      case 1: ++tally.body_only; break;
      default:
        ++tally.body_and_tail;
        if (reader.tail_valid > seen) {
          ++tally.late_tails;
          tally.late_tail_max = std::max(tally.late_tail_max, reader.tail_valid - seen);
        }
        break;
    }
  }
}

struct LogCursor {
  size_t   next  = 0;
  uint64_t found = 0;
};

enum class AbortAt { kAhead, kHeldBanks, kBody, kTail, kPacket, kDoorbell };

const char* abort_at_name(AbortAt at) {
  switch (at) {
    case AbortAt::kAhead: return "fetched ahead, no token";
    case AbortAt::kHeldBanks: return "both banks held";
    case AbortAt::kBody: return "after a body read";
    case AbortAt::kTail: return "after a tail read";
    case AbortAt::kPacket: return "after a packet starts";
    default: return "after the doorbell";
  }
}

// One round: job A ahead, job B aborted, job C behind. Every candidate
// reads its combining buffer, A and C write theirs back, and C's first
// candidate reads the buffer of A's last.
void abort_round(Env& env, ReadWatch& watch, AbortAt at, const BusTiming& timing, AbortTally& tally) {
  set_timing(env, timing);
  char what[120];
  std::snprintf(what, sizeof what, "abort_comb_reads (%s, latency %d to %d, stalls %d%%)", abort_at_name(at),
                timing.latency_min, timing.latency_max, timing.stall);

  auto sizes = [&](int count) {
    std::vector<int> n_log2s;
    for (int c = 0; c < count; ++c) n_log2s.push_back(env.rng.range(8, 10));
    return n_log2s;
  };

  // A holds back tokens without packets (ahead), fills both banks without
  // packets (held banks), or decodes slowly at N = 1,024 and L = 8
  int a_sent  = 0;
  int a_count = 2;
  std::vector<DecJob> jobs;
  if (at == AbortAt::kAhead) {
    a_sent  = env.rng.range(0, 2);
    a_count = a_sent + 4;
    jobs.push_back(comb_job(env, sizes(a_count), true, env.rng.range(0, 1), 0));
  } else if (at == AbortAt::kHeldBanks) {
    a_count = env.rng.range(1, 2);
    jobs.push_back(comb_job(env, sizes(a_count), true, env.rng.range(0, 2), 1));
  } else {
    jobs.push_back(comb_job(env, std::vector<int>(a_count, 10), true, 3, 1));
  }
  jobs.push_back(comb_job(env, sizes(env.rng.range(2, 4)), false, env.rng.range(0, 2), env.rng.range(0, 2)));
  jobs.push_back(comb_job(env, sizes(env.rng.range(1, 2)), true, env.rng.range(0, 1), 1));
  DecJob &ahead = jobs[0], &aborted = jobs[1], &behind = jobs[2];

  // C's first candidate reads A's last buffer again
  const CandSpec& shared = ahead.cands.back();
  CandSpec        again  = comb_candidate(env, shared.cp.n_log2, behind.params.crc_len, behind.params.crc_poly, true,
                                          shared.comb_addr);
  again.cp.crc_init      = behind.params.crc_init;
  behind.cands.front()   = again;

  std::vector<Reader> readers;
  for (auto* job : {&ahead, &aborted, &behind}) {
    for (size_t c = 0; c < job->cands.size(); ++c) {
      Reader reader;
      reader.job   = job;
      reader.index = static_cast<int>(c);
      reader.order = static_cast<int>(readers.size());
      readers.push_back(reader);
    }
  }

  env.fw.causes_seen = 0;
  uint64_t since     = g_cycle;
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  uint64_t doorbell = g_cycle;

  // Abort trigger
  size_t   target    = static_cast<size_t>(env.rng.range(0, static_cast<int>(aborted.cands.size()) - 1));
  int      delay     = env.rng.range(0, 80);
  uint64_t address   = aborted.cands[target].comb_addr;
  int      n         = 1 << aborted.cands[target].cp.n_log2;
  size_t   log_start = env.mem.read_log.size();
  auto     read_of   = [&](LogCursor& cursor, uint64_t low, uint64_t high) {
    const auto& log = env.mem.read_log;
    if (cursor.next < log_start) cursor.next = log_start;
    for (; cursor.found == 0 && cursor.next < log.size(); ++cursor.next) {
      const AxiReadEvent& event = log[cursor.next];
      if (event.id == AxiMem::kIdComb && event.address >= low && event.address < high) cursor.found = event.cycle_accept;
    }
    return cursor.found;
  };
  uint64_t  status_addr = dec_slot_addr(env, aborted) + CFY_JOB_STATUS_OFS;
  LogCursor status_cursor;
  auto      aborted_done = [&] {
    const auto& log = env.mem.write_log;
    for (; status_cursor.found == 0 && status_cursor.next < log.size(); ++status_cursor.next) {
      const AxiWriteEvent& event = log[status_cursor.next];
      if (event.id == AxiMem::kIdStatus && event.address == status_addr && event.cycle_accept >= since) {
        status_cursor.found = event.cycle_accept;
      }
    }
    return status_cursor.found != 0;
  };

  uint64_t seen = 0;
  switch (at) {
    case AbortAt::kAhead: {
      send_some(env, ahead, 0, a_sent);
      uint64_t slot = dec_slot_addr(env, aborted);
      env.wait_until([&] { return watch.returned(env, 0, slot, slot + 32, since); }, kWaitLimit,
                     "descriptor read of the job fetched ahead");
      env.ticks(static_cast<uint64_t>(env.rng.range(0, 300)));
      seen = write_abort(env, aborted.slot);
      for (auto& cand : aborted.cands) cand.expect_status = kCandAborted;
      for (auto& reader : readers) reader.none = reader.job == &aborted;
      send_some(env, ahead, a_sent, ahead.cands.size());
      break;
    }
    case AbortAt::kHeldBanks: {
      // The candidate third in the round finds both banks held by the two
      // ahead of it, whose packets are not sent before the abort
      size_t first_blocked = a_count == 1 ? 1 : 0;
      target               = first_blocked;
      address              = aborted.cands[target].comb_addr;
      n                    = 1 << aborted.cands[target].cp.n_log2;
      uint64_t  start = g_cycle;
      LogCursor body;
      while (read_of(body, address, address + 2ULL * n) == 0 && g_cycle - start < 20000) env.tick();
      env.ticks(static_cast<uint64_t>(delay));
      seen = write_abort(env, aborted.slot);
      for (auto& cand : aborted.cands) cand.expect_status = kCandAborted;
      for (size_t c = first_blocked; c < aborted.cands.size(); ++c) readers[a_count + c].no_tail = true;
      env.ticks(static_cast<uint64_t>(env.rng.range(0, 400)));
      env.fw.send_packets(ahead);
      break;
    }
    default: {
      env.fw.send_packets(ahead);
      env.fw.send_packets(aborted);
      env.fw.send_packets(behind);
      uint64_t  tail_low = address + 2ULL * n - 64;
      int       packet   = aborted.packet_ids[target];
      uint64_t  wait     = static_cast<uint64_t>(env.rng.range(0, 12000));
      LogCursor cursor;
      auto      fired    = [&] {
        switch (at) {
          case AbortAt::kBody: return read_of(cursor, address, tail_low) != 0;
          case AbortAt::kTail: return read_of(cursor, tail_low, tail_low + 64) != 0;
          case AbortAt::kPacket: return env.llr.packets[packet].first_accept != 0;
          default: return g_cycle - doorbell >= wait;
        }
      };
      env.wait_until([&] { return fired() || aborted_done(); }, kWaitLimit, "abort trigger");
      env.ticks(static_cast<uint64_t>(delay));
      seen = write_abort(env, aborted.slot);
      break;
    }
  }
  if (at == AbortAt::kAhead || at == AbortAt::kHeldBanks) {
    env.fw.send_packets(aborted);
    env.fw.send_packets(behind);
  }

  // Outcome of the abort
  env.fw.wait_decode(aborted, kWaitLimit);
  uint32_t status = get(env.mem.read32(dec_slot_addr(env, aborted) + CFY_JOB_STATUS_OFS), CFY_JSW_STATUS_MASK,
                        CFY_JSW_STATUS_LSB);
  bool     missed = (env.fw.causes_seen & kCauseAbortMissed) != 0;
  bool     took   = status == kJobAborted;
  if (at == AbortAt::kAhead || at == AbortAt::kHeldBanks) {
    TB_CHECK(took && !missed, "%s: job %u status %u, abort-missed %d, it was queued and had no packet", what,
             aborted.number, status, missed);
  }
  if (took) {
    TB_CHECK(!missed, "%s: abort of job %u took and was also reported missed", what, aborted.number);
    aborted.expect_job_status = kJobAborted;
    aborted.expect_completed  = static_cast<int>(aborted.cands.size());
    aborted.abort_race        = at != AbortAt::kAhead && at != AbortAt::kHeldBanks;
  } else {
    TB_CHECK(missed, "%s: job %u completed (status %u) after the abort without abort-missed", what, aborted.number,
             status);
    ++tally.missed;
  }
  env.fw.wait_decode(behind, kWaitLimit);
  for (auto& job : jobs) finish_decode(env, job);
  check_drained(env, aborted, what);
  check_ring_order(env, {&ahead, &aborted, &behind}, what);
  std::array<int, 4>& outcomes = tally.by_trigger[static_cast<int>(at)];
  judge_reads(env, readers, aborted, seen, took, tally, outcomes, since, what);
  ++outcomes[0];
  ++tally.rounds;
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

TB_TEST(jobs_table_rewrite) {
  ReadWatch watch;
  prepare_run(env, watch);
  for (int n_log2 : {9, 7}) {
    uint64_t frozen_addr = env.fw.alloc(128, 16);
    uint64_t map_addr    = env.fw.alloc(32, 16);

    // Same K and address. The second frozen set swaps one frozen and one
    // free position of the first, and the map changes too.
    cfy::CodeParams  first  = code(env.rng, n_log2, 11, (1 << n_log2) / 3);
    cfy::CodeParams  second = first;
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
      jobs.push_back(make_job(cands, 3, 1, 4));
    }
    TB_CHECK(jobs[0].cands[0].cp.frozen != jobs[1].cands[0].cp.frozen, "table_rewrite built equal frozen sets");

    // The tables are rewritten while job A is still outstanding, but only
    // once its reads of them have returned. A reads each address once, so
    // its results must not change, and B, queued while A decodes, must
    // read the new contents.
    DecJob &a = jobs[0], &b = jobs[1];
    env.fw.submit(a);
    env.fw.send_packets(a);
    uint64_t table_bytes = std::max(16, (1 << n_log2) / 8);
    env.wait_until([&] {
      return watch.returned(env, 1, frozen_addr, frozen_addr + table_bytes, a.submit_cycle) &&
             watch.returned(env, 1, map_addr, map_addr + 32, a.submit_cycle);
    }, kWaitLimit, "table reads of job A");
    TB_CHECK(dec_head(env) == a.slot, "table_rewrite: job %u completed before the tables were rewritten", a.number);
    env.fw.submit(b);
    env.fw.send_packets(b);
    TB_CHECK(dec_head(env) == a.slot, "table_rewrite: job %u completed before job %u was queued", a.number,
             b.number);
    for (auto& job : jobs) finish_decode(env, job);

    TB_CHECK(!reads_at(env, 1, frozen_addr, frozen_addr + table_bytes, b.submit_cycle).empty() &&
                 !reads_at(env, 1, map_addr, map_addr + 32, b.submit_cycle).empty(),
             "table_rewrite: job %u did not read its tables anew", b.number);
    auto a_reads = reads_at(env, 1, frozen_addr, frozen_addr + table_bytes, a.submit_cycle);
    TB_CHECK(!a_reads.empty() && a_reads.front() < b.submit_cycle, "table_rewrite: job %u read no table", a.number);
    check_ring_order(env, {&jobs[0], &jobs[1]}, "table_rewrite");
  }
  check_counters(env);
  env.on_sample = nullptr;
}

TB_TEST(jobs_abort_ahead) {
  ReadWatch watch;
  prepare_run(env, watch);
  int rounds = options.large ? 4 : 1;
  for (int round = 0; round < rounds; ++round) abort_held(env, watch);
  abort_race(env, options.large ? 2 : 8);
  check_counters(env);
  env.sb.require_cover({"status 7", "job status 5", "aborted after its write-back started",
                        "aborted before its write-back"});
  env.on_sample = nullptr;
}

TB_TEST(jobs_abort_bus_error) {
  ReadWatch watch;
  prepare_run(env, watch);
  abort_bus_error(env, options.large ? 2 : 8);
  check_counters(env);
  env.sb.require_cover({"status 4", "job status 5"});
  env.on_sample = nullptr;
}

TB_TEST(jobs_error_ahead) {
  ReadWatch watch;
  prepare_run(env, watch);
  for (Fault fault : {Fault::kFormat, Fault::kDescriptorRead, Fault::kFirstEntryRead, Fault::kSecondEntryRead}) {
    fault_ahead(env, fault);
  }
  check_counters(env);
  env.sb.require_cover({"job status 1", "job status 2", "job status 3"});
  env.on_sample = nullptr;
}

TB_TEST(jobs_ring_ahead) {
  ReadWatch watch;
  prepare_run(env, watch);
  disable_ahead(env, watch);
  tail_ahead(env, watch);
  check_counters(env);
  env.on_sample = nullptr;
}

TB_TEST(abort_comb_reads) {
  ReadWatch watch;
  prepare_run(env, watch);
  const std::vector<AbortAt> plan = {AbortAt::kAhead,    AbortAt::kHeldBanks, AbortAt::kBody,   AbortAt::kTail,
                                     AbortAt::kHeldBanks, AbortAt::kBody,      AbortAt::kPacket, AbortAt::kDoorbell,
                                     AbortAt::kAhead,    AbortAt::kHeldBanks, AbortAt::kTail,   AbortAt::kBody,
                                     AbortAt::kHeldBanks, AbortAt::kDoorbell,  AbortAt::kPacket, AbortAt::kBody};
  int        repeats = options.large ? 12 : 3;
  AbortTally tally;
  for (int repeat = 0; repeat < repeats; ++repeat) {
    for (size_t i = 0; i < plan.size(); ++i) {
      abort_round(env, watch, plan[i], kBusTimings[(i + repeat) % std::size(kBusTimings)], tally);
    }
  }
  std::printf("abort_comb_reads: %d rounds, %d aborts missed, %d aborted candidates judged: %d read none (%d of a "
              "job without tokens), %d the body only (%d without a bank), %d body and tail (%d tails requested on "
              "AR after the abort was seen, up to %" PRIu64 " cycles)\n",
              tally.rounds, tally.missed, tally.aborted, tally.none, tally.strict_none, tally.body_only,
              tally.strict_body, tally.body_and_tail, tally.late_tails, tally.late_tail_max);
  for (const auto& [at, counts] : tally.by_trigger) {
    std::printf("abort_comb_reads: abort %-24s %2d rounds, aborted candidates reading none %2d, the body %2d, both %2d\n",
                abort_at_name(static_cast<AbortAt>(at)), counts[0], counts[1], counts[2], counts[3]);
  }
  check_counters(env);
  env.sb.require_cover({"status 7", "job status 5", "combining write-back"});
  TB_CHECK(tally.body_only > 0 && tally.strict_body > 0,
           "abort_comb_reads: %d aborted candidates read their body without their tail, %d of them without a bank, "
           "some of each are needed",
           tally.body_only, tally.strict_body);
  TB_CHECK(tally.strict_none > 0, "abort_comb_reads: no candidate of a job without tokens judged");
  env.on_sample = nullptr;
}

}  // namespace tb
