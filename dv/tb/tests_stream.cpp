// ============================================================================
// tests_stream.cpp : LLR stream rate while a bank is free
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>
#include <map>
#include <set>

#include "tests.h"

namespace tb {

namespace {

void fill_buffer(Env& env, uint64_t address, int entries, int low, int high) {
  for (int i = 0; i < entries; ++i) {
    int16_t value    = static_cast<int16_t>(env.rng.range(low, high));
    uint8_t bytes[2] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8)};
    env.mem.write_bytes(address + 2ULL * i, bytes, 2);
  }
  env.sb.comb_state.erase(address);
}

// ============================================================================
// Port monitor
// ============================================================================

// LLR handshakes and the last read beat of every burst, sampled at the ports
// in the cycle the models sample them
struct PortMonitor {
  std::vector<uint64_t>                    accepts;    // cycle of every beat taken
  std::vector<std::pair<uint64_t, size_t>> stalls;     // cycle and beat index
  std::map<int, std::vector<uint64_t>>     read_done;  // last beat per ID, in order
  std::map<int, size_t>                    read_base;  // AR log entries before the start

  void start(Env& env) {
    TB_CHECK(env.mem.outstanding_reads() == 0, "stream rate: reads in flight at the start");
    accepts.clear();
    stalls.clear();
    read_done.clear();
    read_base.clear();
    for (const auto& event : env.mem.read_log) ++read_base[event.id];
    env.on_sample = [this, &env] { sample(env); };
  }

  void stop(Env& env) { env.on_sample = nullptr; }

  void sample(Env& env) {
    Vdut* dut = env.dut;
    if (dut->s_llr_tvalid_i) {
      if (dut->s_llr_tready_o) {
        accepts.push_back(g_cycle);
      } else {
        stalls.push_back({g_cycle, accepts.size()});
      }
    }
    if (dut->m_axi_rvalid_i && dut->m_axi_rready_o && dut->m_axi_rlast_i) {
      read_done[dut->m_axi_rid_i].push_back(g_cycle);
    }
  }

  // Combining reads of each candidate in stream order. Candidates on one
  // buffer read it in list order, each taking the bursts that cover its 2N
  // bytes, so the first and last cycles of candidate c's own read are
  // first[c] and done[c].
  void buffer_reads(const Env& env, const std::vector<const CandSpec*>& cands, std::vector<uint64_t>& first,
                    std::vector<uint64_t>& done) const {
    struct Burst {
      uint64_t address;
      uint64_t bytes;
      uint64_t issue;
      uint64_t done;
    };
    std::vector<Burst> bursts;
    size_t             index = 0;
    auto               base  = read_base.find(AxiMem::kIdComb);
    size_t             skip  = base == read_base.end() ? 0 : base->second;
    auto               ended = read_done.find(AxiMem::kIdComb);
    for (const auto& event : env.mem.read_log) {
      if (event.id != AxiMem::kIdComb) continue;
      if (index++ < skip) continue;
      size_t order = index - 1 - skip;
      TB_CHECK(ended != read_done.end() && order < ended->second.size(),
               "stream rate: combining read at 0x%" PRIx64 " never completed", event.address);
      bursts.push_back({event.address, 16ULL * event.beats, event.cycle_accept, ended->second[order]});
    }
    std::vector<bool> used(bursts.size(), false);
    first.assign(cands.size(), 0);
    done.assign(cands.size(), 0);
    for (size_t c = 0; c < cands.size(); ++c) {
      const CandSpec& cand = *cands[c];
      if (!cand.comb_read) continue;
      uint64_t low = cand.comb_addr, high = low + (2ULL << cand.cp.n_log2), covered = 0;
      for (size_t b = 0; b < bursts.size() && covered < high - low; ++b) {
        if (used[b] || bursts[b].address >= high || bursts[b].address + bursts[b].bytes <= low) continue;
        used[b] = true;
        covered += bursts[b].bytes;
        if (first[c] == 0) first[c] = bursts[b].issue;
        done[c] = std::max(done[c], bursts[b].done);
      }
      TB_CHECK(covered == high - low, "stream rate: combining read of 0x%" PRIx64 " covers %" PRIu64 " of %" PRIu64
               " bytes", low, covered, high - low);
    }
  }

  // AR accept and last data beat of every burst of one ID that touches
  // [low, high) and started after the monitor did
  struct Reads {
    uint64_t first_issue = 0;
    uint64_t last_issue  = 0;
    uint64_t done        = 0;
    int      bursts      = 0;
  };
  Reads reads(const Env& env, int id, uint64_t low, uint64_t high) const {
    Reads  found;
    size_t index = 0;
    auto   base  = read_base.find(id);
    size_t skip  = base == read_base.end() ? 0 : base->second;
    for (const auto& event : env.mem.read_log) {
      if (event.id != id) continue;
      if (index++ < skip) continue;
      if (event.address >= high || event.address + 16ULL * event.beats <= low) continue;
      auto   done  = read_done.find(id);
      size_t order = index - 1 - skip;
      TB_CHECK(done != read_done.end() && order < done->second.size(),
               "stream rate: read of ID %d at 0x%" PRIx64 " never completed", id, event.address);
      if (found.bursts == 0) found.first_issue = event.cycle_accept;
      found.last_issue = std::max(found.last_issue, event.cycle_accept);
      found.done       = std::max(found.done, done->second[order]);
      ++found.bursts;
    }
    return found;
  }
};

// First AW accept and first response of writes of one ID touching [low, high)
uint64_t write_accept(const Env& env, int id, uint64_t low, uint64_t high, uint64_t since,
                      uint64_t* response = nullptr) {
  uint64_t first = 0;
  for (const auto& event : env.mem.write_log) {
    if (event.id != id || event.cycle_accept < since) continue;
    if (event.address >= high || event.address + 16ULL * event.beats <= low) continue;
    if (first == 0 || event.cycle_accept < first) {
      first = event.cycle_accept;
      if (response) *response = event.cycle_response;
    }
  }
  return first;
}

// ============================================================================
// Beats per cycle while a bank is certainly free
// ============================================================================

struct StreamRate {
  uint64_t accepted       = 0;  // beats taken while a bank was free
  uint64_t missed         = 0;  // cycles a beat waited while a bank was free
  uint64_t start_wait     = 0;  // first packet, waiting for the first job's reads
  uint64_t held           = 0;  // cycles a beat waited with no bank certainly free
  uint64_t before_data    = 0;  // misses before the candidate's own reads returned
  uint64_t own_load       = 0;  // waits while the candidate's own buffer loaded
  uint64_t recovery       = 0;  // waits within the rate-recovery limit below N 512
  uint64_t inside         = 0;  // waits past the third beat of a packet, N 512 and above
  int      packets_missed = 0;
  int      first_miss     = -1;
  uint64_t boundary_wait  = 0;  // waits of the first packets of later jobs, counted or not
  uint64_t boundary_max   = 0;
  int      boundary_count = 0;

  // Counted waits by packet, and those before the packet's own tables and
  // buffer had returned
  std::vector<uint64_t> waits;
  std::vector<uint64_t> waits_before_data;
  // Cycle from which a bank is certainly free, by packet
  std::vector<uint64_t> counted_from;
  double   rate() const {
    uint64_t counted = accepted + missed;
    return counted ? static_cast<double>(accepted) / static_cast<double>(counted) : 0.0;
  }
};

// Cycles from the last beat of a combining read to the first packet beat
// that the front end can take (Interface, Section 7.3)
constexpr uint64_t kLoadLatency = 3;

