// ============================================================================
// tb_axi_rd.cpp : AXI4 read engine testbench
// ============================================================================

#include <array>
#include <deque>
#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

#ifndef P_D0
#define P_D0 16
#endif
#ifndef P_D1
#define P_D1 32
#endif
#ifndef P_D2
#define P_D2 32
#endif
#ifndef P_D3
#define P_D3 8
#endif

namespace {

constexpr unsigned PORTS = 4;
constexpr unsigned DEPTHS[PORTS] = {P_D0, P_D1, P_D2, P_D3};
constexpr unsigned OUT_DEPTH = 2;  // output stage of every port
constexpr unsigned ADDR_W = 40;
constexpr unsigned BEAT = 16;

// Memory contents and error beats, as functions of the beat address
uint32_t word_at(uint64_t addr, unsigned w) {
  uint64_t x = (addr >> 4) * 0x9e3779b97f4a7c15ULL + w * 0xbf58476d1ce4e5b9ULL;
  x ^= x >> 31;
  x *= 0x94d049bb133111ebULL;
  return uint32_t(x ^ (x >> 29));
}
bool error_at(uint64_t addr) { return word_at(addr, 7) % 64 == 0; }

template <typename W>
void set_field(W& wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    const unsigned b = lsb + i;
    const uint32_t bit = 1u << (b % 32);
    if ((value >> i) & 1) wide[b / 32] |= bit;
    else wide[b / 32] &= ~bit;
  }
}

struct Request {
  uint64_t addr;
  unsigned beats;
};

struct Burst {
  uint64_t addr;
  unsigned beats;
  uint64_t ready_at;
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const uint64_t ncycles = tb::plusarg_u64(*ctx, "cycles", 60000);
  std::printf("tb_axi_rd: DEPTHS=%u,%u,%u,%u cycles=%llu SEED=%llu\n", P_D0, P_D1, P_D2, P_D3,
              (unsigned long long)ncycles, (unsigned long long)seed);

  tb::Rng rng(seed);
  auto dut = std::make_unique<Vdut>(ctx.get());
  uint64_t cycle = 0;

  auto half = [&](int clk) {
    dut->clk_i = clk;
    dut->eval();
    ctx->timeInc(1);
  };

  // Requesters and consumers
  std::array<bool, PORTS> req_on{};
  std::array<Request, PORTS> req_cur{};
  std::array<std::deque<Request>, PORTS> expect;
  std::array<unsigned, PORTS> beat_idx{};
  std::array<uint64_t, PORTS> ar_beats{}, popped{}, requested{};
  std::array<unsigned, PORTS> ready_pct{};
  ready_pct.fill(100);
  bool generate = true;

  // Memory: bursts per ID, one beat in flight on R
  std::array<std::deque<Burst>, PORTS> bursts;
  bool r_on = false;
  unsigned r_id = 0;
  unsigned lat_min = 4, lat_max = 40, ar_pct = 80, r_pct = 80;
  uint64_t n_err = 0, n_burst = 0;

  dut->rst_ni = 0;
  half(0);
  half(1);
  half(0);
  dut->rst_ni = 1;
  half(0);

  auto new_request = [&](unsigned p) {
    Request q;
    const unsigned kind = rng.below(10);
    q.beats = kind < 5 ? 1 + rng.below(8) : kind < 8 ? 1 + rng.below(64) : 1 + rng.below(256);
    q.addr = (rng.bits(ADDR_W) & ~uint64_t(BEAT - 1)) & tb::mask(ADDR_W);
    if (rng.chance(30)) q.addr = (q.addr | 0xfff) - BEAT * rng.below(20) - (BEAT - 1);  // near a 4 KB page end
    return q;
  };

