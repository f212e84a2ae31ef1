// ============================================================================
// tests_jobs.cpp : jobs fetched ahead of the job decoding
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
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

// Abort of job B at cycles around the first beat of job A's last packet,
// where B's tokens may start, and around A's completion. B cannot complete
// before A, so every abort in the window must take, B's candidates being
// exact up to the first aborted one.
void abort_race(Env& env, int step) {
  env.set_backpressure(0);
  env.mem.config.read_latency_min  = 4;
  env.mem.config.read_latency_max  = 4;
  env.mem.config.write_latency_min = 4;
  env.mem.config.write_latency_max = 4;
  // B reads its buffers and writes none back, because a candidate aborted
  // after its write-back started keeps the updated flag with the aborted
  // status, which the scoreboard does not model
  auto make = [&] {
    std::vector<DecJob> jobs = {short_job(env, 2), short_job(env, 2, true), short_job(env, 1)};
    jobs[0].params.l_log2 = 3;
    for (auto& cand : jobs[1].cands) cand.comb_write = false;
    return jobs;
  };

  // Dry run for the timing
  std::vector<DecJob> dry = make();
  for (auto& job : dry) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  uint64_t doorbell = g_cycle;
  for (auto& job : dry) env.fw.send_packets(job);
  for (auto& job : dry) finish_decode(env, job);
  int64_t last_packet = static_cast<int64_t>(env.llr.packets[dry[0].packet_ids.back()].first_accept - doorbell);
  int64_t ahead_done  = static_cast<int64_t>(dry[0].done_cycle - doorbell);
  int64_t first_done  = static_cast<int64_t>(
      write_response_cycle(env, dry[1].cands[0].result_addr, dry[1].submit_cycle) - doorbell);

  // Around A's last packet and completion, then around the record of B's
  // first candidate, which an abort after it leaves exact
  std::vector<int64_t> offsets;
  for (int64_t offset = last_packet - 48; offset <= last_packet + 160; offset += step) offsets.push_back(offset);
  for (int64_t offset : {ahead_done - 16, ahead_done, ahead_done + 16}) offsets.push_back(offset);
  for (int64_t offset : {first_done - 16, first_done, first_done + 16}) offsets.push_back(offset);

  int partial = 0;
  for (int64_t offset : offsets) {
    std::vector<DecJob> jobs = make();
    env.fw.causes_seen       = 0;
    for (auto& job : jobs) env.fw.submit(job, false);
    env.fw.doorbell_decode();
    uint64_t start = g_cycle;
    for (auto& job : jobs) env.fw.send_packets(job);
    int64_t wait = offset - static_cast<int64_t>(g_cycle - start);
    if (wait > 0) env.ticks(static_cast<uint64_t>(wait));
    int head = dec_head(env);
    TB_CHECK(head == jobs[0].slot || head == jobs[1].slot,
             "abort_ahead: DEC_HEAD %d before the abort at offset %" PRId64 ", job %u already complete", head,
             offset, jobs[1].number);
    env.fw.write(CFY_REG_ABORT, jobs[1].slot);
    jobs[1].expect_job_status = kJobAborted;
    jobs[1].abort_race        = true;
    for (auto& job : jobs) finish_decode(env, job);
    TB_CHECK(!(env.fw.causes_seen & kCauseAbortMissed), "abort_ahead: abort at offset %" PRId64
             " of job %u, queued and not complete, reported missed", offset, jobs[1].number);
    check_ring_order(env, {&jobs[0], &jobs[1], &jobs[2]}, "abort_ahead");
    uint32_t first = get(env.mem.read32(jobs[1].cands[0].result_addr), CFY_REC_STATUS_MASK, CFY_REC_STATUS_LSB);
    if (first != kCandAborted) ++partial;
  }
  std::printf("abort_ahead: %zu aborts from cycle %" PRId64 " to %" PRId64 " after the doorbell, %d with "
              "candidates decoded ahead of the abort\n",
              offsets.size(), offsets.front(), offsets.back(), partial);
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
  env.sb.require_cover({"status 7", "job status 5"});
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

}  // namespace tb