struct RateRules {
  // Waits up to the end of the candidate's own combining read are not
  // counted, as the bank is then held by the candidate itself
  bool own_load = false;
  // Below N 512 a packet may take one cycle per LLR of a bank lane
  bool recovery_limit = false;
  // The same limit counted beat by beat from the candidate's map
  bool lane_limit = false;
  // A wait is charged to the beat the front end holds, two behind the one
  // offered, as TREADY is low only while the two-beat buffer is full. A wait
  // at the first beat of a packet is then a wait between packets, even when
  // the packet ahead is two beats or fewer and sits in the buffer.
  bool front_end = false;
};

struct StreamCand {
  const DecJob*   job   = nullptr;
  const CandSpec* cand  = nullptr;
  int             index = 0;
};

// Cycles a packet below N 512 may wait at the floor of N/32 LLRs per cycle,
// one cycle per beat being the target
uint64_t recovery_budget(const CandSpec& cand) {
  int n = 1 << cand.cp.n_log2;
  if (n >= 512) return 0;
  int      floor  = n / 32;
  uint64_t budget = 0;
  for (int first = 0; first < cand.cp.e; first += 16) {
    int lanes = std::min(16, cand.cp.e - first);
    budget += static_cast<uint64_t>((lanes + floor - 1) / floor - 1);
  }
  return budget;
}

// Cycles a packet below N 512 takes beyond one per beat, from its own map. A
// beat that places several LLRs in one bank lane (position modulo 16) takes
// one cycle per LLR of that lane.
std::vector<uint64_t> lane_excess(const CandSpec& cand) {
  int                   n      = 1 << cand.cp.n_log2;
  int                   sub    = n / 32;
  int                   length = cand.cp.e;
  std::vector<uint64_t> excess;
  for (int first = 0; first < length; first += 16) {
    std::array<int, 16> per_lane{};
    int                 worst = 0;
    for (int e = first; e < std::min(length, first + 16); ++e) {
      int k = e;
      if (cand.cp.mode == cfy::RrMode::Repeat) k = e % n;
      if (cand.cp.mode == cfy::RrMode::Puncture) k = e + n - length;
      int position = cand.cp.map[k / sub] * sub + k % sub;
      worst        = std::max(worst, ++per_lane[position % 16]);
    }
    excess.push_back(n >= 512 ? 0 : static_cast<uint64_t>(worst - 1));
  }
  return excess;
}

uint64_t lane_budget(const CandSpec& cand) {
  uint64_t budget = 0;
  for (uint64_t cycles : lane_excess(cand)) budget += cycles;
  return budget;
}

