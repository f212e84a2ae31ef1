// ============================================================================
// tb_llrin.cpp : front end and pre-computation unit bench
// ============================================================================

#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "Vdut.h"
#include "../common/tb_common.h"

namespace {

enum Status { CRC_PASS = 0, MALFORMED = 3, BUS_ERROR = 4, LENGTH = 5, FRAMING = 6, ABORTED = 7 };
enum Mode { REPEAT = 0, PUNCTURE = 1, SHORTEN = 2 };

struct Cand {
  int tag = 0, index = 0, first = 0, last = 0, status = CRC_PASS;
  int n_log2 = 5, e = 1, mode = REPEAT, shift = 0;
  int comb_read = 0, comb_write = 0;
  uint64_t comb_addr = 0;
  int map[32] = {};
  std::vector<int> llr;
  size_t stream_begin = 0, stream_end = 0;
  // expectations
  int exp_status = CRC_PASS, exp_updated = 0;
  // The abort may also reach this candidate, which can still be in its
  // finish stage when the abort lands.
  bool abort_may_hit = false;
  std::vector<int> exp_f, exp_g0, exp_g1, exp_acc;
};

struct Beat {
  int8_t llr[16];
  int last = 0, user = 0;
};

struct Event {
  uint64_t at_beat;
  int tag;
};

int clampi(int v, int lo, int hi) { return v < lo ? lo : (v > hi ? hi : v); }

// ---------------------------------------------------------------------------
// Front-end model
// ---------------------------------------------------------------------------

struct Model {
  std::map<uint64_t, std::vector<int>> buffer;  // combining buffers, 16-bit entries

  int position(const Cand& c, int k) {
    int n = 1 << c.n_log2, b = n / 32;
    return c.map[k / b] * b + k % b;
  }