  // One cycle of the bench. Returns the beats popped by each port.
  auto step = [&]() {
    std::array<bool, PORTS> pop{};
    dut->eval();

    // Requests
    for (unsigned p = 0; p < PORTS; p++) {
      if (!req_on[p] && generate && rng.chance(20)) {
        req_cur[p] = new_request(p);
        req_on[p] = true;
      }
      const uint8_t bit = 1u << p;
      dut->req_valid_i = req_on[p] ? (dut->req_valid_i | bit) : (dut->req_valid_i & ~bit);
      set_field(dut->req_addr_i, p * ADDR_W, ADDR_W, req_cur[p].addr);
      uint64_t beats = dut->req_beats_i;
      beats &= ~(uint64_t(0x1ff) << (9 * p));
      beats |= uint64_t(req_cur[p].beats & 0x1ff) << (9 * p);
      dut->req_beats_i = beats;
    }

    // Consumers
    uint8_t ready = 0;
    for (unsigned p = 0; p < PORTS; p++) ready |= uint8_t(rng.chance(ready_pct[p])) << p;
    dut->rd_ready_i = ready;

    // AR and R
    dut->m_axi_arready_i = rng.chance(ar_pct);
    if (!r_on) {
      std::vector<unsigned> ids;
      for (unsigned i = 0; i < PORTS; i++)
        if (!bursts[i].empty() && bursts[i].front().ready_at <= cycle) ids.push_back(i);
      if (!ids.empty() && rng.chance(r_pct)) {
        r_id = ids[rng.below(ids.size())];
        r_on = true;
      }
    }
    if (r_on) {
      const Burst& b = bursts[r_id].front();
      dut->m_axi_rid_i = r_id;
      for (unsigned w = 0; w < 4; w++) dut->m_axi_rdata_i[w] = word_at(b.addr, w);
      dut->m_axi_rresp_i = error_at(b.addr) ? 2 : 0;
      dut->m_axi_rlast_i = b.beats == 1;
    }
    dut->m_axi_rvalid_i = r_on;
    dut->eval();

    // Handshakes seen before the edge
    const bool ar_fire = dut->m_axi_arvalid_o && dut->m_axi_arready_i;
    const bool r_fire = dut->m_axi_rvalid_i && dut->m_axi_rready_o;
    std::array<bool, PORTS> req_fire{};
    for (unsigned p = 0; p < PORTS; p++) {
      req_fire[p] = req_on[p] && ((dut->req_ready_o >> p) & 1);
      pop[p] = ((dut->rd_valid_o >> p) & 1) && ((dut->rd_ready_i >> p) & 1);
      if (!pop[p]) continue;
      TB_CHECK(!expect[p].empty(), "port %u: beat without a request", p);
      const Request& q = expect[p].front();
      const uint64_t a = q.addr + uint64_t(BEAT) * beat_idx[p];
      for (unsigned w = 0; w < 4; w++) {
        const uint32_t got = dut->rd_data_o[p * 4 + w];
        TB_CHECK(got == word_at(a, w), "port %u beat %u of 0x%llx: word %u 0x%08x, expected 0x%08x", p,
                 beat_idx[p], (unsigned long long)q.addr, w, got, word_at(a, w));
      }
      const bool last = beat_idx[p] + 1 == q.beats;
      TB_CHECK(((dut->rd_last_o >> p) & 1) == last, "port %u beat %u: last %d, expected %d", p, beat_idx[p],
               (dut->rd_last_o >> p) & 1, last);
      TB_CHECK(((dut->rd_error_o >> p) & 1) == error_at(a), "port %u beat %u: error flag wrong", p, beat_idx[p]);
      n_err += error_at(a);
      popped[p]++;
      if (last) {
        expect[p].pop_front();
        beat_idx[p] = 0;
      } else {
        beat_idx[p]++;
      }
    }

    if (ar_fire) {
      const unsigned id = dut->m_axi_arid_o;
      const unsigned beats = dut->m_axi_arlen_o + 1u;
      TB_CHECK(id < PORTS, "AR ID %u", id);
      TB_CHECK(beats <= DEPTHS[id] && beats <= 16, "AR of %u beats on port %u", beats, id);
      const uint64_t ready_at = cycle + lat_min + rng.below(lat_max - lat_min + 1);
      const uint64_t after = bursts[id].empty() ? 0 : bursts[id].back().ready_at;
      bursts[id].push_back({(uint64_t)dut->m_axi_araddr_o, beats, ready_at > after ? ready_at : after});
      ar_beats[id] += beats;
      n_burst++;
      // Space is reserved before AR: region and output stage
      TB_CHECK(ar_beats[id] - popped[id] <= DEPTHS[id] + OUT_DEPTH, "port %u: %llu beats open, region %u", id,
               (unsigned long long)(ar_beats[id] - popped[id]), DEPTHS[id]);
    }
    if (r_fire) {
      Burst& b = bursts[r_id].front();
      b.addr += BEAT;
      if (--b.beats == 0) {
        bursts[r_id].pop_front();
        r_on = false;
      }
    }
    for (unsigned p = 0; p < PORTS; p++) {
      if (!req_fire[p]) continue;
      expect[p].push_back(req_cur[p]);
      requested[p] += req_cur[p].beats;
      req_on[p] = false;
    }

    half(1);
    half(0);
    cycle++;
    TB_CHECK(!ctx->gotError(), "assertion failure (see above)");
    return pop;
  };