// Candidates of every job in stream order, packet c being candidate c. A bank
// is certainly free for packet c from the cycle after the record of
// candidate c - 2 has its AW accepted, as the record follows the decode
// that read the bank. This holds across job boundaries. Packet 1 is counted
// from the start. Packet 0 is not counted, as the first job is queued with
// nothing ahead of it and its first packet waits for its own reads and
// checks.
StreamRate measure(const Env& env, const std::vector<DecJob*>& jobs, const PortMonitor& monitor,
                   const char* what, const RateRules& rules) {
  StreamRate rate;

  std::vector<StreamCand> cands;
  for (const DecJob* job : jobs) {
    TB_CHECK(job->packet_ids.size() == job->cands.size(), "stream rate: job %u sent %zu of %zu packets",
             job->number, job->packet_ids.size(), job->cands.size());
    for (size_t c = 0; c < job->cands.size(); ++c) {
      cands.push_back({job, &job->cands[c], static_cast<int>(c)});
    }
  }

  // The monitor against the LLR source's own record
  std::vector<uint64_t> taken;
  std::vector<size_t>   first_beat;
  for (const auto& entry : cands) {
    const auto& packet = env.llr.packets[entry.job->packet_ids[entry.index]];
    int         beats  = (entry.cand->cp.e + 15) / 16;
    TB_CHECK(packet.done && static_cast<int>(packet.accepts.size()) == beats,
             "stream rate: job %u packet %d has %zu of %d beats taken", entry.job->number, entry.index,
             packet.accepts.size(), beats);
    first_beat.push_back(taken.size());
    taken.insert(taken.end(), packet.accepts.begin(), packet.accepts.end());
  }
  TB_CHECK(taken == monitor.accepts, "stream rate: %zu beats seen at the port, %zu by the source",
           monitor.accepts.size(), taken.size());
  first_beat.push_back(taken.size());

  size_t                       count = cands.size();
  std::vector<uint64_t>        counted_from(count, 0);
  std::vector<uint64_t>        data_at(count, 0);
  std::vector<uint64_t>        load_issue, load_done;
  std::vector<const CandSpec*> specs;
  for (const auto& entry : cands) specs.push_back(entry.cand);
  monitor.buffer_reads(env, specs, load_issue, load_done);
  for (size_t c = 0; c < count; ++c) {
    const CandSpec& cand   = *cands[c].cand;
    uint64_t        table  = std::max(16, (1 << cand.cp.n_log2) / 8);
    auto            frozen = monitor.reads(env, 1, cand.frozen_addr, cand.frozen_addr + table);
    auto            map    = monitor.reads(env, 1, cand.map_addr, cand.map_addr + 32);
    data_at[c]             = std::max({frozen.done, map.done, load_done[c]});
    if (c >= 2) {
      const StreamCand& ahead  = cands[c - 2];
      uint64_t          accept = write_accept(env, AxiMem::kIdResult, ahead.cand->result_addr,
                                              ahead.cand->result_addr + 16, ahead.job->submit_cycle);
      TB_CHECK(accept > 0, "stream rate: no record write of job %u candidate %d", ahead.job->number,
               ahead.index);
      counted_from[c] = accept + 1;
    }
  }
  counted_from[0]   = UINT64_MAX;
  rate.counted_from = counted_from;

  // Waits by packet
  std::vector<uint64_t> missed(count, 0);
  std::vector<uint64_t> limited(count, 0);
  std::vector<uint64_t> budget(count, 0);
  std::vector<uint64_t> carried(count, 0);
  std::vector<uint64_t> before(count, 0);
  std::vector<uint64_t> beat_excess;
  for (const auto& entry : cands) {
    std::vector<uint64_t> excess = lane_excess(*entry.cand);
    beat_excess.insert(beat_excess.end(), excess.begin(), excess.end());
  }
  for (size_t c = 0; c < count; ++c) {
    // The front end holds three beats behind the one it works on, so the
    // lag of a slow beat is charged two beats later, and the last two beats
    // ahead carry theirs into this packet
    if (rules.lane_limit && rules.front_end) {
      budget[c] = lane_budget(*cands[c].cand);
      for (size_t beat = first_beat[c] >= 2 ? first_beat[c] - 2 : 0; beat < first_beat[c]; ++beat) {
        budget[c] += beat_excess[beat];
      }
    } else if (rules.lane_limit) {
      budget[c] = lane_budget(*cands[c].cand) + (c ? lane_budget(*cands[c - 1].cand) : 0);
    } else {
      budget[c] = recovery_budget(*cands[c].cand) + (c ? recovery_budget(*cands[c - 1].cand) : 0);
    }
  }
  for (const auto& [cycle, offered] : monitor.stalls) {
    size_t beat = rules.front_end && offered >= 2 ? offered - 2 : offered;
    size_t c    = std::upper_bound(first_beat.begin(), first_beat.end(), beat) - first_beat.begin() - 1;
    TB_CHECK(c < count, "stream rate: beat %zu offered past the list", beat);
    // Inside a packet of N 512 and above, past the two buffered beats and
    // the lag a slower packet ahead leaves in the front end
    bool inside = cands[c].cand->cp.n_log2 >= 9 && beat - first_beat[c] >= 3;
    if (inside && c > 0 && carried[c] < recovery_budget(*cands[c - 1].cand)) {
      ++carried[c];
      inside = false;
    }
    if (inside) {
      ++rate.inside;
      if (rate.inside == 1) {
        const CandSpec& cand = *cands[c].cand;
        std::string     waits;
        for (const auto& [other, index] : monitor.stalls) {
          if (index >= first_beat[c] && index < first_beat[c + 1] && waits.size() < 240) {
            waits += " " + std::to_string(other) + ":" + std::to_string(index - first_beat[c]);
          }
        }
        std::printf("stream_rate: %s, job %u packet %d (N %d E %d mode %d, buffer read %d write %d) waited at "
                    "beat %zu in cycle %" PRIu64 ", first beat taken %" PRIu64 ", waits (cycle:beat)%s, packet "
                    "ahead N %d E %d ended in cycle %" PRIu64 "\n",
                    what, cands[c].job->number, cands[c].index, 1 << cand.cp.n_log2, cand.cp.e,
                    static_cast<int>(cand.cp.mode), cand.comb_read, cand.comb_write, beat - first_beat[c], cycle,
                    taken[first_beat[c]], waits.c_str(), c ? 1 << cands[c - 1].cand->cp.n_log2 : 0,
                    c ? cands[c - 1].cand->cp.e : 0, c ? taken[first_beat[c] - 1] : 0);
      }
    }
    if (cycle < counted_from[c]) {
      if (c == 0) {
        ++rate.start_wait;
      } else {
        ++rate.held;
      }
      continue;
    }
    if (rules.own_load && cands[c].cand->comb_read && cycle <= load_done[c] + kLoadLatency) {
      ++rate.own_load;
      continue;
    }
    if ((rules.recovery_limit || rules.lane_limit) && limited[c] < budget[c]) {
      ++limited[c];
      ++rate.recovery;
      continue;
    }
    ++missed[c];
    if (cycle <= data_at[c]) {
      ++rate.before_data;
      ++before[c];
    }
  }
  // Waits of every later job's first packet, from the packet ahead's last beat
  for (size_t c = 1; c < count; ++c) {
    if (cands[c].index != 0) continue;
    uint64_t wait = taken[first_beat[c]] - taken[first_beat[c] - 1] - 1;
    rate.boundary_wait += wait;
    rate.boundary_max = std::max(rate.boundary_max, wait);
    ++rate.boundary_count;
  }

  for (size_t c = 0; c < count; ++c) {
    uint64_t from = counted_from[c];
    if (rules.own_load && cands[c].cand->comb_read) from = std::max(from, load_done[c] + kLoadLatency + 1);
    for (size_t beat = first_beat[c]; beat < first_beat[c + 1]; ++beat) {
      if (taken[beat] >= from) ++rate.accepted;
    }
    rate.missed += missed[c];
    rate.waits.push_back(missed[c]);
    rate.waits_before_data.push_back(before[c]);
    if (missed[c] == 0) continue;
    ++rate.packets_missed;
    if (rate.first_miss < 0) rate.first_miss = static_cast<int>(c);
  }

  // Waits by packet, then the short case of the first packets that waited
  if (rate.first_miss >= 0) {
    std::string list;
    for (size_t c = 0; c < count; ++c) {
      if (missed[c]) list += " " + std::to_string(c) + ":" + std::to_string(missed[c]);
    }
    std::printf("stream_rate: %s, cycles missed by packet:%s\n", what, list.c_str());
  }
  int shown = 0;
  for (size_t c = 0; c < count && shown < 4; ++c) {
    if (missed[c] == 0) continue;
    ++shown;
    const CandSpec& cand              = *cands[c].cand;
    uint64_t        previous_response = 0;
    if (c >= 1 && cands[c - 1].cand->comb_write) {
      const CandSpec& ahead = *cands[c - 1].cand;
      write_accept(env, AxiMem::kIdComb, ahead.comb_addr, ahead.comb_addr + (2ULL << ahead.cp.n_log2),
                   cands[c - 1].job->submit_cycle, &previous_response);
    }
    std::printf("stream_rate: %s, packet %zu (job %u candidate %d, N %d E %d) waited %" PRIu64
                " cycles: counted from cycle %" PRIu64 ", first beat taken %" PRIu64
                ", last beat %" PRIu64 ", own tables and buffer read by %" PRIu64
                ", buffer read issued %" PRIu64 " and returned %" PRIu64 ", write-back response of packet %zu %" PRIu64
                "\n",
                what, c, cands[c].job->number, cands[c].index, 1 << cand.cp.n_log2, cand.cp.e, missed[c],
                counted_from[c], taken[first_beat[c]], taken[first_beat[c + 1] - 1], data_at[c],
                load_issue[c], load_done[c], c ? c - 1 : 0, previous_response);
    std::string waits;
    for (const auto& [cycle, offered] : monitor.stalls) {
      size_t beat = rules.front_end && offered >= 2 ? offered - 2 : offered;
      if (beat >= first_beat[c] && beat < first_beat[c + 1] && cycle >= counted_from[c] && waits.size() < 200) {
        waits += " " + std::to_string(cycle) + ":" + std::to_string(beat - first_beat[c]);
      }
    }
    std::printf("stream_rate: %s, packet %zu counted waits (cycle:beat)%s\n", what, c, waits.c_str());
  }
  return rate;
}

// Queue every job with one TAIL write before the first packet is sent, so
// every job after the first is queued in time, then watch the ports until
// the last job's status word
StreamRate run_jobs(Env& env, std::vector<DecJob>& jobs, const char* what, const RateRules& rules,
                    PortMonitor& monitor) {
  monitor.start(env);
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  for (auto& job : jobs) env.fw.send_packets(job);
  for (auto& job : jobs) finish_decode(env, job);
  monitor.stop(env);

  // Job status words in ring order
  uint64_t previous = 0;
  for (const auto& job : jobs) {
    uint64_t response = 0;
    uint64_t address  = dec_slot_addr(env, job) + CFY_JOB_STATUS_OFS;
    TB_CHECK(write_accept(env, AxiMem::kIdStatus, address, address + 16, job.submit_cycle, &response) > 0,
             "stream rate: no status word of job %u", job.number);
    TB_CHECK(response > previous, "stream rate: status word of job %u answered in cycle %" PRIu64
             ", before that of the job ahead (%" PRIu64 ")", job.number, response, previous);
    previous = response;
  }

  std::vector<DecJob*> order;
  for (auto& job : jobs) order.push_back(&job);
  return measure(env, order, monitor, what, rules);
}

StreamRate run_jobs(Env& env, std::vector<DecJob>& jobs, const char* what, const RateRules& rules) {
  PortMonitor monitor;
  return run_jobs(env, jobs, what, rules, monitor);
}

// ============================================================================
// Blind-search list at N = E = 128
// ============================================================================

constexpr int kListSize = 32;
constexpr int kValid    = 4;

