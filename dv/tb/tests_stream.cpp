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
  std::vector<uint64_t>              accepts;  // cycle of every beat taken
  std::vector<std::pair<uint64_t, size_t>> stalls;  // cycle and beat index
  std::map<int, std::vector<uint64_t>> read_done;  // last beat per ID, in order
  std::map<int, size_t>                read_base;  // AR log entries before the start

  void start(const Env& env) {
    TB_CHECK(env.mem.outstanding_reads() == 0, "stream rate: reads in flight at the start");
    read_base.clear();
    for (const auto& event : env.mem.read_log) ++read_base[event.id];
  }

  void sample(Env& env) {
    // The models drive after the clock edge, so the block is evaluated
    // again before its outputs are read
    Vdut* dut = env.dut;
    dut->eval();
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
      auto done = read_done.find(id);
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
  uint64_t accepted   = 0;  // beats taken while a bank was free
  uint64_t missed     = 0;  // cycles a beat waited while a bank was free
  uint64_t start_wait = 0;  // first packet, waiting for the job's first reads
  uint64_t held       = 0;  // cycles a beat waited with no bank certainly free
  uint64_t before_data = 0;  // misses before the candidate's own reads returned
  int      packets_missed = 0;
  int      first_miss = -1;
  double   rate() const {
    uint64_t counted = accepted + missed;
    return counted ? static_cast<double>(accepted) / static_cast<double>(counted) : 0.0;
  }
};