  auto open_beats = [&](unsigned p) { return requested[p] - popped[p] + (req_on[p] ? 1 : 0); };

  // --------------------------------------------------------------------------
  // Random traffic, with one consumer at a time stalled for a whole phase
  // --------------------------------------------------------------------------
  const uint64_t phase_len = 3000;
  uint64_t n_stall_phases = 0;
  while (cycle < ncycles) {
    static const unsigned pct[] = {100, 70, 30, 5};
    for (unsigned p = 0; p < PORTS; p++) ready_pct[p] = pct[rng.below(4)];
    int stalled = rng.chance(50) ? int(rng.below(PORTS)) : -1;
    if (stalled >= 0) ready_pct[stalled] = 0;
    lat_min = rng.chance(50) ? 12 : 2;
    lat_max = lat_min + (rng.chance(50) ? 0 : 40);
    ar_pct = rng.chance(50) ? 100 : 50;
    r_pct = rng.chance(50) ? 100 : 60;

    // A port that is not stalled must deliver while another one is
    std::array<uint64_t, PORTS> popped_at{};
    std::array<bool, PORTS> open_at{};
    for (unsigned p = 0; p < PORTS; p++) {
      popped_at[p] = popped[p];
      open_at[p] = open_beats(p) > 0;
    }
    for (uint64_t i = 0; i < phase_len; i++) step();
    if (stalled >= 0) {
      n_stall_phases++;
      for (unsigned p = 0; p < PORTS; p++) {
        if (int(p) == stalled || !open_at[p]) continue;
        TB_CHECK(popped[p] > popped_at[p], "port %u delivered nothing while port %d was stalled", p, stalled);
      }
    }
  }

  // --------------------------------------------------------------------------
  // Drain, long enough for 512 beats through a region of two entries
  // --------------------------------------------------------------------------
  generate = false;
  ready_pct.fill(100);
  for (uint64_t i = 0; i < 30000; i++) {
    bool open = false;
    for (unsigned p = 0; p < PORTS; p++) open |= open_beats(p) > 0;
    if (!open) break;
    step();
  }
  for (unsigned p = 0; p < PORTS; p++)
    TB_CHECK(open_beats(p) == 0, "port %u: %llu beats not delivered after the drain", p,
             (unsigned long long)open_beats(p));

  // --------------------------------------------------------------------------
  // Rate of one port alone: 256 beats at a fixed memory latency of 12
  // --------------------------------------------------------------------------
  lat_min = lat_max = 12;
  ar_pct = r_pct = 100;
  std::array<double, PORTS> rate{};
  for (unsigned p = 0; p < PORTS; p++) {
    req_cur[p] = {0x10000ULL * (p + 1), 256};
    req_on[p] = true;
    const uint64_t start = cycle;
    uint64_t first = 0;
    while (open_beats(p) > 0 && cycle - start < 4000) {
      auto pop = step();
      if (pop[p] && first == 0) first = cycle;
    }
    TB_CHECK(open_beats(p) == 0, "port %u: rate run did not finish", p);
    rate[p] = 255.0 / double(cycle - first);
    std::printf("tb_axi_rd: port %u (%u entries) alone: %.2f beats per cycle after the first beat\n", p, DEPTHS[p],
                rate[p]);
    // Two bursts of region cover the round trip, so one beat per cycle
    if (DEPTHS[p] >= 32) TB_CHECK(rate[p] > 0.95, "port %u: %.2f beats per cycle", p, rate[p]);
  }

  dut->final();
  uint64_t total = 0;
  for (unsigned p = 0; p < PORTS; p++) total += popped[p];
  std::printf("tb_axi_rd: %llu beats, %llu bursts, %llu error beats, %llu stall phases\n", (unsigned long long)total,
              (unsigned long long)n_burst, (unsigned long long)n_err, (unsigned long long)n_stall_phases);
  TB_CHECK(total > ncycles / 4 && n_stall_phases > 0 && n_err > 0, "weak stimulus");
  std::printf("PASS\n");
  return 0;
}