DecJob stream_list(Env& env, const JobParams& params, bool combine) {
  std::set<int> valid;
  while (static_cast<int>(valid.size()) < kValid) valid.insert(env.rng.range(0, kListSize - 1));
  std::set<uint16_t> ids;
  DecJob             job;
  job.params = params;
  for (int c = 0; c < kListSize; ++c) {
    uint16_t id;
    do id = static_cast<uint16_t>(env.rng.bits(16));
    while (!ids.insert(id).second);
    CodeChoice choice;
    choice.n_log2     = 7;
    choice.e          = 128;
    choice.mode       = cfy::RrMode::Repeat;
    choice.crc_len    = params.crc_len;
    choice.crc_poly   = params.crc_poly;
    choice.crc_init   = params.crc_init;
    choice.id         = id;
    choice.k          = env.rng.range(25, 100);
    choice.random_map = true;
    cfy::CodeParams cp = make_code(choice, env.rng);

    CandSpec cand;
    if (valid.count(c)) {
      cand = make_candidate(cp, 100.0, env.rng);
    } else {
      cand     = make_candidate(cp, 0.0, env.rng);
      cand.llr = noise_only(cp.e, env.rng);
    }

    // Own tables and buffer at fresh addresses
    cand.frozen_addr = env.fw.alloc(128, 16);
    cand.map_addr    = env.fw.alloc(32, 16);
    if (combine) {
      cand.comb_read  = true;
      cand.comb_write = true;
      cand.comb_addr  = env.fw.alloc(2ULL * 128, 16);
      if (valid.count(c)) {
        fill_buffer(env, cand.comb_addr, 128, 0, 0);
      } else {
        fill_buffer(env, cand.comb_addr, 128, -100, 100);
      }
    }
    job.cands.push_back(cand);
  }
  return job;
}

// Two lists queued back to back, so the second list's first packet and
// the second packet of each list are counted
StreamRate run_lists(Env& env, const JobParams& params, bool combine) {
  std::vector<DecJob> jobs = {stream_list(env, params, combine), stream_list(env, params, combine)};
  char                what[64];
  std::snprintf(what, sizeof what, "L %d M %d %s", 1 << params.l_log2, 1 << params.m_log2,
                combine ? "combined" : "tables only");

  std::set<uint64_t> addresses;
  for (const auto& job : jobs) {
    for (const auto& cand : job.cands) {
      TB_CHECK(addresses.insert(cand.frozen_addr).second && addresses.insert(cand.map_addr).second,
               "stream rate: table address shared");
      if (combine) TB_CHECK(addresses.insert(cand.comb_addr).second, "stream rate: buffer shared");
    }
  }

  uint64_t   pass_before = env.sb.crc_pass_seen;
  RateRules  rules;
  rules.own_load         = true;
  rules.lane_limit       = true;
  StreamRate rate        = run_jobs(env, jobs, what, rules);
  uint64_t   first       = env.llr.packets[jobs.front().packet_ids.front()].first_accept;
  uint64_t   last        = env.llr.packets[jobs.back().packet_ids.back()].last_accept;

  std::printf("stream_rate: %s, 2 lists of %d candidates N 128 E 128, %" PRIu64 " beats taken in %" PRIu64
              " cycles with a bank free, %.3f beats per cycle, target 1\n",
              what, kListSize, rate.accepted, rate.accepted + rate.missed, rate.rate());
  std::printf("stream_rate: %s, all waits included, %d beats in %" PRIu64 " cycles from the first "
              "beat to the last\n",
              what, 2 * kListSize * 8, last - first + 1);
  std::printf("stream_rate: %s, %" PRIu64 " cycles missed on %d packets (%" PRIu64 " before the "
              "packet's own tables and buffer were read), %" PRIu64 " cycles held with no bank "
              "certainly free, %" PRIu64 " cycles of the first job's start not counted, %" PRIu64
              " CRC passes\n",
              what, rate.missed, rate.packets_missed, rate.before_data, rate.held, rate.start_wait,
              env.sb.crc_pass_seen - pass_before);
  return rate;
}

// ============================================================================
// Jobs of 1, 2 and 32 candidates back to back
// ============================================================================

struct Mix {
  int  n_log2;
  bool puncture;
  int  comb;         // 0 none, 1 fresh buffer, 2 buffer of the candidate ahead
  int  long_chance;  // percent of repetitions of 2 to 8 times N
};

CandSpec mixed_candidate(Env& env, const JobParams& params, const Mix& mix, const CandSpec* ahead) {
  int        n = 1 << mix.n_log2;
  CodeChoice choice;
  choice.n_log2     = mix.n_log2;
  choice.mode       = mix.puncture ? cfy::RrMode::Puncture : cfy::RrMode::Repeat;
  choice.e          = mix.puncture ? n - env.rng.range(1, n / 8) : n + env.rng.range(0, n / 2);

  // Some long repetitions, whose packets outlast a decode and so leave a
  // bank free
  if (!mix.puncture && env.rng.chance(mix.long_chance)) choice.e = std::min(8192, n * env.rng.range(2, 8));
  choice.llr_shift  = env.rng.range(0, 1);
  choice.crc_len    = params.crc_len;
  choice.crc_poly   = params.crc_poly;
  choice.crc_init   = params.crc_init;
  choice.id         = static_cast<uint16_t>(env.rng.bits(16));
  choice.k          = env.rng.range(params.crc_len + 1, n / 2);
  choice.random_map = true;
  CandSpec cand     = make_candidate(make_code(choice, env.rng), 6.0, env.rng);

  // Own tables at fresh addresses, and a buffer of its own or the one the
  // candidate ahead writes back
  cand.frozen_addr = env.fw.alloc(128, 16);
  cand.map_addr    = env.fw.alloc(32, 16);
  if (mix.comb == 2 && ahead && ahead->comb_write) {
    cand.comb_addr  = ahead->comb_addr;
    cand.comb_read  = true;
    cand.comb_write = true;
  } else if (mix.comb != 0) {
    cand.comb_addr  = env.fw.alloc(2ULL * n, 16);
    cand.comb_read  = true;
    cand.comb_write = env.rng.chance(50);
    fill_buffer(env, cand.comb_addr, n, -60, 60);
  }
  return cand;
}

DecJob mixed_job(Env& env, int candidates, int l_log2, const CandSpec* ahead) {
  DecJob job;
  job.params.l_log2   = l_log2;
  job.params.m_log2   = 2;
  job.params.q        = 4;
  job.params.crc_len  = 11;
  job.params.crc_poly = crc_poly_for(11, env.rng);
  job.params.crc_init = static_cast<uint32_t>(env.rng.bits(11));
  for (int c = 0; c < candidates; ++c) {
    Mix mix;
    // Mostly short codes in long lists. Short jobs mostly carry long
    // packets at N 512 and above, so the stream rather than the decoder
    // sets the pace across their boundaries.
    bool short_job  = candidates <= 2;
    mix.n_log2      = short_job ? (env.rng.chance(60) ? env.rng.range(9, 10) : env.rng.range(5, 8))
                                : env.rng.pick(std::vector<int>{5, 6, 7, 7, 8, 8, 9, 10});
    mix.puncture    = env.rng.chance(short_job ? 20 : 40);
    mix.long_chance = short_job ? 70 : 30;
    mix.comb     = env.rng.chance(50) ? 0 : (env.rng.chance(50) ? 1 : 2);
    const CandSpec* before = job.cands.empty() ? ahead : &job.cands.back();
    if (mix.comb == 2 && before && before->comb_write) mix.n_log2 = before->cp.n_log2;
    job.cands.push_back(mixed_candidate(env, job.params, mix, before));
  }
  return job;
}

// ============================================================================
// Jobs of one and two candidates
// ============================================================================