  // Fills the expected level-1 values, and writes the buffer back when asked.
  void receive(Cand& c, bool write_back) {
    int n = 1 << c.n_log2;
    std::vector<int> acc(n, 0), reached(n, 0);
    if (c.comb_read) {
      auto& buf = buffer[c.comb_addr];
      for (int p = 0; p < n; p++) acc[p] = clampi(buf[p], -511, 511);
    }
    for (int e = 0; e < c.e; e++) {
      int k = c.mode == REPEAT ? e % n : (c.mode == PUNCTURE ? e + n - c.e : e);
      int p = position(c, k);
      acc[p] = clampi(acc[p] + clampi(c.llr[e], -31, 31), -511, 511);
      reached[p] = 1;
    }
    std::vector<int> y(n);
    for (int p = 0; p < n; p++) {
      if (!reached[p]) {
        y[p] = c.mode == SHORTEN ? 31 : 0;
      } else {
        int r = c.shift ? 1 << (c.shift - 1) : 0;
        int v = acc[p] + r;
        v = v >= 0 ? v >> c.shift : -((-v + (1 << c.shift) - 1) >> c.shift);  // floor
        y[p] = clampi(v, -31, 31);
      }
    }
    c.exp_f.assign(n / 2, 0);
    c.exp_g0.assign(n / 2, 0);
    c.exp_g1.assign(n / 2, 0);
    for (int i = 0; i < n / 2; i++) {
      int a = y[i], b = y[i + n / 2];
      int m = std::min(std::abs(a), std::abs(b));
      c.exp_f[i] = ((a < 0) != (b < 0)) ? -m : m;
      c.exp_g0[i] = b + a;
      c.exp_g1[i] = b - a;
    }
    c.exp_acc = acc;
    if (write_back) buffer[c.comb_addr] = acc;
  }
};

uint32_t get_bits(const uint32_t* w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) v |= uint64_t((w[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
  return uint32_t(v);
}
void set_bits(uint32_t* w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (uint32_t((v >> i) & 1) << (b % 32));
  }
}
int sext(uint32_t v, int w) { return int(v << (32 - w)) >> (32 - w); }

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const int njobs = int(tb::plusarg_u64(*ctx, "jobs", 60));
  const bool comb_rate = ctx->commandArgsPlusMatch("comb_rate")[0] != '\0';
  const bool rate = !comb_rate && ctx->commandArgsPlusMatch("rate")[0] != '\0';
  // Memory latency in cycles for the combining rate runs
  const int mem_latency = int(tb::plusarg_u64(*ctx, "latency", 12));
  std::printf("tb_llrin: jobs=%d%s SEED=%llu\n", njobs,
              rate ? " (rate)" : (comb_rate ? " (combining rate)" : ""), (unsigned long long)seed);
  tb::Rng rng(seed);
  uint64_t cycle = 0;
  const bool reset_test = ctx->commandArgsPlusMatch("reset")[0] != '\0';

  auto dut = std::make_unique<Vdut>(ctx.get());
  auto half = [&](int clk) {
    dut->clk_i = clk;
    dut->eval();
    ctx->timeInc(1);
  };
  // Offers a beat and a token throughout, which must not be taken
  auto reset = [&](int cycles) {
    dut->rst_ni = 0;
    dut->s_llr_tvalid_i = 1;
    dut->cand_valid_i = 1;
    dut->abort_valid_i = 0;
    dut->pcms_start_i = 0;
    dut->comb_rd_valid_i = 0;
    dut->comb_wr_done_valid_i = 0;
    half(0);
    for (int i = 0; i < cycles; i++) {
      half(1);
      TB_CHECK(!ctx->gotError(), "assertion failed in reset");
      half(0);
    }
    dut->rst_ni = 1;
    dut->s_llr_tvalid_i = 0;
    dut->cand_valid_i = 0;
    half(0);
  };

  // Runs one scenario to its end, or stops it after stop_after cycles.
  auto run = [&](int njobs, uint64_t stop_after) -> bool {
  Model model;
  const uint64_t start_cycle = cycle;
  // -------------------------------------------------------------------------
  // Scenario
  // -------------------------------------------------------------------------

  std::vector<Cand> cands;
  std::vector<Beat> stream;
  std::vector<Event> aborts;
  std::map<uint64_t, int> rd_error_addr, wr_error_addr;
  std::map<uint64_t, std::vector<int>> init_buffer;
  std::deque<size_t> wb_cands;  // candidates that send a write-back, in order
  int kind_count[11] = {};

  auto random_cand = [&](Cand& c, int n_log2) {
    c.n_log2 = n_log2;
    int n = 1 << n_log2;
    c.mode = int(rng.below(3));
    if (c.mode == REPEAT) {
      int reps = int(rng.below(4));
      c.e = reps == 0 ? n : int(n + rng.below(std::min(8192 - n, reps == 3 ? 8 * n : n) + 1));
      if (rate) c.e = std::min(8192, 8 * n);
    } else {
      c.e = int(1 + rng.below(n));
      if (rate) c.e = n - 7;
    }
    c.shift = int(rng.below(4));
    for (int j = 0; j < 32; j++) c.map[j] = j;
    for (int j = 31; j > 0; j--) std::swap(c.map[j], c.map[rng.below(j + 1)]);
    c.llr.resize(c.e);
    for (auto& v : c.llr) v = rng.chance(20) ? int8_t(rng.bits(8)) : int(rng.below(41)) - 20;
  };

  auto packet = [&](const Cand& c, bool marker, int beats_override, bool tlast) {
    int beats = beats_override > 0 ? beats_override : (c.e + 15) / 16;
    for (int b = 0; b < beats; b++) {
      Beat bt;
      for (int j = 0; j < 16; j++) {
        int e = b * 16 + j;
        bt.llr[j] = e < c.e ? int8_t(c.llr[e]) : int8_t(rng.bits(8));
      }
      bt.user = (b == 0 && marker) ? (1 | ((c.tag & 0xff) << 1)) : 0;
      bt.last = tlast && b == beats - 1;
      stream.push_back(bt);
    }
  };

  // Combining rate jobs: N, E as a multiple of N, and which candidates read
  // and write back their buffers (0 both, 1 read, 2 write-back, 3 every
  // other candidate both, 4 none). Jobs marked full must run at one beat per
  // cycle by the stall rule of the interface specification.
  struct CombRate {
    int n_log2, e_times, pattern;
    bool full;
  };
  static const CombRate comb_rate_jobs[] = {
      {9, 1, 0, false},  {9, 2, 0, false},  {9, 4, 0, false}, {9, 1, 1, false},
      {9, 2, 1, false},  {9, 4, 1, true},   {9, 1, 2, false}, {9, 2, 2, false},
      {9, 4, 2, true},   {9, 1, 3, false},  {9, 4, 3, false}, {7, 1, 0, false},
      {7, 4, 0, false},  {10, 1, 0, false}, {10, 4, 0, false}, {10, 8, 0, false},
      {10, 4, 1, true},  {10, 4, 2, true},  {9, 2, 4, true},  {5, 1, 4, false}};
  const int comb_rate_count = int(sizeof(comb_rate_jobs) / sizeof(comb_rate_jobs[0]));
  if (comb_rate) njobs = comb_rate_count;

  int tag = (rate || comb_rate) ? 0 : int(rng.below(256));
  int prev_kind = 0;
  uint64_t addr_next = 0x1000;
  for (int jn = 0; jn < njobs; jn++, tag = (tag + 1) & 0xff) {
    int kind = (jn == njobs - 1 || rate || comb_rate) ? 0 : int(rng.below(10));
    if (kind == 4 && !(prev_kind <= 3 || prev_kind == 9)) kind = 0;
    if (jn == 0 && njobs > 1 && !rate && !comb_rate) kind = 10;
    kind_count[kind]++;
    int count = kind == 10 ? 4 : int(1 + rng.below(4));
    int n_log2 = int(5 + rng.below(6));
    if (rate) n_log2 = 5 + jn % 6;
    if (comb_rate) count = 8, n_log2 = comb_rate_jobs[jn].n_log2;
    std::vector<uint64_t> pool = {addr_next, addr_next + 0x1000};
    addr_next += 0x2000;
    if (kind == 9) {
      for (auto a : pool) {
        auto& buf = model.buffer[a];
        buf.resize(1 << n_log2);
        for (auto& v : buf) v = rng.chance(10) ? int16_t(rng.bits(16)) : int(rng.below(201)) - 100;
        init_buffer[a] = buf;
      }
    }
    // Directed combining job: punctured packets with an unaligned start, so
    // that some positions are never reached, then a read of a written buffer.
    std::vector<uint64_t> directed_addr;
    if (kind == 10) {
      for (int n : {256, 64}) {
        uint64_t a = addr_next;
        addr_next += 0x1000;
        auto& buf = model.buffer[a];
        buf.resize(n);
        for (auto& v : buf) v = rng.chance(10) ? int16_t(rng.bits(16)) : int(rng.below(201)) - 100;
        init_buffer[a] = buf;
        directed_addr.push_back(a);
      }
    }
    if (kind == 4) {
      Cand stale;
      stale.tag = (tag - 1) & 0xff;
      stale.e = 40;
      stale.llr.assign(40, 1);
      packet(stale, true, 3, true);
    }
    int special = int(rng.below(count));
    int beat_at = 0;
    bool job_dead = false;  // framing or abort seen earlier in the job
    for (int i = 0; i < count; i++) {
      Cand c;
      c.tag = tag;
      c.index = i;
      c.first = i == 0;
      c.last = i == count - 1;
      random_cand(c, kind == 9 ? n_log2 : int(5 + rng.below(6)));
      if (rate || comb_rate) random_cand(c, n_log2);
      if (comb_rate) {
        const CombRate& r = comb_rate_jobs[jn];
        c.mode = REPEAT;
        c.e = std::min(8192, r.e_times << n_log2);
        c.llr.resize(c.e);
        for (auto& v : c.llr) v = int(rng.below(41)) - 20;
        bool both = r.pattern == 0 || (r.pattern == 3 && i % 2 == 0);
        c.comb_read = both || r.pattern == 1;
        c.comb_write = both || r.pattern == 2;
        if (c.comb_read || c.comb_write) {
          c.comb_addr = addr_next;
          addr_next += 0x1000;
          auto& buf = model.buffer[c.comb_addr];
          buf.resize(1 << n_log2);
          for (auto& v : buf) v = int(rng.below(201)) - 100;
          init_buffer[c.comb_addr] = buf;
        }
      }
      if (rate) c.mode = (i % 2) ? PUNCTURE : REPEAT, c.e = (i % 2) ? (1 << n_log2) - 7 : std::min(8192, 8 << n_log2), c.llr.resize(c.e);
      if (kind == 10) {
        static const struct {
          int n_log2, e, mode, shift, read, write, buffer;
        } directed[4] = {{8, 245, PUNCTURE, 1, 1, 1, 0},
                         {6, 53, PUNCTURE, 1, 1, 1, 1},
                         {8, 600, REPEAT, 1, 1, 1, 0},
                         {6, 50, SHORTEN, 2, 0, 1, 1}};
        const auto& d = directed[i];
        c.n_log2 = d.n_log2;
        c.e = d.e;
        c.mode = d.mode;
        c.shift = d.shift;
        c.comb_read = d.read;
        c.comb_write = d.write;
        c.comb_addr = directed_addr[d.buffer];
        c.llr.resize(c.e);
        for (auto& v : c.llr) v = rng.chance(20) ? int8_t(rng.bits(8)) : int(rng.below(41)) - 20;
      }
      c.stream_begin = stream.size();
      bool marker = i == 0;
      int beats = (c.e + 15) / 16;
      if (job_dead) {
        c.exp_status = (kind == 7 || kind == 8) ? ABORTED : FRAMING;
        // A read behind the abort: its body may be on its way when the abort
        // lands, and its tail must then not be requested.
        if (kind == 7 && rng.chance(70)) {
          c.comb_read = 1;
          c.comb_write = 0;
          c.comb_addr = addr_next;
          addr_next += 0x1000;
          model.buffer[c.comb_addr].assign(1 << c.n_log2, 3);
          init_buffer[c.comb_addr] = model.buffer[c.comb_addr];
        }
        if (kind == 7) packet(c, marker, 0, true);
        cands.push_back(c);
        continue;
      }
      switch (kind) {
        case 1:
          if (i == special) {
            c.status = rng.chance(50) ? MALFORMED : BUS_ERROR;
            c.exp_status = c.status;
          }
          packet(c, marker, 0, true);
          break;
        case 2:
          if (i == special && beats >= 2) {
            c.exp_status = LENGTH;
            packet(c, marker, int(1 + rng.below(beats - 1)), true);
          } else {
            packet(c, marker, 0, true);
          }
          break;
        case 3:
          if (i == special) {
            c.exp_status = LENGTH;
            packet(c, marker, beats + int(1 + rng.below(3)), true);
          } else {
            packet(c, marker, 0, true);
          }
          break;
        case 5:
          if (i == special) {
            c.exp_status = FRAMING;
            job_dead = true;
          } else {
            packet(c, marker, 0, true);
          }
          break;
        case 6:
          if (i == special && beats >= 2) {
            c.exp_status = FRAMING;
            job_dead = true;
            packet(c, marker, int(1 + rng.below(beats - 1)), false);
          } else {
            packet(c, marker, 0, true);
          }
          break;
        case 7:
          // The abort lands once three beats of the packet have entered, so
          // the candidate is in service and has beats left.
          if (i == special && beats >= 8) {
            c.exp_status = ABORTED;
            job_dead = true;
            beat_at = int(stream.size()) + 3 + int(rng.below(beats - 7));
            aborts.push_back({uint64_t(beat_at), tag});
            for (auto it = cands.rbegin(); it != cands.rend() && it->tag == tag; ++it) {
              if (it->comb_write || it->exp_status != CRC_PASS) break;
              it->abort_may_hit = true;
            }
          }
          packet(c, marker, 0, true);
          break;
        case 8:
          c.status = ABORTED;
          c.exp_status = ABORTED;
          job_dead = true;
          packet(c, marker, 0, true);
          break;
        case 9: {
          c.comb_addr = pool[rng.below(2)];
          c.comb_read = int(rng.chance(70));
          c.comb_write = int(rng.chance(70));
          if (rng.chance(10) && (c.comb_read || c.comb_write)) {
            c.comb_addr = addr_next;
            addr_next += 0x1000;
            model.buffer[c.comb_addr].assign(1 << c.n_log2, 7);
            init_buffer[c.comb_addr] = model.buffer[c.comb_addr];
            if (c.comb_read && rng.chance(50)) {
              rd_error_addr[c.comb_addr] = 1;
              c.exp_status = BUS_ERROR;
            } else if (c.comb_write) {
              wr_error_addr[c.comb_addr] = 1;
              c.exp_status = BUS_ERROR;
            }
          }
          packet(c, marker, 0, true);
          break;
        }
        default:
          packet(c, marker, 0, true);
          break;
      }
      if (c.exp_status == CRC_PASS || (c.exp_status == BUS_ERROR && wr_error_addr.count(c.comb_addr) &&
                                       c.status == CRC_PASS)) {
        bool ok = c.exp_status == CRC_PASS;
        model.receive(c, ok && c.comb_write);
        c.exp_updated = ok && c.comb_write;
        if (c.comb_write) wb_cands.push_back(cands.size());
      }
      c.stream_end = stream.size();
      cands.push_back(c);
    }
    prev_kind = kind;
  }

  // -------------------------------------------------------------------------
  // Simulation
  // -------------------------------------------------------------------------

  size_t cand_next = 0, beat_next = 0, expect_next = 0, abort_next = 0;
  bool cand_hold = false, stream_hold = false, rd_hold = false;
  uint64_t beats_taken = 0;
  std::map<uint64_t, std::vector<int>> dut_buffer = init_buffer;
  struct Pcms {
    int bank, n, cand;
  };
  std::deque<Pcms> pcms_queue;
  bool pcms_busy = false;
  Pcms pcms_cur{};
  std::vector<int> l1_seen;
  // combining engine
  // A buffer is read as a body of N/8 - 4 beats, requested ahead of the
  // bank, and a tail of 4 beats, requested once the bank is held. Beat
  // numbers count from the buffer's start.
  struct Rd {
    uint64_t addr;
    int first, beats, sent;
    bool tail;
    uint64_t ready_at;
  };
  std::deque<Rd> rd_queue;
  constexpr int kTailBeats = 4;
  size_t tail_owner = SIZE_MAX;  // candidate whose tail is the next request
  uint64_t tails_read = 0, tail_holds = 0, bodies_dropped = 0;
  // Cycle in which the front end saw the abort of each tag. The jobs of one
  // run stay below 256, so a tag names one job.
  std::vector<uint64_t> abort_seen(256, UINT64_MAX);
  struct Wr {
    uint64_t addr;
    int beats, got, delay;
    bool data_done;
    size_t cand;
  };
  std::deque<Wr> wr_queue;
  int wb_outstanding = 0;
  size_t rd_owner_next = 0;
  uint64_t rd_beside_wb = 0;
  uint64_t pairs_checked = 0, pcms_runs = 0, updated_seen = 0;

  unsigned p_stream = rng.chance(50) ? 100 : 70, p_bank = 80, p_cand = 60, p_comb = 70;
  if (rate) p_stream = p_bank = p_cand = 100;
  if (comb_rate) p_stream = p_bank = p_cand = p_comb = 100;
  const int rd_latency = comb_rate ? mem_latency : 0;
  uint64_t rate_cycles = 0, rate_beats = 0, stall_cycles = 0;
  std::vector<uint64_t> taken_at(stream.size(), 0);
  // Cycles in which beat b was offered with a bank free, and whether one was
  // free when it was taken
  std::vector<uint64_t> free_at(stream.size(), 0);
  std::vector<uint8_t> free_taken(stream.size(), 0);
  uint64_t limit = 400000 + stream.size() * 20;

  while (expect_next < cands.size()) {
    if (++cycle - start_cycle > limit) TB_CHECK(false, "time-out with %zu of %zu tokens", expect_next, cands.size());
    if (stop_after && cycle - start_cycle >= stop_after) {
      std::printf("reset after %llu cycles, %zu of %zu tokens out\n", (unsigned long long)stop_after,
                  expect_next, cands.size());
      return false;
    }

    // drive inputs (on the low phase)
    if (!cand_hold) dut->cand_valid_i = cand_next < cands.size() && rng.chance(p_cand);
    if (dut->cand_valid_i) {
      const Cand& c = cands[cand_next];
      dut->cand_valid_i = 1;
      dut->cand_tag_i = c.tag;
      dut->cand_index_i = c.index;
      dut->cand_first_i = c.first;
      dut->cand_last_i = c.last;
      dut->cand_status_i = c.status;
      dut->cand_n_log2_i = c.n_log2;
      dut->cand_e_i = c.e;
      dut->cand_mode_i = c.mode;
      dut->cand_shift_i = c.shift;
      dut->cand_comb_read_i = c.comb_read;
      dut->cand_comb_write_i = c.comb_write;
      dut->cand_comb_addr_i = c.comb_addr;
      for (int j = 0; j < 32; j++) set_bits(dut->cand_map_i.data(), 5 * j, 5, c.map[j]);
    }
    if (!stream_hold) dut->s_llr_tvalid_i = beat_next < stream.size() && rng.chance(p_stream);
    if (dut->s_llr_tvalid_i) {
      const Beat& b = stream[beat_next];
      for (int j = 0; j < 16; j++) set_bits(dut->s_llr_tdata_i.data(), 8 * j, 8, uint8_t(b.llr[j]));
      dut->s_llr_tlast_i = b.last;
      dut->s_llr_tuser_i = b.user;
    }
    dut->abort_valid_i = 0;
    if (abort_next < aborts.size() && beats_taken >= aborts[abort_next].at_beat) {
      dut->abort_valid_i = 1;
      dut->abort_tag_i = aborts[abort_next].tag;
      abort_seen[aborts[abort_next].tag & 0xFF] = std::min(abort_seen[aborts[abort_next].tag & 0xFF], cycle);
      abort_next++;
    }
    dut->bank_ready_i = rng.chance(p_bank);
    dut->comb_rd_req_ready_i = rng.chance(p_comb);
    dut->comb_wr_req_ready_i = rng.chance(p_comb);
    dut->comb_wr_ready_i = rng.chance(p_comb);
    if (!rd_hold) {
      dut->comb_rd_valid_i =
          !rd_queue.empty() && cycle >= rd_queue.front().ready_at && rng.chance(p_comb);
    }
    if (dut->comb_rd_valid_i) {
      Rd& r = rd_queue.front();
      auto& buf = dut_buffer[r.addr];
      int beat = r.first + r.sent;
      for (int e = 0; e < 8; e++) set_bits(dut->comb_rd_data_i.data(), 16 * e, 16, uint16_t(buf[beat * 8 + e]));
      dut->comb_rd_last_i = r.sent == r.beats - 1;
      dut->comb_rd_error_i = rd_error_addr.count(r.addr) && beat == int(buf.size() / 8) / 2;
    }
    dut->comb_wr_done_valid_i = 0;
    dut->comb_wr_done_error_i = 0;
    if (!wr_queue.empty() && wr_queue.front().data_done && --wr_queue.front().delay <= 0) {
      dut->comb_wr_done_valid_i = 1;
      dut->comb_wr_done_error_i = wr_error_addr.count(wr_queue.front().addr) ? 1 : 0;
      wr_queue.pop_front();
      wb_outstanding--;
    }
    dut->pcms_start_i = 0;
    if (!pcms_busy && !pcms_queue.empty() && rng.chance(comb_rate ? 100 : 50)) {
      pcms_cur = pcms_queue.front();
      pcms_queue.pop_front();
      pcms_busy = true;
      dut->pcms_start_i = 1;
      dut->pcms_start_bank_i = pcms_cur.bank;
      dut->pcms_start_n_log2_i = pcms_cur.n;
      l1_seen.assign(1 << (pcms_cur.n - 1), 0);
    }
    half(0);

    // sample handshakes before the edge
    bool cand_take = dut->cand_valid_i && dut->cand_ready_o;
    cand_hold = dut->cand_valid_i && !dut->cand_ready_o;
    bool beat_take = dut->s_llr_tvalid_i && dut->s_llr_tready_o;
    stream_hold = dut->s_llr_tvalid_i && !dut->s_llr_tready_o;
    bool bank_take = dut->bank_valid_o && dut->bank_ready_i;
    bool rd_req = dut->comb_rd_req_valid_o && dut->comb_rd_req_ready_i;
    bool rd_take = dut->comb_rd_valid_i && dut->comb_rd_ready_o;
    rd_hold = dut->comb_rd_valid_i && !dut->comb_rd_ready_o;
    bool wr_req = dut->comb_wr_req_valid_o && dut->comb_wr_req_ready_i;
    bool wr_take = dut->comb_wr_valid_o && dut->comb_wr_ready_i;

    if (rate && !stream.empty() && beat_next < stream.size() && beats_taken > 0) {
      rate_cycles++;
    }
    if (comb_rate && stream_hold && beats_taken > 0) stall_cycles++;
    if (dut->s_llr_tvalid_i && dut->bank_free_o) free_at[beat_next]++;
    if (cand_take) cand_next++;
    if (beat_take) {
      taken_at[beat_next] = cycle;
      free_taken[beat_next] = dut->bank_free_o;
      beat_next++;
      beats_taken++;
      if (rate) rate_beats++;
    }
    if (rd_hold && !rd_queue.empty() && rd_queue.front().tail) tail_holds++;
    if (rd_req) {
      uint64_t a = dut->comb_rd_req_addr_o;
      int beats = int(dut->comb_rd_req_beats_o);
      uint64_t base = a;
      bool tail = true;
      bool is_tail = false;
      size_t owner = SIZE_MAX;
      if (tail_owner != SIZE_MAX) {
        // The tail of the buffer whose body came last, unless the abort of
        // its candidate was seen before the tail was requested. The body is
        // then dropped, and this request starts the next buffer.
        size_t body_owner = tail_owner;
        uint64_t tail_base = cands[body_owner].comb_addr;
        int total = 1 << (cands[body_owner].n_log2 - 3);
        bool aborted = abort_seen[cands[body_owner].tag & 0xFF] <= cycle;
        is_tail = a == tail_base + 16ull * (total - kTailBeats) && beats == kTailBeats;
        TB_CHECK(!(is_tail && aborted), "tail of 0x%llx requested after the abort of tag %d was seen",
                 (unsigned long long)tail_base, cands[body_owner].tag);
        TB_CHECK(is_tail || aborted,
                 "combining read of %d beats at 0x%llx, expected the tail of 0x%llx", beats,
                 (unsigned long long)a, (unsigned long long)tail_base);
        tail_owner = SIZE_MAX;
        if (is_tail) {
          owner = body_owner;
          base = tail_base;
        } else {
          bodies_dropped++;
        }
      }
      if (!is_tail) {
        // The reading candidate is the next one in list order that reads
        // this buffer. No earlier write-back to an overlapping range may
        // still be outstanding or not yet requested.
        TB_CHECK(dut_buffer.count(a), "combining read of unknown address 0x%llx", (unsigned long long)a);
        int total = int(dut_buffer[a].size()) / 8;
        TB_CHECK(beats == (total > kTailBeats ? total - kTailBeats : total),
                 "combining read of %d beats at the start of a %d-beat buffer", beats, total);
        owner = rd_owner_next;
        while (owner < cands.size() &&
               !(cands[owner].comb_read && cands[owner].status == CRC_PASS && cands[owner].comb_addr == a))
          owner++;
        TB_CHECK(owner < cands.size(), "combining read of 0x%llx by no candidate", (unsigned long long)a);
        TB_CHECK(abort_seen[cands[owner].tag & 0xFF] > cycle,
                 "combining read of 0x%llx requested after the abort of tag %d was seen",
                 (unsigned long long)a, cands[owner].tag);
        rd_owner_next = owner + 1;
        tail = total == kTailBeats;
        if (!tail) tail_owner = owner;
      }
      if (tail) tails_read++;
      uint64_t end = a + 16ull * beats;
      auto overlaps = [&](uint64_t b, uint64_t bytes) { return a < b + bytes && b < end; };
      for (const auto& w : wr_queue)
        TB_CHECK(!overlaps(w.addr, 16ull * w.beats), "combining read of 0x%llx overlaps a write-back outstanding to 0x%llx",
                 (unsigned long long)a, (unsigned long long)w.addr);
      for (size_t w : wb_cands) {
        if (w >= owner) break;
        TB_CHECK(!overlaps(cands[w].comb_addr, 2ull << cands[w].n_log2),
                 "combining read of 0x%llx ahead of the write-back of tag %d cand %d",
                 (unsigned long long)a, cands[w].tag, cands[w].index);
      }
      if (wb_outstanding > 0) rd_beside_wb++;
      rd_queue.push_back({base, int((a - base) / 16), beats, 0, tail, cycle + uint64_t(rd_latency)});
    }
    if (rd_take) {
      if (++rd_queue.front().sent == rd_queue.front().beats) rd_queue.pop_front();
    }
    if (wr_req) {
      uint64_t a = dut->comb_wr_req_addr_o;
      TB_CHECK(dut_buffer.count(a), "write-back to unknown address");
      TB_CHECK(!wb_cands.empty(), "write-back request with none expected");
      size_t owner = wb_cands.front();
      wb_cands.pop_front();
      TB_CHECK(a == cands[owner].comb_addr, "write-back to 0x%llx, expected tag %d cand %d's buffer",
               (unsigned long long)a, cands[owner].tag, cands[owner].index);
      int delay = comb_rate ? mem_latency : int(1 + rng.below(30));
      wr_queue.push_back({a, int(dut->comb_wr_req_beats_o), 0, delay, false, owner});
      wb_outstanding++;
    }
    if (wr_take) {
      Wr* w = nullptr;
      for (auto& x : wr_queue)
        if (!x.data_done) {
          w = &x;
          break;
        }
      TB_CHECK(w, "write-back data without a request");
      auto& buf = dut_buffer[w->addr];
      const Cand& owner = cands[w->cand];
      for (int e = 0; e < 8; e++) {
        int p = w->got * 8 + e;
        int value = sext(get_bits(dut->comb_wr_data_o.data(), 16 * e, 16), 16);
        TB_CHECK(value == owner.exp_acc[p], "tag %d cand %d: combining entry %d written as %d, expected %d",
                 owner.tag, owner.index, p, value, owner.exp_acc[p]);
        if (!wr_error_addr.count(w->addr)) buf[p] = value;
      }
      TB_CHECK(bool(dut->comb_wr_last_o) == (w->got == w->beats - 1), "write-back last misplaced");
      if (++w->got == w->beats) w->data_done = true;
    }
    if (dut->l1_wr_valid_o) {
      TB_CHECK(pcms_busy, "level-1 write with no pre-computation running");
      const uint32_t* w = dut->l1_wr_o.data();
      int base = get_bits(w, 336, 9);
      Cand& c = cands[pcms_cur.cand];
      for (int p = 0; p < 16; p++) {
        int i = base + p;
        TB_CHECK(i < (1 << (pcms_cur.n - 1)), "level-1 base %d out of range", base);
        int f = sext(get_bits(w, 224 + 7 * p, 7), 7);
        int g0 = sext(get_bits(w, 112 + 7 * p, 7), 7);
        int g1 = sext(get_bits(w, 7 * p, 7), 7);
        TB_CHECK(f == c.exp_f[i] && g0 == c.exp_g0[i] && g1 == c.exp_g1[i],
                 "tag %d cand %d pair %d: f/g0/g1 %d/%d/%d, expected %d/%d/%d", c.tag, c.index, i,
                 f, g0, g1, c.exp_f[i], c.exp_g0[i], c.exp_g1[i]);
        l1_seen[i]++;
        pairs_checked++;
      }
    }
    if (dut->pcms_done_o) {
      TB_CHECK(pcms_busy, "done with no pre-computation running");
      pcms_runs++;
      for (size_t i = 0; i < l1_seen.size(); i++) TB_CHECK(l1_seen[i] == 1, "pair %zu written %d times", i, l1_seen[i]);
      pcms_busy = false;
    }
    if (bank_take) {
      Cand& c = cands[expect_next];
      int status = dut->bank_status_o;
      TB_CHECK(int(dut->bank_tag_o) == c.tag && int(dut->bank_index_o) == c.index,
               "token tag %d index %d, expected tag %d index %d", int(dut->bank_tag_o),
               int(dut->bank_index_o), c.tag, c.index);
      if (c.abort_may_hit && status == ABORTED) {
        for (size_t i = expect_next + 1; i < cands.size() && cands[i].tag == c.tag; i++) {
          if (cands[i].abort_may_hit) cands[i].exp_status = ABORTED;
        }
        c.exp_status = ABORTED;
      }
      TB_CHECK(status == c.exp_status, "tag %d cand %d: status %d, expected %d", c.tag, c.index, status,
               c.exp_status);
      TB_CHECK(int(dut->bank_comb_updated_o) == c.exp_updated, "tag %d cand %d: comb_updated %d",
               c.tag, c.index, int(dut->bank_comb_updated_o));
      updated_seen += dut->bank_comb_updated_o;
      if (status == CRC_PASS) pcms_queue.push_back({int(dut->bank_id_o), c.n_log2, int(expect_next)});
      expect_next++;
    }

    half(1);
    TB_CHECK(!ctx->gotError(), "assertion failed");
  }
  // let the last pre-computation finish
  for (int i = 0; i < 200 && (pcms_busy || !pcms_queue.empty()); i++) {
    dut->pcms_start_i = 0;
    if (!pcms_busy && !pcms_queue.empty()) {
      pcms_cur = pcms_queue.front();
      pcms_queue.pop_front();
      pcms_busy = true;
      dut->pcms_start_i = 1;
      dut->pcms_start_bank_i = pcms_cur.bank;
      dut->pcms_start_n_log2_i = pcms_cur.n;
      l1_seen.assign(1 << (pcms_cur.n - 1), 0);
    }
    half(0);
    if (dut->l1_wr_valid_o) {
      const uint32_t* w = dut->l1_wr_o.data();
      int base = get_bits(w, 336, 9);
      Cand& c = cands[pcms_cur.cand];
      for (int p = 0; p < 16; p++) {
        int i = base + p;
        int f = sext(get_bits(w, 224 + 7 * p, 7), 7);
        int g0 = sext(get_bits(w, 112 + 7 * p, 7), 7);
        int g1 = sext(get_bits(w, 7 * p, 7), 7);
        TB_CHECK(f == c.exp_f[i] && g0 == c.exp_g0[i] && g1 == c.exp_g1[i], "tail: pair %d mismatch", i);
        l1_seen[i]++;
        pairs_checked++;
      }
    }
    if (dut->pcms_done_o) {
      pcms_busy = false;
      pcms_runs++;
    }
    half(1);
    cycle++;
  }
  TB_CHECK(!pcms_busy && pcms_queue.empty(), "pre-computation did not finish");
  for (auto& kv : model.buffer) {
    if (wr_error_addr.count(kv.first)) continue;
    const auto& got = dut_buffer[kv.first];
    TB_CHECK(got.size() == kv.second.size(), "combining buffer 0x%llx resized",
             (unsigned long long)kv.first);
    for (size_t p = 0; p < got.size(); p++)
      TB_CHECK(got[p] == kv.second[p], "combining buffer 0x%llx entry %zu: %d, expected %d",
               (unsigned long long)kv.first, p, got[p], kv.second[p]);
  }
  TB_CHECK(!ctx->gotError(), "assertion failed");
  std::printf("kinds:");
  for (int k = 0; k < 11; k++) std::printf(" %d", kind_count[k]);
  std::printf("\n");
  if (rate) {
    std::printf("ingest rate: %llu beats in %llu cycles\n", (unsigned long long)rate_beats,
                (unsigned long long)rate_cycles);
    // Steady-state rate from the fifth beat of a packet on, so the beats
    // that waited in the input skid for the previous candidate do not count.
    for (auto& c : cands) {
      size_t beats = c.stream_end - c.stream_begin;
      if (beats < 8) continue;
      uint64_t span = taken_at[c.stream_end - 1] - taken_at[c.stream_begin + 4] + 1;
      double llrs = double(c.e - 64) / double(span);
      int n = 1 << c.n_log2;
      double need = n >= 512 ? 16.0 : n / 32.0;
      std::printf("  N=%4d %-10s E=%5d: %4zu beats, %.2f LLRs per cycle (target %.0f)\n", n,
                  c.mode == REPEAT ? "repetition" : "puncture", c.e, beats, llrs, need);
      TB_CHECK(llrs >= need * 0.99, "ingest rate %.2f below %.0f LLRs per cycle at N=%d", llrs, need, n);
    }
  }
  if (comb_rate) {
    // Accepted beats per cycle from the first beat of each job's third
    // candidate to its last beat, so that the job before it does not count.
    // The stream, the tokens and PCMS never wait.
    std::printf("stall cycles: %llu, memory latency %d cycles\n", (unsigned long long)stall_cycles,
                mem_latency);
    size_t c0 = 0;
    for (int jn = 0; jn < comb_rate_count; jn++) {
      size_t c1 = c0;
      while (c1 < cands.size() && cands[c1].tag == cands[c0].tag) c1++;
      size_t b0 = cands[c0 + 2].stream_begin, b1 = cands[c1 - 1].stream_end - 1;
      uint64_t span = taken_at[b1] - taken_at[b0] + 1;
      const CombRate& r = comb_rate_jobs[jn];
      static const char* pattern[] = {"read+write", "read", "write", "alternate", "none"};
      double beats_per_cycle = double(b1 - b0 + 1) / double(span);
      // Over the cycles with a bank free, from the second packet on
      uint64_t free_cycles = 0, free_beats = 0;
      for (size_t b = cands[c0 + 1].stream_begin; b <= b1; b++) {
        free_cycles += free_at[b];
        free_beats += free_taken[b];
      }
      double free_rate = free_cycles ? double(free_beats) / double(free_cycles) : 1.0;
      std::printf("  N=%4d E=%dN %-10s: %5zu beats in %6llu cycles, %.3f beats per cycle%s, "
                  "%.3f with a bank free (%llu cycles)\n",
                  1 << r.n_log2, r.e_times, pattern[r.pattern], b1 - b0 + 1,
                  (unsigned long long)span, beats_per_cycle, r.full ? " (target 1)" : "", free_rate,
                  (unsigned long long)free_cycles);
      TB_CHECK(free_beats == free_cycles,
               "combining rate %.3f beats per cycle with a bank free, below one", free_rate);
      if (getenv("TB_GAPS")) {
        for (size_t c = c0; c < c1; c++) {
          std::printf("    gap before cand %zu: %lld, in-packet stalls at", c - c0,
                      (long long)(c == c0 ? 0 : taken_at[cands[c].stream_begin] - taken_at[cands[c - 1].stream_end - 1]));
          for (size_t b = cands[c].stream_begin + 1; b < cands[c].stream_end; b++)
            if (taken_at[b] - taken_at[b - 1] != 1) std::printf(" %zu", b - cands[c].stream_begin);
          std::printf("\n");
        }
      }
      c0 = c1;
      TB_CHECK(!r.full || beats_per_cycle >= 0.99, "combining rate %.3f below one beat per cycle",
               beats_per_cycle);
    }
  }
  if (comb_rate) {
    std::printf("combining reads issued beside an outstanding write-back: %llu\n",
                (unsigned long long)rd_beside_wb);
  }
  // The tail is requested once the bank is held, so its beats never wait.
  std::printf("combining tails read: %llu, bodies dropped after an abort: %llu\n",
              (unsigned long long)tails_read, (unsigned long long)bodies_dropped);
  TB_CHECK(tail_holds == 0, "combining tail beats refused in %llu cycles", (unsigned long long)tail_holds);
  std::printf("checked: %llu pre-computations, %llu pairs, %llu write-backs\n",
              (unsigned long long)pcms_runs, (unsigned long long)pairs_checked,
              (unsigned long long)updated_seen);
  std::printf("%zu tokens, %zu beats, %llu cycles\n", cands.size(), stream.size(),
              (unsigned long long)(cycle - start_cycle));
  return true;
  };

  reset(3);
  if (reset_test) {
    run(njobs, 300 + rng.below(4000));
    reset(int(1 + rng.below(4)));
  }
  TB_CHECK(run(njobs, 0), "scenario did not complete");
  std::printf("PASS\n");
  return 0;
}
