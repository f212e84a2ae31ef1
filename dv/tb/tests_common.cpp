// ============================================================================
// tests_common.cpp : common test steps
// ============================================================================

#include <cfy_regs.h>

#include <algorithm>

#include "tests.h"

namespace tb {

std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

void bring_up(Env& env, int log2size) {
  env.reset(env.rng.range(2, 6));
  env.fw.reset_state();
  env.sb.expected = Counters();
  uint32_t id     = env.fw.read(CFY_REG_ID);
  TB_CHECK(id == CFY_ID_VALUE, "ID reads 0x%08x", id);
  env.fw.setup_decode(kDecRingBase, log2size);
  env.fw.setup_encode(kEncRingBase, log2size);
}

CodeChoice code_choice(Rng& rng, int n_log2, int crc_len, uint32_t crc_init, int k_max) {
  CodeChoice choice;
  choice.n_log2    = n_log2;
  choice.crc_len   = crc_len;
  choice.crc_poly  = crc_poly_for(crc_len, rng);
  choice.crc_init  = crc_len == 0 ? 0 : crc_init & static_cast<uint32_t>((1ULL << crc_len) - 1);
  choice.id        = static_cast<uint16_t>(rng.bits(16));
  choice.k         = rng.range(crc_len + 1, std::max(crc_len + 1, k_max));
  choice.design_db = 1.0;
  return choice;
}

EncJob repeat_enc_job(Rng& rng, int n_log2, int crc_len, int copies) {
  int        n = 1 << n_log2;
  CodeChoice choice;
  choice.n_log2     = n_log2;
  choice.crc_len    = crc_len;
  choice.crc_poly   = crc_poly_for(crc_len, rng);
  choice.crc_init   = static_cast<uint32_t>(rng.bits(crc_len));
  choice.id         = static_cast<uint16_t>(rng.bits(16));
  choice.k          = rng.range(crc_len + 9, n);
  choice.random_map = rng.chance(50);
  choice.mode       = cfy::RrMode::Repeat;
  choice.e          = n * rng.range(1, copies) + static_cast<int>(rng.below(n));
  EncJob job;
  job.cp        = make_code(choice, rng);
  job.payload   = random_bits(rng, job.cp.k - job.cp.crc_len);
  job.sent_bits = job.payload;
  return job;
}

uint64_t dec_slot_addr(const Env& env, const DecJob& job) {
  return env.fw.dec.base + 64ULL * job.slot;
}

uint64_t enc_slot_addr(const Env& env, const EncJob& job) {
  return env.fw.enc.base + 64ULL * job.slot;
}

uint64_t write_response_cycle(const Env& env, uint64_t address, uint64_t since) {
  for (const auto& event : env.mem.write_log) {
    if (event.cycle_response >= since && event.address <= address &&
        address < event.address + 16ULL * event.beats) {
      return event.cycle_response;
    }
  }
  return 0;
}

RunStats& decode_totals() {
  static RunStats totals;
  return totals;
}

void finish_decode(Env& env, DecJob& job) {
  env.fw.wait_decode(job, kJobLimit);
  job.done_cycle = write_response_cycle(env, dec_slot_addr(env, job) + CFY_JOB_STATUS_OFS, job.submit_cycle);
  if (!job.packet_ids.empty() && job.done_cycle > 0) {
    uint64_t first = env.llr.packets[job.packet_ids.front()].first_accept;
    if (first > 0 && job.done_cycle > first) {
      decode_totals().cycles += job.done_cycle - first;
      decode_totals().candidates += job.cands.size();
    }
  }
  env.sb.check_decode(job, dec_slot_addr(env, job));
}

std::vector<uint8_t> finish_encode_job(Env& env, EncJob& job) {
  env.fw.wait_encode(job, kJobLimit);
  env.wait_until([&] { return !env.enc_out.packets.empty(); }, 200000, "encoder output packet");
  job.done_cycle = write_response_cycle(env, enc_slot_addr(env, job) + CFY_JOB_STATUS_OFS, job.submit_cycle);
  const std::vector<EncBeat>& packet = env.enc_out.packets.front();
  env.sb.check_encode(job, enc_slot_addr(env, job), &packet);
  std::vector<uint8_t> bits;
  for (int e = 0; e < job.cp.e; ++e) bits.push_back((packet[e / 64].data >> (e % 64)) & 1);
  env.enc_out.packets.pop_front();
  return bits;
}

std::vector<uint8_t> encode_and_check(Env& env, EncJob& job) {
  env.fw.submit(job);
  return finish_encode_job(env, job);
}

RunStats run_decode(Env& env, std::vector<DecJob>& jobs, int depth) {
  RunStats stats;
  size_t   next = 0;
  for (size_t done = 0; done < jobs.size(); ++done) {
    while (next < jobs.size() && next - done < static_cast<size_t>(depth)) {
      env.fw.submit(jobs[next]);
      env.fw.send_packets(jobs[next]);
      ++next;
    }
    finish_decode(env, jobs[done]);
    stats.candidates += jobs[done].cands.size();
  }
  for (const auto& job : jobs) {
    if (job.packet_ids.empty()) continue;
    uint64_t first = env.llr.packets[job.packet_ids.front()].first_accept;
    if (stats.first_cycle == 0 || first < stats.first_cycle) stats.first_cycle = first;
    stats.last_cycle = std::max(stats.last_cycle, job.done_cycle);
  }
  stats.cycles = stats.last_cycle > stats.first_cycle ? stats.last_cycle - stats.first_cycle : 0;
  return stats;
}

Counters read_counters(Env& env) {
  Counters counters;
  counters.decoded    = env.fw.read(CFY_REG_CNT_DECODED);
  counters.crc_pass   = env.fw.read(CFY_REG_CNT_CRC_PASS);
  counters.crc_fail   = env.fw.read(CFY_REG_CNT_CRC_FAIL);
  counters.early_term = env.fw.read(CFY_REG_CNT_EARLY_TERM);
  counters.aborted    = env.fw.read(CFY_REG_CNT_ABORTED);
  counters.errors     = env.fw.read(CFY_REG_CNT_ERRORS);
  return counters;
}

void check_counters(Env& env) { env.sb.check_counters(read_counters(env)); }

void print_rate(const char* what, const RunStats& stats) {
  double per_candidate =
      stats.candidates ? static_cast<double>(stats.cycles) / static_cast<double>(stats.candidates) : 0.0;
  std::printf("%s: %" PRIu64 " candidates in %" PRIu64 " cycles, %.1f cycles per candidate\n", what,
              stats.candidates, stats.cycles, per_candidate);
}

}  // namespace tb