// A short code with its own tables at fresh addresses, so that every token
// needs its own entry, frozen set and map. A noise frame stops within its
// first symbols when the job sets an early-termination threshold, and the
// decoder then frees the banks faster than two jobs in flight can be
// fetched. Packets of 4 to 12 beats last about as long as such a decode.
CandSpec chain_candidate(Env& env, const JobParams& params) {
  int        n_log2 = params.et && env.rng.chance(60) ? 5 : env.rng.range(5, 7);
  int        n      = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.mode       = env.rng.chance(25) ? cfy::RrMode::Puncture : cfy::RrMode::Repeat;
  if (choice.mode == cfy::RrMode::Puncture) {
    choice.e = n - env.rng.range(1, n / 8);
  } else {
    choice.e = std::max(n, 16 * env.rng.range(4, 12) - env.rng.range(0, 15));
  }
  choice.llr_shift  = env.rng.range(0, 1);
  choice.crc_len    = params.crc_len;
  choice.crc_poly   = params.crc_poly;
  choice.crc_init   = params.crc_init;
  choice.id         = static_cast<uint16_t>(env.rng.bits(16));
  choice.k          = env.rng.range(params.crc_len + 1, n / 2);
  choice.random_map = true;
  cfy::CodeParams cp = make_code(choice, env.rng);
  if (params.et == 0) return make_candidate(cp, env.rng.chance(50) ? 100.0 : 5.0, env.rng);
  CandSpec cand = make_candidate(cp, 0.0, env.rng);
  cand.llr      = noise_only(cp.e, env.rng);
  return cand;
}

// Most jobs stop early on noise, at any M and q
DecJob chain_job(Env& env, int candidates) {
  DecJob job;
  job.params.l_log2   = 0;
  job.params.et       = env.rng.chance(85) ? 1 : 0;
  job.params.m_log2   = job.params.et && env.rng.chance(50) ? 2 : env.rng.range(0, 2);
  job.params.q        = env.rng.range(1, 1 << (1 << job.params.m_log2));
  job.params.crc_len  = env.rng.pick(std::vector<int>{6, 11});
  job.params.crc_poly = crc_poly_for(job.params.crc_len, env.rng);
  job.params.crc_init = static_cast<uint32_t>(env.rng.bits(job.params.crc_len));
  for (int c = 0; c < candidates; ++c) job.cands.push_back(chain_candidate(env, job.params));
  return job;
}

// ============================================================================
// Jobs of one and two candidates with long packets
// ============================================================================

// A short code repeated eight times, with its own tables. A noise frame
// stops within its first symbols when the job sets an early-termination
// threshold, so the decoder frees the banks sooner than the packets end.
CandSpec long_packet_candidate(Env& env, const JobParams& params) {
  int        n_log2 = env.rng.range(5, 7);
  int        n      = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.mode       = cfy::RrMode::Repeat;
  choice.e          = 8 * n;
  choice.llr_shift  = env.rng.range(0, 1);
  choice.crc_len    = params.crc_len;
  choice.crc_poly   = params.crc_poly;
  choice.crc_init   = params.crc_init;
  choice.id         = static_cast<uint16_t>(env.rng.bits(16));
  choice.k          = env.rng.range(params.crc_len + 1, n / 2);
  choice.random_map = true;
  cfy::CodeParams cp = make_code(choice, env.rng);
  if (params.et == 0) return make_candidate(cp, env.rng.chance(70) ? 100.0 : -6.0, env.rng);
  CandSpec cand = make_candidate(cp, 0.0, env.rng);
  cand.llr      = noise_only(cp.e, env.rng);
  return cand;
}

// Most jobs stop early on noise
DecJob long_packet_job(Env& env, int candidates) {
  DecJob job;
  job.params.et       = env.rng.chance(80) ? 1 : 0;
  job.params.l_log2   = job.params.et ? 0 : env.rng.range(0, 1);
  job.params.m_log2   = env.rng.range(0, 2);
  job.params.q        = env.rng.range(1, 1 << (1 << job.params.m_log2));
  job.params.crc_len  = env.rng.pick(std::vector<int>{6, 11});
  job.params.crc_poly = crc_poly_for(job.params.crc_len, env.rng);
  job.params.crc_init = static_cast<uint32_t>(env.rng.bits(job.params.crc_len));
  for (int c = 0; c < candidates; ++c) job.cands.push_back(long_packet_candidate(env, job.params));
  return job;
}

// A job of one candidate and a job whose first candidate fails its entry
// check, queued with one TAIL write while the block is idle. The failed
// candidate reads no tables, so it waits behind the job ahead's candidate
// ready to leave the table stage, and its token follows that candidate's
// token in the cycle the front end takes it (c_token_across_jobs).
void boundary_pair(Env& env) {
  std::vector<DecJob> jobs = {long_packet_job(env, 1), long_packet_job(env, 2)};
  CandSpec&           failed = jobs[1].cands[0];
  failed.cp.k                = (1 << failed.cp.n_log2) + 1;
  TB_CHECK(!Scoreboard::entry_error(failed, jobs[1].params).empty(),
           "jobs_long_packets: first candidate meant to fail its entry check passes it");
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  for (auto& job : jobs) env.fw.send_packets(job);
  for (auto& job : jobs) finish_decode(env, job);
}

// AR accept of a job's descriptor and the last beats of the reads its first
// token needs, one after another
struct FirstReads {
  uint64_t fetch      = 0;
  uint64_t descriptor = 0;
  uint64_t entry      = 0;
  uint64_t tables     = 0;
};

FirstReads first_reads(const Env& env, const PortMonitor& monitor, const DecJob& job) {
  const CandSpec& cand   = job.cands.front();
  uint64_t        slot   = dec_slot_addr(env, job);
  uint64_t        table  = std::max(16, (1 << cand.cp.n_log2) / 8);
  auto            desc   = monitor.reads(env, 0, slot, slot + 32);
  auto            entry  = monitor.reads(env, 0, job.list_addr, job.list_addr + CFY_CAND_ENTRY_BYTES);
  auto            frozen = monitor.reads(env, 1, cand.frozen_addr, cand.frozen_addr + table);
  auto            map    = monitor.reads(env, 1, cand.map_addr, cand.map_addr + 32);
  TB_CHECK(desc.bursts > 0 && entry.bursts > 0 && frozen.bursts > 0 && map.bursts > 0,
           "jobs_short_chain: job %u read its descriptor %d, entry %d, frozen set %d and map %d times", job.number,
           desc.bursts, entry.bursts, frozen.bursts, map.bursts);
  FirstReads found;
  found.fetch      = desc.first_issue;
  found.descriptor = desc.done;
  found.entry      = entry.done;
  found.tables     = std::max(frozen.done, map.done);
  return found;
}

// ============================================================================
// Token interval
// ============================================================================

constexpr int kTokenList = 64;