// A bank is certainly free for packet c from the cycle after the record of
// candidate c - 2 has its AW accepted, and for packets 0 and 1 from the
// start. The start of packet 0 is the cycle after the descriptor, its list
// entry and its own tables and buffer have been read, as nothing can be
// fetched ahead of the first candidate of a job.
StreamRate measure(const Env& env, const DecJob& job, const PortMonitor& monitor, const char* what) {
  StreamRate rate;

  // The monitor against the LLR source's own record
  std::vector<uint64_t> taken;
  std::vector<size_t>   first_beat;
  for (size_t c = 0; c < job.packet_ids.size(); ++c) {
    const auto& packet = env.llr.packets[job.packet_ids[c]];
    int         beats  = (job.cands[c].cp.e + 15) / 16;
    TB_CHECK(packet.done && static_cast<int>(packet.accepts.size()) == beats,
             "stream rate: packet %zu has %zu of %d beats taken", c, packet.accepts.size(), beats);
    first_beat.push_back(taken.size());
    taken.insert(taken.end(), packet.accepts.begin(), packet.accepts.end());
  }
  TB_CHECK(taken == monitor.accepts, "stream rate: %zu beats seen at the port, %zu by the source",
           monitor.accepts.size(), taken.size());
  first_beat.push_back(taken.size());

  std::vector<uint64_t> counted_from(job.cands.size(), 0);
  std::vector<uint64_t> data_at(job.cands.size(), 0);
  for (size_t c = 0; c < job.cands.size(); ++c) {
    const CandSpec& cand = job.cands[c];
    auto            frozen = monitor.reads(env, 1, cand.frozen_addr, cand.frozen_addr + 16);
    auto            map    = monitor.reads(env, 1, cand.map_addr, cand.map_addr + 32);
    data_at[c]             = std::max(frozen.done, map.done);
    if (cand.comb_read) data_at[c] = std::max(data_at[c], monitor.reads(env, 2, cand.comb_addr, cand.comb_addr + 256).done);
    if (c >= 2) {
      uint64_t accept = write_accept(env, AxiMem::kIdResult, job.cands[c - 2].result_addr,
                                     job.cands[c - 2].result_addr + 16, job.submit_cycle);
      TB_CHECK(accept > 0, "stream rate: no record write of candidate %zu", c - 2);
      counted_from[c] = accept + 1;
    }
  }
  uint64_t slot = dec_slot_addr(env, job);
  auto     descriptor = monitor.reads(env, 0, slot, slot + 32);
  auto     entry      = monitor.reads(env, 0, job.list_addr, job.list_addr + 64);
  counted_from[0] = std::max({descriptor.done, entry.done, data_at[0]}) + 1;

  // Misses by packet
  std::vector<uint64_t> missed(job.cands.size(), 0);
  for (const auto& [cycle, beat] : monitor.stalls) {
    size_t c = std::upper_bound(first_beat.begin(), first_beat.end(), beat) - first_beat.begin() - 1;
    TB_CHECK(c < job.cands.size(), "stream rate: beat %zu offered past the list", beat);
    if (cycle < counted_from[c]) {
      if (c == 0) {
        ++rate.start_wait;
      } else {
        ++rate.held;
      }
      continue;
    }
    ++missed[c];
    if (cycle <= data_at[c]) ++rate.before_data;
  }
  for (size_t c = 0; c < job.cands.size(); ++c) {
    for (size_t beat = first_beat[c]; beat < first_beat[c + 1]; ++beat) {
      if (taken[beat] >= counted_from[c]) ++rate.accepted;
    }
    rate.missed += missed[c];
    if (missed[c] == 0) continue;
    ++rate.packets_missed;
    if (rate.first_miss < 0) rate.first_miss = static_cast<int>(c);
  }

  // Misses by packet, then the short case of the first packet that waited
  if (rate.first_miss >= 0) {
    std::string list;
    for (size_t c = 0; c < job.cands.size(); ++c) {
      if (missed[c]) list += " " + std::to_string(c) + ":" + std::to_string(missed[c]);
    }
    std::printf("stream_rate: %s, cycles missed by packet:%s\n", what, list.c_str());
  }
  int shown = 0;
  for (size_t c = 0; c < job.cands.size() && shown < 4; ++c) {
    if (missed[c] == 0) continue;
    ++shown;
    const CandSpec& cand              = job.cands[c];
    uint64_t        previous_response = 0;
    if (c >= 1 && job.cands[c - 1].comb_write) {
      const CandSpec& ahead = job.cands[c - 1];
      write_accept(env, AxiMem::kIdComb, ahead.comb_addr, ahead.comb_addr + 256, job.submit_cycle,
                   &previous_response);
    }
    auto comb = cand.comb_read ? monitor.reads(env, 2, cand.comb_addr, cand.comb_addr + 256)
                               : PortMonitor::Reads();
    std::printf("stream_rate: %s, packet %zu waited %" PRIu64 " cycles: counted from cycle %" PRIu64
                ", first beat taken %" PRIu64 ", last beat %" PRIu64 ", own tables and buffer read by %" PRIu64
                ", buffer read issued %" PRIu64 ", write-back response of packet %zu %" PRIu64 "\n",
                what, c, missed[c], counted_from[c], taken[first_beat[c]], taken[first_beat[c + 1] - 1],
                data_at[c], comb.first_issue, c ? c - 1 : 0, previous_response);
  }
  return rate;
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

StreamRate run_list(Env& env, const JobParams& params, bool combine) {
  DecJob job = stream_list(env, params, combine);
  char   what[64];
  std::snprintf(what, sizeof what, "L %d M %d %s", 1 << params.l_log2, 1 << params.m_log2,
                combine ? "combined" : "tables only");

  std::set<uint64_t> addresses;
  for (const auto& cand : job.cands) {
    TB_CHECK(addresses.insert(cand.frozen_addr).second && addresses.insert(cand.map_addr).second,
             "stream rate: table address shared");
    if (combine) TB_CHECK(addresses.insert(cand.comb_addr).second, "stream rate: buffer shared");
  }

  // Watch the ports every cycle until the job's done cause
  uint64_t    pass_before = env.sb.crc_pass_seen;
  PortMonitor monitor;
  monitor.start(env);
  env.fw.submit(job);
  env.fw.send_packets(job);
  uint64_t deadline = g_cycle + kJobLimit;
  while (!env.dut->irq_o) {
    TB_CHECK(g_cycle < deadline, "stream rate: %s list not done after %" PRIu64 " cycles", what,
             kJobLimit);
    env.tick();
    monitor.sample(env);
  }
  finish_decode(env, job);
  StreamRate rate = measure(env, job, monitor, what);

  std::printf("stream_rate: %s, %d candidates N 128 E 128, %" PRIu64 " beats taken in %" PRIu64
              " cycles with a bank free, %.3f beats per cycle, target 1\n",
              what, kListSize, rate.accepted, rate.accepted + rate.missed, rate.rate());
  uint64_t span = monitor.accepts.back() - monitor.accepts.front() + 1;
  std::printf("stream_rate: %s, all waits included, %zu beats in %" PRIu64 " cycles from the first "
              "beat to the last\n",
              what, monitor.accepts.size(), span);
  std::printf("stream_rate: %s, %" PRIu64 " cycles missed on %d packets (%" PRIu64 " before the "
              "packet's own tables and buffer were read), %" PRIu64 " cycles held with no bank "
              "certainly free, %" PRIu64 " cycles of job start not counted, %" PRIu64
              " CRC passes\n",
              what, rate.missed, rate.packets_missed, rate.before_data, rate.held, rate.start_wait,
              env.sb.crc_pass_seen - pass_before);
  return rate;
}

}  // namespace

// ============================================================================
// Stream at one beat per cycle
// ============================================================================

// The blind-search list at L 8 and M 4, and again at L 1, whose shorter
// decode frees the banks sooner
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
      StreamRate rate = run_list(env, params, combine);
      rows.push_back({"L " + std::to_string(1 << l_log2) + (combine ? " combined" : " tables only"), rate});
    }
  }
  check_counters(env);
  env.sb.require_cover({"combining read", "combining write-back", "N 128"});

  std::printf("stream_rate: beats per cycle while a bank is free, target 1\n");
  std::printf("  list               beats  cycles  missed  packets  rate\n");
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

}  // namespace tb