// Candidates at N = 128 whose own map or frozen set fails its check. Each
// token still needs its entry and both tables, but takes no bank, and its
// one-beat packet is discarded at one beat per cycle, so the first beats
// follow the tokens rather than the decoder.
DecJob token_list(Env& env) {
  DecJob job;
  job.params.l_log2   = 0;
  job.params.m_log2   = 2;
  job.params.q        = 4;
  job.params.crc_len  = 6;
  job.params.crc_poly = crc_poly_for(6, env.rng);
  job.params.crc_init = static_cast<uint32_t>(env.rng.bits(6));
  for (int c = 0; c < kTokenList; ++c) {
    CodeChoice choice;
    choice.n_log2     = 7;
    choice.mode       = cfy::RrMode::Puncture;
    choice.e          = 16;
    choice.crc_len    = job.params.crc_len;
    choice.crc_poly   = job.params.crc_poly;
    choice.crc_init   = job.params.crc_init;
    choice.id         = static_cast<uint16_t>(env.rng.bits(16));
    choice.k          = env.rng.range(7, 12);
    choice.random_map = true;
    CandSpec cand     = make_candidate(make_code(choice, env.rng), 100.0, env.rng);

    // A repeated map entry, or one more free position than K
    if (c % 2 == 0) {
      cand.cp.map[1] = cand.cp.map[0];
    } else {
      auto frozen = std::find(cand.cp.frozen.begin(), cand.cp.frozen.end(), 1);
      TB_CHECK(frozen != cand.cp.frozen.end(), "jobs_token_rate: no frozen position at K %d", cand.cp.k);
      *frozen = 0;
    }
    job.cands.push_back(cand);
  }
  return job;
}

struct TokenInterval {
  uint64_t span   = 0;  // front end's first beat of packet 1 to that of the last
  uint64_t tables = 0;  // last table beat of candidate 1 to that of the last
  uint64_t worst  = 0;
  size_t   where  = 0;  // packet that ends the longest interval
  int      count  = 0;
};

// First-beat intervals of one list of one-beat packets. The source offers
// every beat from the start, so each cycle before a first beat must show at
// the port as a wait, and the front end takes beat b when the port takes
// beat b + 2. Packet 0 is left out, as its token waits for the descriptor.
TokenInterval token_interval(const Env& env, const PortMonitor& monitor, const DecJob& job) {
  std::map<uint64_t, uint64_t> waits;  // stall cycles by the beat offered
  for (const auto& [cycle, beat] : monitor.stalls) ++waits[beat];

  TokenInterval         found;
  std::vector<uint64_t> taken, tables;
  for (size_t c = 0; c < job.cands.size(); ++c) {
    const auto& packet = env.llr.packets[job.packet_ids[c]];
    TB_CHECK(packet.done && packet.accepts.size() == 1, "jobs_token_rate: job %u packet %zu has %zu beats taken",
             job.number, c, packet.accepts.size());
    auto   at   = std::lower_bound(monitor.accepts.begin(), monitor.accepts.end(), packet.first_accept);
    size_t beat = at - monitor.accepts.begin();
    TB_CHECK(at != monitor.accepts.end() && *at == packet.first_accept,
             "jobs_token_rate: beat of cycle %" PRIu64 " not seen at the port", packet.first_accept);
    if (beat > 0) {
      uint64_t gap     = packet.first_accept - monitor.accepts[beat - 1] - 1;
      uint64_t offered = waits.count(beat) ? waits.at(beat) : 0;
      TB_CHECK(offered == gap, "jobs_token_rate: job %u packet %zu offered for %" PRIu64 " of the %" PRIu64
               " cycles before it was taken", job.number, c, offered, gap);
    }
    if (beat + 2 < monitor.accepts.size()) taken.push_back(monitor.accepts[beat + 2]);

    const CandSpec& cand   = job.cands[c];
    auto            frozen = monitor.reads(env, 1, cand.frozen_addr, cand.frozen_addr + 16);
    auto            map    = monitor.reads(env, 1, cand.map_addr, cand.map_addr + 32);
    TB_CHECK(frozen.bursts > 0 && map.bursts > 0, "jobs_token_rate: job %u candidate %zu read its frozen set %d "
             "and its map %d times", job.number, c, frozen.bursts, map.bursts);
    tables.push_back(std::max(frozen.done, map.done));
  }

  for (size_t c = 2; c < taken.size(); ++c) {
    uint64_t interval = taken[c] - taken[c - 1];
    if (interval > found.worst) {
      found.worst = interval;
      found.where = c;
    }
    ++found.count;
  }
  TB_CHECK(found.count > 0, "jobs_token_rate: no interval measured in job %u", job.number);
  found.span   = taken[found.count + 1] - taken[1];
  found.tables = tables[found.count + 1] - tables[1];
  return found;
}

}  // namespace

// ============================================================================
// Stream at one beat per cycle
// ============================================================================

// The blind-search list at L 8 and M 4, and again at L 1, whose shorter
// decode frees the banks sooner, each as two lists queued back to back
TB_TEST(stream_rate) {
  bring_up(env);
  env.llr.gap_percent = 0;

  JobParams params;
  params.m_log2   = 2;
  params.q        = 4;
  params.crc_len  = 24;
  params.crc_poly = crc_poly_for(24, env.rng);
  params.crc_init = static_cast<uint32_t>(env.rng.bits(24));

  struct Row {
    std::string name;
    StreamRate  rate;
  };
  std::vector<Row> rows;
  for (int l_log2 : {3, 0}) {
    params.l_log2 = l_log2;
    for (bool combine : {true, false}) {
      StreamRate rate = run_lists(env, params, combine);
      rows.push_back({"L " + std::to_string(1 << l_log2) + (combine ? " combined" : " tables only"), rate});
    }
  }
  check_counters(env);
  env.sb.require_cover({"combining read", "combining write-back", "N 128"});

  std::printf("stream_rate: beats per cycle while a bank is free, target 1\n");
  std::printf("  lists              beats  cycles  missed  packets  rate\n");
  uint64_t missed = 0;
  for (const auto& row : rows) {
    std::printf("  %-17s  %5" PRIu64 "  %6" PRIu64 "  %6" PRIu64 "  %7d  %.3f\n", row.name.c_str(),
                row.rate.accepted, row.rate.accepted + row.rate.missed, row.rate.missed,
                row.rate.packets_missed, row.rate.rate());
    missed += row.rate.missed;
  }
  TB_CHECK(missed == 0, "stream_rate: the LLR stream waited %" PRIu64 " cycles with a bank free, "
           "target 1 beat per cycle", missed);
}

// Jobs of 1, 2 and 32 candidates queued back to back at read latencies of
// 1, 12 and 30 cycles. N runs from 32 to 1,024 with repetition, puncturing,
// fresh and shared combining buffers and own tables per candidate. The rate
// is checked at 1 and 12 cycles. At 30 cycles it is printed, and only the
// waits inside packets of N 512 and above are checked.
TB_TEST(jobs_back_to_back) {
  bring_up(env);
  env.set_backpressure(0);

  const std::vector<int> sizes = {1, 2, 1, 32, 1, 1, 2, 2, 1, 1, 32, 2, 1, 1};
  RateRules              rules;
  rules.own_load       = true;
  rules.recovery_limit = true;

  struct Row {
    int        latency;
    int        candidates;
    StreamRate rate;
  };
  std::vector<Row> rows;
  for (int latency : {1, 12, 30}) {
    env.mem.config.read_latency_min = latency;
    env.mem.config.read_latency_max = latency;

    std::vector<DecJob> jobs;
    int                 candidates = 0;
    for (size_t j = 0; j < sizes.size(); ++j) {
      const CandSpec* ahead = jobs.empty() ? nullptr : &jobs.back().cands.back();
      jobs.push_back(mixed_job(env, sizes[j], sizes[j] <= 2 ? 0 : static_cast<int>(j % 2), ahead));
      candidates += sizes[j];
    }
    char what[48];
    std::snprintf(what, sizeof what, "read latency %d", latency);
    StreamRate rate = run_jobs(env, jobs, what, rules);
    rows.push_back({latency, candidates, rate});

    uint64_t first = env.llr.packets[jobs.front().packet_ids.front()].first_accept;
    uint64_t last  = env.llr.packets[jobs.back().packet_ids.back()].last_accept;
    uint64_t beats = 0;
    for (const auto& job : jobs) {
      for (const auto& cand : job.cands) beats += (cand.cp.e + 15) / 16;
    }
    std::printf("jobs_back_to_back: %s, %zu jobs, %d candidates, %" PRIu64 " beats in %" PRIu64
                " cycles from the first beat to the last\n",
                what, jobs.size(), candidates, beats, last - first + 1);
    std::printf("jobs_back_to_back: %s, %" PRIu64 " cycles missed on %d packets (%" PRIu64
                " before the packet's own tables and buffer were read), %" PRIu64
                " held with no bank certainly free, %" PRIu64 " while the own buffer loaded, %" PRIu64
                " within the rate-recovery limit, %" PRIu64 " of the first job's start\n",
                what, rate.missed, rate.packets_missed, rate.before_data, rate.held, rate.own_load,
                rate.recovery, rate.start_wait);
    std::printf("jobs_back_to_back: %s, first packets of %d later jobs waited %" PRIu64
                " cycles after the packet ahead, at most %" PRIu64 ", counted or not\n",
                what, rate.boundary_count, rate.boundary_wait, rate.boundary_max);
  }
  check_counters(env);
  env.sb.require_cover({"combining read", "combining write-back", "mode 0", "mode 1", "N 32", "N 1024"});

  std::printf("jobs_back_to_back: beats per cycle while a bank is free, target 1 up to 12 cycles\n");
  std::printf("  latency  candidates  beats  cycles  missed  packets  rate   inside\n");
  for (const auto& row : rows) {
    std::printf("  %7d  %10d  %5" PRIu64 "  %6" PRIu64 "  %6" PRIu64 "  %7d  %.3f  %6" PRIu64 "\n",
                row.latency, row.candidates, row.rate.accepted, row.rate.accepted + row.rate.missed,
                row.rate.missed, row.rate.packets_missed, row.rate.rate(), row.rate.inside);
  }
  for (const auto& row : rows) {
    TB_CHECK(row.rate.inside == 0, "jobs_back_to_back: at read latency %d the LLR stream waited %" PRIu64
             " cycles inside packets of N 512 and above", row.latency, row.rate.inside);
    if (row.latency > 12) continue;
    TB_CHECK(row.rate.missed == 0, "jobs_back_to_back: at read latency %d the LLR stream waited %" PRIu64
             " cycles with a bank free, first in packet %d, target 1 beat per cycle", row.latency,
             row.rate.missed, row.rate.first_miss);
  }
}

// Jobs of one or two candidates at N = 32 to 128 and L = 1, each candidate
// with its own tables, queued with one TAIL write before the first packet
// at read latencies of 1, 12 and 30 cycles. Waits are charged to the beat
// the front end holds, and every packet but the first is counted while a
// bank is certainly free. Up to 12 cycles the first packet of every later
// job must not wait, and at 30 cycles the waits for tokens are printed.
TB_TEST(jobs_short_chain) {
  bring_up(env, 6);
  env.set_backpressure(0);

  const int              jobs_per_run = 60;
  const std::vector<int> latencies    = options.large ? std::vector<int>{1, 4, 8, 12, 20, 30}
                                                      : std::vector<int>{1, 12, 30};
  RateRules              rules;
  rules.lane_limit = true;
  rules.front_end  = true;

  struct Row {
    int         latency;
    int         candidates;
    StreamRate  rate;
    int         checked      = 0;  // first packets of later jobs taken at once or judged
    int         first_waited = 0;  // first packets of later jobs with counted waits
    uint64_t    first_cycles = 0;
    uint64_t    first_worst  = 0;
    int         other_waited = 0;  // later packets of a job with counted waits
    uint64_t    other_cycles = 0;
    std::string first_fail;
  };
  std::vector<Row> rows;
  for (int latency : latencies) {
    env.mem.config.read_latency_min = latency;
    env.mem.config.read_latency_max = latency;

    std::vector<DecJob> jobs;
    int                 candidates = 0;
    for (int j = 0; j < jobs_per_run; ++j) {
      jobs.push_back(chain_job(env, env.rng.range(1, 2)));
      candidates += static_cast<int>(jobs.back().cands.size());
    }
    char what[48];
    std::snprintf(what, sizeof what, "read latency %d", latency);
    PortMonitor monitor;
    uint64_t    doorbell = g_cycle;
    Row         row{latency, candidates, run_jobs(env, jobs, what, rules, monitor)};

    // A first packet is judged when the front end still held its first beat
    // once a bank was certainly free, and needs no judgement when the front
    // end took that beat at once. The front end takes it at the latest when
    // the port takes the beat two behind it. Behind a busy decoder the wait
    // ends before a bank is certainly free, and it is not judged.
    std::set<size_t> stalled;
    for (const auto& [cycle, offered] : monitor.stalls) stalled.insert(offered);
    size_t packet = 0, beat = 0;
    int    shown  = 0;
    for (size_t j = 0; j < jobs.size(); ++j) {
      const DecJob& job   = jobs[j];
      size_t        first = beat;
      for (size_t c = 0; c < job.cands.size(); ++c) {
        beat += env.llr.packets[job.packet_ids[c]].accepts.size();
        if (c == 0) continue;
        row.other_cycles += row.rate.waits[packet + c];
        if (row.rate.waits[packet + c]) ++row.other_waited;
      }
      size_t here = packet;
      packet += job.cands.size();
      if (j == 0) continue;
      uint64_t latest = first + 2 < monitor.accepts.size() ? monitor.accepts[first + 2] : UINT64_MAX;
      if (!stalled.count(first + 2) || row.rate.counted_from[here] < latest) ++row.checked;
      uint64_t waits = row.rate.waits[here];
      if (waits == 0) continue;

      FirstReads  reads   = first_reads(env, monitor, job);
      FirstReads  fetched = first_reads(env, monitor, jobs[j - 1]);
      const auto& ahead   = env.llr.packets[jobs[j - 1].packet_ids.back()];
      ++row.first_waited;
      row.first_cycles += waits;
      row.first_worst = std::max(row.first_worst, waits);
      char line[480];
      std::snprintf(line, sizeof line, "job %u (%zu in the run) behind a job of %zu candidates fetched in cycle %"
                    PRIu64 ": first packet waited %" PRIu64 " cycles with a bank free (%" PRIu64 " before its own "
                    "tables returned), descriptor read issued in cycle %" PRIu64 " and returned in %" PRIu64
                    ", entry %" PRIu64 ", tables %" PRIu64 ", bank free from %" PRIu64 ", packet ahead taken at the "
                    "port by %" PRIu64,
                    job.number, j, jobs[j - 1].cands.size(), fetched.fetch, waits, row.rate.waits_before_data[here],
                    reads.fetch, reads.descriptor, reads.entry, reads.tables, row.rate.counted_from[here],
                    ahead.last_accept);
      if (row.first_fail.empty()) row.first_fail = line;
      if (shown++ < 6) std::printf("jobs_short_chain: %s, %s\n", what, line);
    }

    uint64_t first = env.llr.packets[jobs.front().packet_ids.front()].first_accept;
    uint64_t last  = env.llr.packets[jobs.back().packet_ids.back()].last_accept;
    std::printf("jobs_short_chain: %s, %zu jobs and %d candidates queued %" PRIu64 " cycles before the first "
                "beat, %" PRIu64 " cycles from the first beat to the last\n",
                what, jobs.size(), candidates, first - doorbell, last - first + 1);
    std::printf("jobs_short_chain: %s, %" PRIu64 " cycles missed on %d packets (%" PRIu64 " before the packet's "
                "own tables were read), %" PRIu64 " held with no bank certainly free, %" PRIu64 " within the lane "
                "limit, %" PRIu64 " of the first job's start\n",
                what, row.rate.missed, row.rate.packets_missed, row.rate.before_data, row.rate.held,
                row.rate.recovery, row.rate.start_wait);
    rows.push_back(row);
  }
  check_counters(env);
  env.sb.require_cover({"N 32", "N 64", "N 128", "mode 0", "mode 1", "status 0", "status 2"});

  std::printf("jobs_short_chain: cycles a packet waited with a bank certainly free, none allowed for the first "
              "packet of a job up to 12 cycles of read latency\n");
  std::printf("  latency  candidates  first packets checked  waited  cycles  worst  later packets waited  cycles\n");
  for (const auto& row : rows) {
    std::printf("  %7d  %10d  %21d  %6d  %6" PRIu64 "  %5" PRIu64 "  %20d  %6" PRIu64 "\n", row.latency,
                row.candidates, row.checked, row.first_waited, row.first_cycles, row.first_worst,
                row.other_waited, row.other_cycles);
  }
  for (const auto& row : rows) {
    if (row.latency > 12) continue;
    TB_CHECK(row.first_waited == 0, "jobs_short_chain: at read latency %d the first packets of %d jobs waited "
             "%" PRIu64 " cycles with a bank free, first %s", row.latency, row.first_waited, row.first_cycles,
             row.first_fail.c_str());
  }
}

// Lists of 64 candidates at N = 128, queued with one TAIL write at 12 cycles
// of read latency, each candidate with its own frozen set and map, one of
// which fails its check. The mean interval between the first beats the
// front end takes, from packet 1 of each list on, is the mean token interval.
TB_TEST(jobs_token_rate) {
  bring_up(env);
  env.set_backpressure(0);
  env.mem.config.read_latency_min = 12;
  env.mem.config.read_latency_max = 12;

  std::vector<DecJob> jobs(options.large ? 6 : 2);
  for (auto& job : jobs) job = token_list(env);
  PortMonitor monitor;
  monitor.start(env);
  for (auto& job : jobs) env.fw.submit(job, false);
  env.fw.doorbell_decode();
  for (auto& job : jobs) env.fw.send_packets(job);
  for (auto& job : jobs) finish_decode(env, job);
  monitor.stop(env);
  check_counters(env);
  env.sb.require_cover({"status 3", "N 128"});

  std::printf("jobs_token_rate: read latency 12, cycles between the first beats the front end takes, target a "
              "mean below 8\n");
  std::printf("  list  intervals  mean   worst  at packet  mean of table returns\n");
  uint64_t span  = 0;
  int      count = 0;
  for (size_t j = 0; j < jobs.size(); ++j) {
    TokenInterval found = token_interval(env, monitor, jobs[j]);
    std::printf("  %4zu  %9d  %5.2f  %5" PRIu64 "  %9zu  %21.2f\n", j, found.count,
                static_cast<double>(found.span) / found.count, found.worst, found.where,
                static_cast<double>(found.tables) / found.count);
    span += found.span;
    count += found.count;
  }
  double mean = static_cast<double>(span) / count;
  std::printf("jobs_token_rate: mean %.2f cycles over %d intervals\n", mean, count);
  TB_CHECK(mean < 8.0, "jobs_token_rate: mean interval between first beats %.2f cycles at 12 cycles of read "
           "latency, target below 8", mean);
}

// Jobs of one or two candidates at N = 32 to 128 with E = 8N, queued with
// one TAIL write before the first packet at read latencies of 1 and 12
// cycles. The packets outlast most decodes and keep the front end full.
// Beats per cycle while a bank is certainly free, as in jobs_short_chain.
// Then pairs of jobs whose second job starts with a candidate that fails its
// entry check, at 12 and 30 cycles. A job's first token can be issued in the
// cycle the last token of the job ahead is taken only from such a candidate.
// A candidate that passes spends a cycle in the evaluate register before it
// can leave, so the token ahead must wait for the front end's second place.
// That token and the two ahead of it, none of them decoding yet, then fill
// the table token register, the frozen-set load and its pending register.
TB_TEST(jobs_long_packets) {
  bring_up(env, 6);
  env.set_backpressure(0);

  const int jobs_per_run = options.large ? 60 : 30;
  RateRules rules;
  rules.lane_limit = true;
  rules.front_end  = true;

  struct Row {
    int        latency;
    int        candidates;
    uint64_t   beats;
    uint64_t   span;
    StreamRate rate;
  };
  std::vector<Row> rows;
  for (int latency : {1, 12}) {
    env.mem.config.read_latency_min = latency;
    env.mem.config.read_latency_max = latency;

    std::vector<DecJob> jobs;
    int                 candidates = 0;
    uint64_t            beats      = 0;
    for (int j = 0; j < jobs_per_run; ++j) {
      jobs.push_back(long_packet_job(env, env.rng.range(1, 2)));
      for (const auto& cand : jobs.back().cands) beats += (cand.cp.e + 15) / 16;
      candidates += static_cast<int>(jobs.back().cands.size());
    }
    char what[48];
    std::snprintf(what, sizeof what, "read latency %d", latency);
    StreamRate rate  = run_jobs(env, jobs, what, rules);
    uint64_t   first = env.llr.packets[jobs.front().packet_ids.front()].first_accept;
    uint64_t   last  = env.llr.packets[jobs.back().packet_ids.back()].last_accept;
    std::printf("jobs_long_packets: %s, first packets of %d later jobs waited %" PRIu64
                " cycles after the packet ahead, at most %" PRIu64 ", counted or not\n",
                what, rate.boundary_count, rate.boundary_wait, rate.boundary_max);
    rows.push_back({latency, candidates, beats, last - first + 1, rate});
  }
  for (int latency : {12, 30}) {
    env.mem.config.read_latency_min = latency;
    env.mem.config.read_latency_max = latency;
    for (int pair = 0; pair < 3; ++pair) boundary_pair(env);
  }
  check_counters(env);
  env.sb.require_cover({"N 32", "N 64", "N 128", "mode 0", "status 2", "status 3"});

  std::printf("jobs_long_packets: beats per cycle while a bank is free, target 1\n");
  std::printf("  latency  candidates  beats  span   counted  missed  packets  rate   held   lane limit\n");
  for (const auto& row : rows) {
    std::printf("  %7d  %10d  %5" PRIu64 "  %5" PRIu64 "  %7" PRIu64 "  %6" PRIu64 "  %7d  %.3f  %5" PRIu64
                "  %10" PRIu64 "\n",
                row.latency, row.candidates, row.beats, row.span, row.rate.accepted + row.rate.missed,
                row.rate.missed, row.rate.packets_missed, row.rate.rate(), row.rate.held, row.rate.recovery);
  }
  for (const auto& row : rows) {
    TB_CHECK(row.rate.missed == 0, "jobs_long_packets: at read latency %d the LLR stream waited %" PRIu64
             " cycles with a bank free, first in packet %d, target 1 beat per cycle", row.latency,
             row.rate.missed, row.rate.first_miss);
  }
}

}  // namespace tb
