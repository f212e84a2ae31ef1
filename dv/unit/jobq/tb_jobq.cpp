// ============================================================================
// tb_jobq.cpp : cfy_jobq unit testbench
// ============================================================================

#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "Vdut.h"
#include "../common/tb_common.h"

namespace {

using u64 = uint64_t;
using u32 = uint32_t;

uint64_t seed = 1;
uint64_t cycle = 0;

// ============================================================================
// Constants of the memory formats
// ============================================================================

constexpr u64 DEC_BASE = 0x0001000000ULL;
constexpr u64 ENC_BASE = 0x0001100000ULL;
constexpr u64 LIST_BASE = 0x0002000000ULL;
constexpr u64 TABLE_BASE = 0x0003000000ULL;
constexpr u64 RESULT_BASE = 0x0004000000ULL;
constexpr u64 COMB_BASE = 0x0005000000ULL;
unsigned RING_LOG2 = 3;  // +ring_log2
unsigned RING_SLOTS = 1u << RING_LOG2;
// Ring bases, within the regions from DEC_BASE and ENC_BASE
u64 dec_base = DEC_BASE;
u64 enc_base = ENC_BASE;

// Decode jobs the job queue holds fetched and not done with their tokens
// (+flight, for a build with another count)
unsigned JOBS_IN_FLIGHT = 8;

enum CandStatus { CRC_PASS, CRC_FAIL, EARLY_TERM, MALFORMED, BUS_ERROR, LENGTH, FRAMING, ABORTED };
enum JobStatus { J_OK, J_DESC_FORMAT, J_DESC_BUS, J_LIST_BUS, J_RESULT_BUS, J_ABORTED,
                 J_ENC_LENGTH, J_ENC_TABLE };

// ============================================================================
// Sparse memory with error beats
// ============================================================================

struct Memory {
  std::unordered_map<u64, uint8_t> bytes;
  std::set<u64> rd_error;  // 16-byte beat addresses
  std::set<u64> wr_error;

  uint8_t rd8(u64 a) const {
    auto it = bytes.find(a);
    return it == bytes.end() ? 0 : it->second;
  }
  void wr8(u64 a, uint8_t v) { bytes[a] = v; }
  u32 rd32(u64 a) const {
    return rd8(a) | rd8(a + 1) << 8 | rd8(a + 2) << 16 | (u32)rd8(a + 3) << 24;
  }
  void wr32(u64 a, u32 v) {
    for (int i = 0; i < 4; i++) wr8(a + i, (v >> (8 * i)) & 0xFF);
  }
  void wr64(u64 a, u64 v) {
    wr32(a, (u32)v);
    wr32(a + 4, (u32)(v >> 32));
  }
  void fill(u64 a, unsigned n, uint8_t v) {
    for (unsigned i = 0; i < n; i++) wr8(a + i, v);
  }
};

Memory mem;
tb::Rng* rng;

// ============================================================================
// Scenario
// ============================================================================

struct Table {
  u64 addr;
  unsigned n_log2;
  std::vector<uint8_t> bytes;  // whole beats
  unsigned nonfrozen;
  bool error;
};

struct Cand {
  unsigned n_log2 = 0, k = 0, e = 0, mode = 0, shift = 0, comb_read = 0, comb_write = 0, id = 0;
  u64 frozen_addr = 0, map_addr = 0, comb_addr = 0, result_addr = 0;
  uint64_t frozen_hi = 0, map_hi = 0, comb_hi = 0, result_hi = 0;
  bool list_error = false;
  int status = CRC_PASS;   // expected token status
  bool writes = true;      // result address usable
  bool write_fails = false;
  std::vector<uint8_t> map;
  int frozen_table = -1;
};

struct Job {
  unsigned number, slot;
  u64 base = DEC_BASE;
  bool desc_error = false;
  bool format_bad = false;
  unsigned count;
  unsigned l_log2, m_log2, q, crc_len, flags;
  unsigned fast = 0;          // descriptor word 0 [30:27]
  bool fast_default = false;  // word 0 [31]
  u32 poly, init, et;
  unsigned eff_l, eff_m, eff_q, eff_crc, eff_fast;
  u32 eff_poly, eff_init, eff_et;
  u64 list_addr;
  std::vector<Cand> cands;
  int status = J_OK;
  unsigned first_fail = 0, completed = 0;
  bool aborted = false;
  bool done = false;
  // fetch-ahead and abort timing, from the ports
  bool fetched = false;
  bool ahead = false;            // fetched while the job ahead had two or more tokens to go
  u64 abort_cycle = ~0ULL;
  u64 first_presented = ~0ULL;   // first cycle a token of the job was offered
  unsigned tokens = 0;
  unsigned presented = 0;        // tokens offered so far
  u64 queue_cycle = 0, fetch_cycle = 0, last_presented = 0;
  bool dropped = false;
  bool status_write_fails = false;
  bool held = false;             // fetched once a place was given back
};

struct Defaults {
  unsigned l_log2 = 2, m_log2 = 2, q = 4, crc_len = 24;
  u32 poly = 0x864CFB, init = 0, et = 0;
  unsigned fast = 0;
};

Defaults defs;
std::vector<Table> tables;
std::vector<std::vector<uint8_t>> maps;  // index by map number
std::vector<u64> map_addr_of;
std::vector<Job> jobs;

// Jobs whose candidates reach the token port
bool has_tokens(const Job& j) {
  return j.status == J_OK || j.status == J_RESULT_BUS || j.status == J_LIST_BUS;
}

unsigned q_limit(unsigned m_log2) { return m_log2 == 0 ? 2 : m_log2 == 1 ? 4 : 16; }

// frozen set with exactly k non-frozen positions of n
int make_table(unsigned n_log2, unsigned k, bool error) {
  Table t;
  unsigned n = 1u << n_log2;
  unsigned beats = n >= 128 ? n / 128 : 1;
  t.addr = TABLE_BASE + tables.size() * 0x100;
  t.n_log2 = n_log2;
  t.bytes.assign(beats * 16, 0);
  std::vector<unsigned> pos(n);
  for (unsigned i = 0; i < n; i++) pos[i] = i;
  for (unsigned i = 0; i < n; i++) std::swap(pos[i], pos[i + rng->below(n - i)]);
  std::vector<bool> frozen(n, true);
  for (unsigned i = 0; i < k; i++) frozen[pos[i]] = false;
  for (unsigned i = 0; i < n; i++)
    if (frozen[i]) t.bytes[i / 8] |= 1u << (i % 8);
  // bits past N in a short beat are not part of the set
  for (unsigned i = n; i < beats * 128; i++)
    if (rng->chance(50)) t.bytes[i / 8] |= 1u << (i % 8);
  t.nonfrozen = k;
  t.error = error;
  for (unsigned i = 0; i < t.bytes.size(); i++) mem.wr8(t.addr + i, t.bytes[i]);
  if (error) mem.rd_error.insert(t.addr + 16 * rng->below(beats));
  tables.push_back(t);
  return (int)tables.size() - 1;
}

// A table rewritten in place: a new entry at an existing address
int make_table_at(u64 addr, unsigned n_log2, unsigned k) {
  int t = make_table(n_log2, k, false);
  Table& x = tables[t];
  x.addr = addr;
  for (unsigned i = 0; i < x.bytes.size(); i++) mem.wr8(addr + i, x.bytes[i]);
  return t;
}

int make_map(int kind) {  // 0 valid, 1 not a permutation, 2 read error
  std::vector<uint8_t> m(32);
  for (int i = 0; i < 32; i++) m[i] = i;
  for (int i = 0; i < 32; i++) std::swap(m[i], m[i + rng->below(32 - i)]);
  if (kind == 1) m[0] = m[1];  // one value twice, one missing
  u64 addr = TABLE_BASE + 0x100000 + maps.size() * 0x40;
  std::vector<uint8_t> stored = m;
  for (int i = 0; i < 32; i++) stored[i] |= (uint8_t)(rng->bits(3) << 5);
  for (int i = 0; i < 32; i++) mem.wr8(addr + i, stored[i]);
  if (kind == 2) mem.rd_error.insert(addr + 16 * rng->below(2));
  maps.push_back(m);
  map_addr_of.push_back(addr);
  return (int)maps.size() - 1;
}

int make_map_at(u64 addr) {
  int m = make_map(0);
  map_addr_of[m] = addr;
  for (int i = 0; i < 32; i++) mem.wr8(addr + i, maps[m][i]);
  return m;
}

std::vector<int> good_maps;
int bad_perm_map, err_map;
unsigned result_counter = 0;
unsigned max_cands = 24;
unsigned fixed_n_log2 = 0;  // every candidate at this N when set
std::vector<unsigned> job_sizes;  // candidate counts in turn, when given
bool own_tables = false;          // no table or map shared by two candidates

// Directed scenarios
enum ForceError { FE_NONE, FE_DESC_BUS, FE_FORMAT, FE_LIST_BUS };
int force_error = FE_NONE;    // error of the job being built
int shared_table_pick = -1;   // every candidate of the job uses this table and map
int shared_map_pick = -1;

void build_job(Job& j, bool allow_errors) {
  j.l_log2 = rng->below(4);
  j.m_log2 = rng->below(3);
  j.q = 1 + rng->below(q_limit(j.m_log2));
  j.crc_len = rng->chance(30) ? 0 : (rng->chance(50) ? 24 : 1 + rng->below(32));
  j.poly = (u32)rng->bits(32);
  j.init = (u32)rng->bits(32);
  j.et = (u32)rng->bits(20);
  j.flags = rng->chance(25) ? (unsigned)rng->bits(3) : 0;
  j.fast = (unsigned)rng->bits(4);
  j.fast_default = rng->chance(25);
  j.count = 1 + rng->below(rng->chance(20) ? max_cands : 5);
  if (!job_sizes.empty()) j.count = job_sizes[j.number % job_sizes.size()];
  j.list_addr = LIST_BASE + (u64)j.number * 0x4000 + (rng->chance(30) ? 0xF00 : 0);

  // effective values after defaults
  j.eff_l = (j.flags & 1) ? defs.l_log2 : j.l_log2;
  j.eff_m = (j.flags & 1) ? defs.m_log2 : j.m_log2;
  j.eff_q = (j.flags & 1) ? defs.q : j.q;
  j.eff_crc = (j.flags & 2) ? defs.crc_len : j.crc_len;
  j.eff_poly = (j.flags & 2) ? defs.poly : j.poly;
  j.eff_init = (j.flags & 2) ? defs.init : j.init;
  j.eff_et = (j.flags & 4) ? defs.et : j.et;
  j.eff_fast = j.fast_default ? defs.fast : j.fast;

  unsigned count_field = j.count;
  if (allow_errors && rng->chance(8)) {
    switch (rng->below(5)) {
      case 0: count_field = 0; break;
      case 1: count_field = 65 + rng->below(60); break;
      case 2: j.m_log2 = 3; if (j.flags & 1) j.flags &= ~1u; j.eff_m = 3; break;
      case 3: j.q = q_limit(j.m_log2) + 1 + rng->below(8); if (j.flags & 1) j.flags &= ~1u;
              j.eff_q = j.q; j.eff_m = j.m_log2; j.eff_l = j.l_log2; break;
      default: j.list_addr += 8; break;
    }
    j.format_bad = true;
  }
  if (allow_errors && rng->chance(5)) j.desc_error = true;
  if (force_error == FE_DESC_BUS) j.desc_error = true;
  if (force_error == FE_FORMAT) {
    count_field = 0;
    j.format_bad = true;
  }

  // descriptor
  u64 slot_addr = j.base + (u64)j.slot * 64;
  u32 w0 = (count_field & 0x7F) | (j.l_log2 & 3) << 8 | (j.m_log2 & 3) << 10 | (j.q & 31) << 12 |
           (j.crc_len & 63) << 17 | (j.flags & 7) << 24 | (j.fast & 15) << 27 |
           (u32)j.fast_default << 31;
  mem.fill(slot_addr, 64, 0xA5);
  mem.wr32(slot_addr + 0, w0);
  mem.wr32(slot_addr + 4, j.poly);
  mem.wr32(slot_addr + 8, j.init);
  mem.wr32(slot_addr + 12, j.et | (u32)rng->bits(12) << 20);
  mem.wr32(slot_addr + 16, (u32)j.list_addr);
  mem.wr32(slot_addr + 20, (u32)(j.list_addr >> 32) | (u32)rng->bits(24) << 8);
  for (u64 b = 0; b < 4; b++) mem.rd_error.erase(slot_addr + 16 * b);
  for (u64 b = 0; b < 4; b++) mem.wr_error.erase(slot_addr + 16 * b);
  if (j.desc_error) mem.rd_error.insert(slot_addr + 16 * rng->below(2));
  if (allow_errors && rng->chance(4)) {
    mem.wr_error.insert(slot_addr + 48);
    j.status_write_fails = true;
  }

  if (j.desc_error) j.status = J_DESC_BUS;
  else if (j.format_bad) j.status = J_DESC_FORMAT;
  if (j.status != J_OK) return;

  // candidates
  int list_error_at = (allow_errors && rng->chance(6)) ? (int)rng->below(j.count) : -1;
  if (force_error == FE_LIST_BUS) list_error_at = (int)rng->below(j.count);
  bool first_table = true;
  int shared_table = -1;
  for (unsigned i = 0; i < j.count; i++) {
    Cand c;
    c.n_log2 = fixed_n_log2 ? fixed_n_log2 : 5 + rng->below(6);
    unsigned n = 1u << c.n_log2;
    unsigned kmin = j.eff_crc + 1;
    if (kmin > n) c.n_log2 = 10, n = 1024;
    c.k = kmin + rng->below(n - kmin + 1);
    c.mode = rng->below(3);
    if (c.mode == 0) c.e = n + rng->below(std::min<unsigned>(8192 - n, 3 * n) + 1);
    else c.e = 1 + rng->below(n);
    c.shift = rng->bits(2);
    c.comb_read = rng->chance(20);
    c.comb_write = rng->chance(20);
    c.id = (unsigned)rng->bits(16);
    c.comb_addr = COMB_BASE + rng->below(64) * 0x800;
    c.result_addr = RESULT_BASE + (u64)(result_counter++) * 0x100;

    // table choice, often shared inside the job
    int t;
    if (!own_tables && !first_table && shared_table >= 0 && rng->chance(50) &&
        tables[shared_table].n_log2 == c.n_log2 && tables[shared_table].nonfrozen == c.k) {
      t = shared_table;
    } else {
      t = make_table(c.n_log2, c.k, false);
    }
    first_table = false;
    shared_table = t;
    int m = good_maps[rng->below(good_maps.size())];
    if (own_tables) m = make_map(0);
    if (shared_table_pick >= 0) {
      t = shared_table_pick;
      m = shared_map_pick;
      c.n_log2 = tables[t].n_log2;
      c.k = tables[t].nonfrozen;
      unsigned nn = 1u << c.n_log2;
      c.mode = 1;
      c.e = 1 + rng->below(nn);
    }
    c.status = CRC_PASS;

    if (allow_errors && rng->chance(15)) {
      switch (rng->below(12)) {
        case 0: c.n_log2 = rng->chance(50) ? 4 : 11; c.status = MALFORMED; break;
        case 1: c.k = rng->chance(50) ? j.eff_crc : n + 1 + rng->below(50);
                c.status = MALFORMED; break;
        case 2: c.e = rng->chance(50) ? 0 : 8193 + rng->below(100); c.status = MALFORMED; break;
        case 3: c.mode = 3; c.status = MALFORMED; break;
        case 4: if (c.mode == 0) c.e = n - 1; else c.e = n + 1;
                c.status = (c.e == 0) ? MALFORMED : MALFORMED; break;
        case 5: c.frozen_hi = 1ULL << rng->below(24); c.status = MALFORMED; break;
        case 6: c.map_addr = 8; c.status = MALFORMED; break;
        case 7: t = make_table(c.n_log2, c.k == n ? c.k - 1 : c.k + 1, false);
                c.status = MALFORMED; break;
        case 8: m = bad_perm_map; c.status = MALFORMED; break;
        case 9: m = err_map; c.status = BUS_ERROR; break;
        case 10: t = make_table(c.n_log2, c.k, true); c.status = BUS_ERROR; break;
        default: c.result_hi = 1; c.writes = false; c.status = MALFORMED; break;
      }
    }
    if (c.status != CRC_PASS) shared_table = -1;
    c.frozen_table = t;
    c.frozen_addr = tables[t].addr;
    if (c.map_addr == 8) c.map_addr = map_addr_of[m] + 8;
    else c.map_addr = map_addr_of[m];
    c.map = maps[m];
    if (c.status == MALFORMED && c.map_addr % 16) c.map = maps[m];
    if ((c.comb_read || c.comb_write) && allow_errors && rng->chance(3)) {
      c.comb_addr += 4;
      c.status = MALFORMED;
    }
    if (c.writes && allow_errors && rng->chance(6)) {
      c.write_fails = true;
      mem.wr_error.insert(c.result_addr);
    }

    // entry in memory
    u64 ea = j.list_addr + 64ULL * i;
    mem.fill(ea, 64, 0x5A);
    u32 e0 = (c.n_log2 & 15) | (c.k & 0x7FF) << 8 | (c.mode & 3) << 20 | (c.shift & 3) << 22 |
             c.comb_read << 24 | c.comb_write << 25;
    mem.wr32(ea + 0, e0);
    mem.wr32(ea + 4, (c.e & 0x3FFF) | c.id << 16);
    mem.wr64(ea + 8, c.frozen_addr | c.frozen_hi << 40);
    mem.wr64(ea + 16, c.map_addr | c.map_hi << 40);
    mem.wr64(ea + 24, c.comb_addr | c.comb_hi << 40);
    mem.wr64(ea + 32, c.result_addr | c.result_hi << 40);
    // Bytes 48 to 63 are reserved and never read, so an error there has no
    // effect on the candidate.
    if (allow_errors && rng->chance(10)) mem.rd_error.insert(ea + 48);
    if ((int)i == list_error_at) {
      mem.rd_error.insert(ea + 16 * rng->below(3));
      c.list_error = true;
      c.status = BUS_ERROR;
      c.writes = false;
      j.cands.push_back(c);
      j.status = J_LIST_BUS;
      break;
    }
    j.cands.push_back(c);
  }

  // expected status word fields
  bool failed = false;
  for (auto& c : j.cands) {
    if (c.list_error || !c.writes) continue;
    j.completed++;
    if (c.write_fails && !failed) {
      failed = true;
      j.first_fail = &c - &j.cands[0];
    }
  }
  if (j.status == J_OK && failed) j.status = J_RESULT_BUS;
}

// ============================================================================
// Wide signal helpers
// ============================================================================

template <typename W>
void set128(W& w, const std::vector<uint8_t>& b) {
  for (int i = 0; i < 4; i++)
    w[i] = b[4 * i] | b[4 * i + 1] << 8 | b[4 * i + 2] << 16 | (u32)b[4 * i + 3] << 24;
}
template <typename W>
std::vector<uint8_t> get_bytes(const W& w, int n) {
  std::vector<uint8_t> b(n);
  for (int i = 0; i < n; i++) b[i] = (w[i / 4] >> (8 * (i % 4))) & 0xFF;
  return b;
}

}  // namespace

// ============================================================================
// Testbench
// ============================================================================

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  seed = tb::plusarg_u64(*ctx, "seed", 1);
  RING_LOG2 = (unsigned)tb::plusarg_u64(*ctx, "ring_log2", 3);
  RING_SLOTS = 1u << RING_LOG2;
  JOBS_IN_FLIGHT = (unsigned)tb::plusarg_u64(*ctx, "flight", JOBS_IN_FLIGHT);
  unsigned njobs = (unsigned)tb::plusarg_u64(*ctx, "jobs", 40);
  unsigned nenc = (unsigned)tb::plusarg_u64(*ctx, "encjobs", 8);
  bool errors = tb::plusarg_u64(*ctx, "errors", 1) != 0;
  bool aborts = tb::plusarg_u64(*ctx, "aborts", seed % 3 == 0) != 0;
  unsigned stall = (unsigned)tb::plusarg_u64(*ctx, "stall", 20);
  bool comb = tb::plusarg_u64(*ctx, "comb", 1) != 0;
  // Combining reads as the front end makes them: a body, then a tail once a
  // bank is held, and no tail once the abort of the read's job is seen
  bool split = tb::plusarg_u64(*ctx, "comb_split", 0) != 0;
  max_cands = (unsigned)tb::plusarg_u64(*ctx, "maxcands", 24);
  fixed_n_log2 = (unsigned)tb::plusarg_u64(*ctx, "n_log2", 0);
  u64 reset_at = tb::plusarg_u64(*ctx, "reset_at", 0);
  // Token rate: the consumers never wait and table halves come back at once,
  // so the gaps between candidate tokens show the table fetch alone.
  bool token_rate = tb::plusarg_u64(*ctx, "token_rate", 0) != 0;
  unsigned rd_latency = (unsigned)tb::plusarg_u64(*ctx, "latency", 12);
  // With latency_min set, each burst draws its latency from latency_min to
  // latency, as the top-level harness memory does.
  unsigned rd_latency_min = (unsigned)tb::plusarg_u64(*ctx, "latency_min", rd_latency);
  // Stream: a model of the LLR front end and the decoder takes the tokens
  // in place of a free-running consumer. Packets come as fast as its two
  // banks, its stages and a decoder of the given cycles per candidate allow,
  // so that the first packet of every job shows whether its token was ready.
  bool stream = tb::plusarg_u64(*ctx, "stream", 0) != 0;
  unsigned decode_cycles = (unsigned)tb::plusarg_u64(*ctx, "decode", 20);
  if (stream) token_rate = true;
  if (token_rate) stall = 0, errors = false, aborts = false, comb = false;
  // Directed scenarios of jobs fetched ahead. Rewrite: every job reads one
  // table and one map, rewritten in place before the next job is queued.
  // Ahead abort and ahead error: pairs of a long job and a short one behind
  // it, which is aborted once fetched or carries a descriptor or list error.
  bool rewrite = tb::plusarg_u64(*ctx, "rewrite", 0) != 0;
  bool ahead_abort = tb::plusarg_u64(*ctx, "ahead_abort", 0) != 0;
  bool ahead_error = tb::plusarg_u64(*ctx, "ahead_error", 0) != 0;
  bool directed = rewrite || ahead_abort || ahead_error;
  if (directed) errors = false, aborts = false;
  // Resize: once the given numbers of decode and encode jobs are queued,
  // both rings drain, are disabled, take SIZE resize_log2 and a new base,
  // and are enabled again. Toggle: each ring is disabled now and then for
  // up to 20 cycles while jobs are queued.
  unsigned resize_jobs = (unsigned)tb::plusarg_u64(*ctx, "resize", 0);
  unsigned resize_enc = (unsigned)tb::plusarg_u64(*ctx, "resize_enc", resize_jobs);
  unsigned resize_log2 = (unsigned)tb::plusarg_u64(*ctx, "resize_log2", 1);
  bool toggle = tb::plusarg_u64(*ctx, "toggle", 0) != 0;
  // Job sizes in turn (+sizes=1,2,32), each candidate with its own tables,
  // and every job queued as soon as a slot is free
  if (const char* arg = ctx->commandArgsPlusMatch("sizes=")) {
    const char* p = std::strchr(arg, '=');
    while (p && *p) {
      job_sizes.push_back((unsigned)std::strtoul(p + 1, nullptr, 10));
      p = std::strchr(p + 1, ',');
    }
    own_tables = true;
  }
  std::vector<unsigned> plus_sizes = job_sizes;
  tb::Rng r(seed);
  bool dbg = getenv("TBDBG") != nullptr;
  rng = &r;
  auto top = std::make_unique<Vdut>(ctx.get());

  for (int i = 0; i < 6; i++) good_maps.push_back(make_map(0));
  bad_perm_map = make_map(1);
  err_map = make_map(2);

  // encode jobs are generated up front and take their slots when queued
  struct EncJob {
    unsigned slot = 0, n_log2, k, e, mode, crc_len;
    u64 base = ENC_BASE;
    bool format_bad = false, table_bad = false;
    int table = -1, map = -1;
    int done_status = J_OK;
    int status = J_OK;
  };
  std::vector<EncJob> enc_jobs;
  for (unsigned i = 0; i < nenc; i++) {
    EncJob ej;
    ej.n_log2 = 5 + r.below(6);
    unsigned n = 1u << ej.n_log2;
    ej.crc_len = r.below(std::min<unsigned>(n, 33));
    ej.k = ej.crc_len + 1 + r.below(n - ej.crc_len);
    ej.mode = r.below(3);
    ej.e = ej.mode == 0 ? n + r.below(n + 1) : 1 + r.below(n);
    ej.table = make_table(ej.n_log2, ej.k, errors && r.chance(10));
    ej.map = good_maps[r.below(good_maps.size())];
    if (errors && r.chance(10)) ej.map = r.chance(50) ? bad_perm_map : err_map;
    if (errors && r.chance(10)) {
      ej.format_bad = true;
      ej.mode = 3;
    }
    ej.table_bad = tables[ej.table].error || ej.map == bad_perm_map || ej.map == err_map;
    ej.done_status = r.chance(15) ? J_ENC_LENGTH : J_OK;
    ej.status = ej.format_bad ? J_DESC_FORMAT : ej.table_bad ? J_ENC_TABLE : ej.done_status;
    enc_jobs.push_back(ej);
  }

  // ==========================================================================
  // Port defaults and reset
  // ==========================================================================

  top->clk_i = 0;
  top->rst_ni = 0;
  top->dec_base_i = DEC_BASE;
  top->dec_size_i = RING_LOG2;
  top->enc_base_i = ENC_BASE;
  top->enc_size_i = RING_LOG2;
  top->def_l_log2_i = defs.l_log2;
  top->def_m_log2_i = defs.m_log2;
  top->def_q_i = defs.q;
  top->def_crc_len_i = defs.crc_len;
  top->def_crc_poly_i = defs.poly;
  top->def_crc_init_i = defs.init;
  top->def_et_i = defs.et;
  // A nonzero fast-node default, so that a job taking it differs from one
  // that keeps its own zero flags
  defs.fast = 1 + (unsigned)(seed % 15);
  top->def_fast_i = defs.fast;
  for (int i = 0; i < 4; i++) {
    top->eval();
    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
  }
  top->rst_ni = 1;

  // ==========================================================================
  // Bus model state
  // ==========================================================================

  struct Burst {
    unsigned id;
    u64 addr;
    unsigned len, beat = 0;
    u64 ready_at;
    bool error = false;
    std::vector<std::pair<u64, std::vector<uint8_t>>> data;  // committed with the response
  };
  std::map<unsigned, std::deque<Burst>> rq;
  bool r_active = false;
  Burst r_cur{};
  std::deque<Burst> awq, bq;
  std::map<unsigned, unsigned> rd_outstanding;

  // stand-in decode core
  struct Token {
    unsigned tag, index, status, first, last, n_log2, k, e, crc_len;
    unsigned job;
  };
  std::deque<Token> cand_q;
  struct TableTok {
    unsigned half, loaded, status;
  };
  std::deque<TableTok> table_q;
  std::vector<std::vector<std::vector<uint8_t>>> half_rows(2,
      std::vector<std::vector<uint8_t>>(8, std::vector<uint8_t>(16, 0)));
  bool half_held[2] = {false, false};
  struct Beat {
    std::vector<uint8_t> data;
    bool record, last;
  };
  std::deque<Beat> res_beats;
  std::deque<std::pair<u64, unsigned>> releases;  // cycle, half
  u64 next_result_at = 0;

  // expected record per result address
  struct Rec {
    std::vector<uint8_t> normal, aborted, payload;
    unsigned job;
  };
  std::map<u64, Rec> recs;

  // dec ring bookkeeping
  unsigned next_job = 0, tail = 0, head_seen = 0, jobs_done = 0, fetch_seen = 0;
  std::vector<int> slot_job(RING_SLOTS, -1);
  unsigned expect_token_job = 0, expect_token_cand = 0;
  unsigned tokens_seen = 0;
  std::vector<int> job_abort_token(njobs, -1);  // first token index with ABORTED status
  unsigned events_count[18] = {0};
  unsigned pend_abort_slot = 0;
  int pend_abort_job = -1;
  u64 pend_abort_cycle = 0;
  bool pend_abort = false;
  unsigned cand_pass = 0, cand_fail = 0, cand_et = 0, cand_errors = 0, cand_aborted_seen = 0;
  // jobs whose token carried each fast-node flag of the descriptor, and the default
  unsigned fast_flag_jobs[4] = {0, 0, 0, 0}, fast_default_jobs = 0;
  unsigned job_errors_expected = 0;

  // enc bookkeeping
  unsigned enc_tail = 0, enc_next = 0, enc_done_jobs = 0;
  std::deque<std::pair<unsigned, unsigned>> enc_pending;  // job index, tag
  std::vector<std::vector<uint8_t>> enc_rows(8, std::vector<uint8_t>(16, 0));
  u64 enc_done_at = 0;
  bool enc_busy_model = false;

  // combining buffer requester: one write-back at a time, reads may follow
  // a write-back before its response
  std::unordered_map<u64, uint8_t> comb_shadow;
  bool cw_req = false, cw_done_wait = false;
  u64 cw_addr = 0;
  unsigned cw_beats = 0;
  std::deque<std::vector<uint8_t>> cw_data;
  bool cw_expect_error = false;
  unsigned cw_ops = 0, cr_ops = 0, cr_errors = 0, cr_beside_cw = 0, cr_held_ops = 0;
  bool cr_held = false;  // the read waits for an overlapping write-back
  bool cr_req = false, cr_active = false;
  u64 cr_addr = 0;
  unsigned cr_beats = 0, cr_beat = 0;
  std::vector<uint8_t> cr_expect;
  std::vector<bool> cr_expect_err;
  u64 comb_lo = COMB_BASE + 0x100000;
  // Combining requests in order, against which every AR with ID 2 is matched
  struct CombRange {
    u64 addr;
    unsigned beats;
  };
  std::deque<CombRange> comb_ar_expect;
  // Split reads: 0 idle, 1 body, 2 waiting for the bank, 3 tail
  unsigned sp_phase = 0, sp_tag = 0, sp_body = 0;
  u64 sp_addr = 0, sp_bank_at = 0;
  bool sp_aborted = false, sp_abort_sent = false;
  int last_tok_tag = -1;
  unsigned sp_tails = 0, sp_dropped = 0, sp_withdrawn = 0, sp_aborts = 0;
  u64 dropped_tail_lo = 0;
  bool dropped_tail_live = false;
  for (int i = 0; i < 8; i++) mem.rd_error.insert(comb_lo + 0x3000 + 0x10 * r.below(0x100));
  for (int i = 0; i < 8; i++) mem.wr_error.insert(comb_lo + 0x2000 + 0x10 * r.below(0x100));
  auto comb_byte = [&](u64 a) {
    auto it = comb_shadow.find(a);
    return it == comb_shadow.end() ? mem.rd8(a) : it->second;
  };

  std::vector<u64> token_cycles;
  std::vector<u64> r_beat_cycles;
  // First tokens offered in the cycle after the last token of the job ahead
  // was taken, so that the token port had no idle cycle at the boundary
  unsigned tokens_across = 0;
  bool last_taken = false;

  // Front end and decoder model of the stream runs. Candidate i of the
  // stream takes the bank that candidate i - 2 frees when pre-computation
  // has read it, its packet follows the packet ahead and waits for the
  // finish stage to hand on candidate i - 2, and the decoder runs one
  // candidate at a time: pre-computation for N/32 + 8 cycles, then the
  // decode. Its first beat comes three cycles after the token is taken at
  // the earliest (prepare place, bank, receive stage).
  constexpr u64 NONE = ~0ULL;
  constexpr u64 TAKE_TO_BEAT = 3;
  constexpr u64 BANK_TO_BEAT = 2;
  constexpr u64 FINISH_CYCLES = 3;
  struct StreamCand {
    unsigned job = 0, index = 0, beats = 0, pcms = 0;
    u64 presented = NONE, taken = NONE, bank = NONE, start = NONE, end = NONE;
    u64 handed = NONE, pcms_end = NONE, other = NONE;
  };
  std::vector<StreamCand> sm;
  size_t sm_next_bank = 0, sm_next_packet = 0, sm_next_pop = 0;
  unsigned sm_banks_free = 2;
  u64 sm_last_end = 0, sm_dec_free = 0, sm_presented = NONE;
  std::deque<u64> sm_bank_frees;
  bool sm_pop = false;

  // A job dropped before its first token gets aborted records from the job
  // queue itself, with the combining flag clear.
  auto expect_dropped = [&](const Job& j) {
    for (unsigned i = 0; i < j.cands.size(); i++) {
      const Cand& c = j.cands[i];
      if (!c.writes) continue;
      Rec rec;
      rec.job = j.number;
      rec.normal.assign(16, 0);
      u32 a0 = ABORTED | i << 24;
      for (int b = 0; b < 4; b++) {
        rec.normal[b] = (a0 >> (8 * b)) & 0xFF;
        rec.normal[4 + b] = ((j.number & 0xFF) >> (8 * b)) & 0xFF;
      }
      rec.aborted = rec.normal;
      recs[c.result_addr] = rec;
    }
  };

  // The status word of a job, read when HEAD passes its slot
  auto check_word = [&](const Job& j) {
    u64 sa = j.base + 64ULL * j.slot + 48;
    if (mem.wr_error.count(sa)) return;
    u32 w0 = mem.rd32(sa), w1 = mem.rd32(sa + 4);
    unsigned status = j.aborted ? J_ABORTED : j.status;
    u32 e0 = status | 1u << 4 | j.first_fail << 8 | (j.number & 0xFF) << 16;
    TB_CHECK(w0 == e0, "job %u status word %08x expected %08x", j.number, w0, e0);
    TB_CHECK(w1 == j.completed, "job %u completed %u expected %u", j.number, w1, j.completed);
    TB_CHECK(mem.rd32(sa + 8) == 0 && mem.rd32(sa + 12) == 0, "status word reserved");
  };
  const u64 REWRITE_FROZEN = TABLE_BASE + 0x200000;
  const u64 REWRITE_MAP = TABLE_BASE + 0x210000;
  unsigned frozen_reads = 0, map_reads = 0, ahead_aborts = 0, late_aborts = 0;
  std::deque<int> abort_targets;
  unsigned status_next = 0;  // ring slot of the next decode status word
  unsigned desc_next = 0, enc_desc_next = 0, enc_status_next = 0, enc_fetch_seen = 0;
  // Resize phases: 0 queuing, 1 draining, 2 disabled, 3 done or not asked for
  int resize_phase = resize_jobs != 0 ? 0 : 3;
  u64 resize_cycle = 0;
  unsigned resize_from = RING_LOG2, resize_dec_at = 0, resize_enc_at = 0;
  resize_enc = std::min(resize_enc, nenc);
  // Cycles left disabled, and fetches seen while disabled
  unsigned dec_off = 0, enc_off = 0;
  unsigned dec_off_fetches = 0, enc_off_fetches = 0, dec_late = 0, enc_late = 0;
  bool dec_on = true, enc_on = true;
  u64 limit = 400000 + 20000ULL * njobs;
  u64 finish_at = 0;
  auto stall_ok = [&]() { return !r.chance(stall); };

  for (cycle = 0; cycle < limit; cycle++) {
    // reset in mid-traffic: every valid and AXI ready drops, the rings return
    // to zero, and the run ends
    if (reset_at != 0 && cycle == reset_at) {
      top->rst_ni = 0;
      top->eval();
      for (int i = 0; i < 3; i++) {
        top->clk_i = 0;
        top->eval();
        TB_CHECK(!top->m_axi_arvalid_o && !top->m_axi_awvalid_o && !top->m_axi_wvalid_o &&
                 !top->m_axi_rready_o && !top->m_axi_bready_o, "AXI active in reset");
        TB_CHECK(!top->cand_valid_o && !top->table_valid_o && !top->ftab_wr_valid_o &&
                 !top->enc_job_valid_o && !top->enc_ftab_wr_valid_o && !top->abort_valid_o &&
                 !top->comb_rd_valid_o && !top->comb_wr_done_valid_o && top->events_o == 0,
                 "stream valid in reset");
        TB_CHECK(top->dec_head_o == 0 && top->dec_fetch_o == 0 && top->dec_seq_o == 0 &&
                 top->enc_head_o == 0 && top->enc_fetch_o == 0 && top->enc_seq_o == 0,
                 "ring state in reset");
        top->clk_i = 1;
        top->eval();
      }
      std::printf("PASS tb_jobq: reset at cycle %llu with %u jobs done (SEED=%llu)\n",
                  (unsigned long long)cycle, jobs_done, (unsigned long long)seed);
      top->final();
      return 0;
    }

    // ------------------------------------------------------------------------
    // Ring doorbells
    // ------------------------------------------------------------------------
    unsigned head = top->dec_head_o;

    // A SIZE write leaves HEAD, TAIL and FETCH at their values modulo the
    // new slot count, and the job tags count on.
    bool dec_gate = resize_phase < 3 && next_job >= resize_jobs;
    bool enc_gate = resize_phase < 3 && enc_next >= resize_enc;
    if (resize_phase == 0 && dec_gate && enc_gate) resize_phase = 1;
    if (resize_phase == 1 && jobs_done == next_job && enc_done_jobs == enc_next &&
        top->enc_head_o == enc_tail && !top->dec_busy_o && !top->enc_busy_o) {
      resize_phase = 2;
      resize_cycle = cycle;
    }
    if (resize_phase == 2 && cycle == resize_cycle + 4) {
      resize_dec_at = tail;
      resize_enc_at = enc_tail;
      RING_LOG2 = resize_log2;
      RING_SLOTS = 1u << RING_LOG2;
      unsigned m = RING_SLOTS - 1;
      tail &= m, head_seen &= m, fetch_seen &= m, status_next &= m, desc_next &= m;
      enc_tail &= m, enc_fetch_seen &= m, enc_status_next &= m, enc_desc_next &= m;
      slot_job.assign(RING_SLOTS, -1);
      dec_base = DEC_BASE + 0x10000;
      enc_base = ENC_BASE + 0x10000;
      top->dec_size_i = RING_LOG2;
      top->enc_size_i = RING_LOG2;
      top->dec_base_i = dec_base;
      top->enc_base_i = enc_base;
      head = tail;
    }
    if (resize_phase == 2 && cycle == resize_cycle + 8) {
      TB_CHECK(top->dec_head_o == head_seen && top->dec_fetch_o == fetch_seen &&
                   top->dec_seq_o == (next_job & 0xFF),
               "decode HEAD %u FETCH %u SEQ %u after SIZE %u to %u at %u, expected %u, %u, %u",
               top->dec_head_o, top->dec_fetch_o, top->dec_seq_o, resize_from, RING_LOG2,
               resize_dec_at, head_seen, fetch_seen, next_job & 0xFF);
      TB_CHECK(top->enc_head_o == enc_tail && top->enc_fetch_o == enc_tail &&
                   top->enc_seq_o == (enc_next & 0xFF),
               "encode HEAD %u FETCH %u SEQ %u after SIZE %u to %u at %u, expected %u, %u, %u",
               top->enc_head_o, top->enc_fetch_o, top->enc_seq_o, resize_from, RING_LOG2,
               resize_enc_at, enc_tail, enc_tail, enc_next & 0xFF);
      resize_phase = 3;
    }

    if (toggle) {
      if (dec_off != 0) dec_off--;
      else if (r.chance(2)) dec_off = 1 + (unsigned)r.below(20);
      if (enc_off != 0) enc_off--;
      else if (r.chance(2)) enc_off = 1 + (unsigned)r.below(20);
    }
    dec_on = resize_phase != 2 && dec_off == 0;
    enc_on = resize_phase != 2 && enc_off == 0;
    if (dec_on) dec_off_fetches = 0;
    if (enc_on) enc_off_fetches = 0;

    unsigned outstanding = (tail - head) & (RING_SLOTS - 1);
    // A rewrite waits until the job ahead has read the table and the map,
    // and the short job of a pair is queued with the long one.
    bool queue_now = false;
    if (next_job < njobs && !dec_gate && outstanding < RING_SLOTS - 1) {
      if (rewrite) queue_now = frozen_reads >= next_job && map_reads >= next_job;
      else if (ahead_abort || ahead_error) queue_now = next_job % 2 == 1 || r.chance(10);
      else queue_now = !plus_sizes.empty() || r.chance(10);
    }
    if (queue_now) {
      unsigned slot = tail;
      if (slot_job[slot] >= 0 && !jobs[slot_job[slot]].done) {
        // slot still owned, wait
      } else {
        Job j;
        j.number = next_job;
        j.slot = slot;
        j.base = dec_base;
        jobs.push_back(j);
        force_error = FE_NONE;
        shared_table_pick = shared_map_pick = -1;
        job_sizes = plus_sizes;
        if (rewrite) {
          fixed_n_log2 = 7;
          shared_table_pick = make_table_at(REWRITE_FROZEN, 7, 33 + r.below(96));
          shared_map_pick = make_map_at(REWRITE_MAP);
          job_sizes = {8};
        }
        if (ahead_abort || ahead_error) {
          own_tables = true;
          job_sizes = {24, 4};
          if (ahead_error && next_job % 2 == 1) force_error = 1 + (next_job / 2) % 3;
        }
        jobs.back().queue_cycle = cycle;
        build_job(jobs.back(), errors);
        if (dbg) std::printf("tb job %u slot %u status %d count %u cands %zu\n", next_job, slot, jobs.back().status, jobs.back().count, jobs.back().cands.size());
        slot_job[slot] = next_job;
        if (ahead_abort && next_job % 2 == 1) abort_targets.push_back(next_job);
        next_job++;
        tail = (tail + 1) & (RING_SLOTS - 1);
      }
    }
    top->dec_tail_i = tail;
    top->dec_enable_i = dec_on;

    unsigned enc_head = top->enc_head_o;
    if (enc_next < nenc && !enc_gate &&
        ((enc_tail - enc_head) & (RING_SLOTS - 1)) < RING_SLOTS - 1 && r.chance(5)) {
      EncJob& ej = enc_jobs[enc_next];
      ej.slot = enc_tail;
      ej.base = enc_base;
      u64 sa = ej.base + 64ULL * ej.slot;
      mem.fill(sa, 64, 0);
      mem.wr32(sa + 0, ej.n_log2 | ej.k << 8 | ej.mode << 20 | ej.crc_len << 24);
      mem.wr32(sa + 4, ej.e | 0x1234u << 16);
      mem.wr32(sa + 8, 0xDEADBEEF);
      mem.wr32(sa + 12, 0x0);
      mem.wr64(sa + 16, tables[ej.table].addr);
      mem.wr64(sa + 24, map_addr_of[ej.map]);
      enc_next++;
      enc_tail = (enc_tail + 1) & (RING_SLOTS - 1);
    }
    top->enc_tail_i = enc_tail;
    top->enc_enable_i = enc_on;

    // ------------------------------------------------------------------------
    // Abort requests
    // ------------------------------------------------------------------------
    top->abort_req_valid_i = 0;
    // The short job of a pair is aborted once fetched: before its first
    // token in three pairs of four, after it in the fourth.
    if (ahead_abort && !pend_abort && !abort_targets.empty()) {
      int abort_target = abort_targets.front();
      Job& x = jobs[abort_target];
      bool late = (x.number / 2) % 4 == 3;
      bool go = late ? x.first_presented != ~0ULL : x.fetched;
      if (go) {
        top->abort_req_valid_i = 1;
        top->abort_req_index_i = x.slot;
        pend_abort = true;
        pend_abort_slot = x.slot;
        pend_abort_cycle = cycle;
        pend_abort_job = abort_target;
        if (late) late_aborts++;
        else {
          TB_CHECK(x.ahead && x.first_presented == ~0ULL,
                   "job %u not fetched ahead, or a token offered, when aborted", x.number);
          ahead_aborts++;
        }
        abort_targets.pop_front();
      }
    }
    // A split read's job is aborted while its tail is not yet requested.
    if (split && !pend_abort && !sp_abort_sent && (sp_phase == 1 || sp_phase == 2) &&
        r.chance(3)) {
      for (unsigned n = 0; n < jobs.size(); n++) {
        Job& x = jobs[n];
        if ((x.number & 0xFF) != sp_tag || x.done || x.aborted || !x.fetched) continue;
        top->abort_req_valid_i = 1;
        top->abort_req_index_i = x.slot;
        pend_abort = true;
        pend_abort_slot = x.slot;
        pend_abort_cycle = cycle;
        pend_abort_job = (int)n;
        sp_abort_sent = true;
        sp_aborts++;
        break;
      }
    }
    if (aborts && !pend_abort && (resize_phase == 0 || resize_phase == 3) &&
        r.below(1000) < 3 && cycle > 200) {
      unsigned slot = r.below(RING_SLOTS);
      top->abort_req_valid_i = 1;
      top->abort_req_index_i = slot;
      pend_abort = true;
      pend_abort_slot = slot;
      pend_abort_cycle = cycle;
      // against the tail as written in this cycle
      unsigned rel = (slot - head) & (RING_SLOTS - 1);
      unsigned queued = (tail - head) & (RING_SLOTS - 1);
      pend_abort_job = rel < queued ? slot_job[slot] : -1;
    }

    // ------------------------------------------------------------------------
    // AXI slave outputs
    // ------------------------------------------------------------------------
    top->m_axi_arready_i = stall_ok();
    top->m_axi_awready_i = stall_ok();
    top->m_axi_wready_i = !awq.empty() && stall_ok();
    if (!r_active) {
      std::vector<unsigned> ids;
      for (auto& kv : rq)
        if (!kv.second.empty() && kv.second.front().ready_at <= cycle) ids.push_back(kv.first);
      if (!ids.empty()) {
        unsigned id = ids[r.below(ids.size())];
        r_cur = rq[id].front();
        rq[id].pop_front();
        r_active = true;
      }
    }
    top->m_axi_rvalid_i = r_active && stall_ok();
    if (r_active) {
      u64 a = r_cur.addr + 16ULL * r_cur.beat;
      std::vector<uint8_t> d(16);
      for (int i = 0; i < 16; i++) d[i] = mem.rd8(a + i);
      set128(top->m_axi_rdata_i, d);
      top->m_axi_rid_i = r_cur.id;
      top->m_axi_rresp_i = mem.rd_error.count(a) ? 2 : 0;
      top->m_axi_rlast_i = r_cur.beat == r_cur.len;
    }
    top->m_axi_bvalid_i = !bq.empty() && bq.front().ready_at <= cycle && stall_ok();
    if (!bq.empty()) {
      top->m_axi_bid_i = bq.front().id;
      top->m_axi_bresp_i = bq.front().error ? 2 : 0;
    }

    // ------------------------------------------------------------------------
    // Stand-in decode core and encoder outputs
    // ------------------------------------------------------------------------
    top->cand_ready_i = (token_rate || cand_q.size() < 3) && stall_ok();
    top->table_ready_i = (token_rate || table_q.size() < 3) && stall_ok();
    if (stream) {
      // banks read by pre-computation are free again
      while (!sm_bank_frees.empty() && sm_bank_frees.front() <= cycle) {
        sm_bank_frees.pop_front();
        sm_banks_free++;
      }
      // the head of the prepare stage takes a free bank
      while (sm_next_bank < sm.size() && sm_banks_free > 0 && sm[sm_next_bank].taken < cycle) {
        sm[sm_next_bank++].bank = cycle;
        sm_banks_free--;
      }
      // next packet, and the earliest cycle it could have started with its token at hand
      if (sm_next_packet < sm.size()) {
        size_t i = sm_next_packet;
        StreamCand& c = sm[i];
        u64 bank_at = i < 2 ? 0 : sm[i - 2].pcms_end;
        u64 finish_at = i < 2 ? 0 : sm[i - 2].handed + 1;
        bool finish_free = i < 2 || (sm[i - 2].handed != NONE && sm[i - 2].handed < cycle);
        if (c.bank != NONE && cycle >= c.bank + BANK_TO_BEAT && cycle >= c.taken + TAKE_TO_BEAT &&
            cycle > sm_last_end && finish_free) {
          c.other = std::max({sm_last_end + 1, bank_at + BANK_TO_BEAT, finish_at});
          c.start = cycle;
          c.end = cycle + c.beats - 1;
          c.handed = c.end + FINISH_CYCLES;
          sm_last_end = c.end;
          sm_next_packet++;
        }
      }
      // the decoder pops a handed bank with its table token
      sm_pop = sm_next_pop < sm_next_packet && sm[sm_next_pop].handed < cycle &&
               cycle >= sm_dec_free && top->table_valid_o;
      if (sm_pop) {
        StreamCand& c = sm[sm_next_pop++];
        c.pcms_end = cycle + 1 + c.pcms;
        sm_bank_frees.push_back(c.pcms_end);
        sm_dec_free = c.pcms_end + decode_cycles + 1;
        if (top->table_loaded_o) releases.emplace_back(c.pcms_end + decode_cycles, top->table_half_o);
      }
      top->cand_ready_i = sm.size() - sm_next_packet < 2;
      top->table_ready_i = sm_pop;
    }
    top->table_release_i = 0;
    if (!releases.empty() && releases.front().first <= cycle) {
      top->table_release_i = 1;
      top->table_release_half_i = releases.front().second;
    }
    if (res_beats.empty() && !cand_q.empty() && !table_q.empty() && cycle >= next_result_at) {
      Token t = cand_q.front();
      TableTok tt = table_q.front();
      cand_q.pop_front();
      table_q.pop_front();
      Job& j = jobs[t.job];
      Cand& c = j.cands[t.index];
      // table token agrees with the candidate token
      bool aborted_tok = t.status == ABORTED || tt.status == ABORTED;
      if (!aborted_tok) {
        TB_CHECK(tt.status == t.status, "table status %u cand status %u", tt.status, t.status);
        TB_CHECK(tt.loaded == (t.status == CRC_PASS), "table loaded %u status %u", tt.loaded,
                 t.status);
      }
      if (tt.loaded && !token_rate) {
        TB_CHECK(half_held[tt.half], "loaded half %u not owned", tt.half);
        const Table& tb = tables[c.frozen_table];
        unsigned beats = tb.bytes.size() / 16;
        for (unsigned b = 0; b < beats; b++)
          for (int i = 0; i < 16; i++)
            TB_CHECK(half_rows[tt.half][b][i] == tb.bytes[16 * b + i],
                     "frozen set job %u cand %u beat %u byte %d", t.job, t.index, b, i);
        releases.emplace_back(cycle + 20 + r.below(60), tt.half);
      }
      // record
      unsigned status = t.status;
      unsigned pay_bits = 0;
      unsigned crc_pass = 0, early = 0;
      if (status == CRC_PASS) {
        unsigned pick = r.below(20);
        if (pick < 10) status = CRC_PASS, crc_pass = 1;
        else if (pick < 15) status = CRC_FAIL;
        else if (pick < 18) status = EARLY_TERM, early = 1;
        else status = r.chance(50) ? LENGTH : FRAMING;
        if (status <= CRC_FAIL) pay_bits = c.k - j.eff_crc;
      }
      unsigned comb = r.bits(1), pos = r.bits(3), pm = r.bits(12), offs = r.bits(20);
      std::vector<uint8_t> rb(16, 0);
      // result_rec_t: status[3:0] tag[11:4] index[17:12] payload[28:18] crc[29] et[30]
      // comb[31] position[34:32] pm[46:35] offset[66:47]
      auto put = [&](unsigned lsb, unsigned width, u64 v) {
        for (unsigned i = 0; i < width; i++)
          if ((v >> i) & 1) rb[(lsb + i) / 8] |= 1u << ((lsb + i) % 8);
      };
      put(0, 4, status);
      put(4, 8, t.tag);
      put(12, 6, t.index);
      put(18, 11, pay_bits);
      put(29, 1, crc_pass);
      put(30, 1, early);
      put(31, 1, comb);
      put(32, 3, pos);
      put(35, 12, pm);
      put(47, 20, offs);
      res_beats.push_back({rb, true, pay_bits == 0});
      std::vector<uint8_t> payload;
      unsigned pbeats = (pay_bits + 127) / 128;
      for (unsigned b = 0; b < pbeats; b++) {
        std::vector<uint8_t> d(16);
        for (int i = 0; i < 16; i++) {
          unsigned bit0 = b * 128 + i * 8;
          uint8_t v = (uint8_t)r.bits(8);
          if (bit0 >= pay_bits) v = 0;
          else if (bit0 + 8 > pay_bits) v &= (1u << (pay_bits - bit0)) - 1;
          d[i] = v;
        }
        payload.insert(payload.end(), d.begin(), d.end());
        res_beats.push_back({d, false, b + 1 == pbeats});
      }
      // expected memory images of the record
      if (c.writes) {
        Rec rec;
        rec.job = t.job;
        rec.normal.assign(16, 0);
        rec.aborted.assign(16, 0);
        u32 w0 = status | crc_pass << 4 | early << 5 | comb << 6 | pos << 8 | pay_bits << 11 |
                 t.index << 24;
        u32 w1 = t.tag | pm << 16;
        for (int i = 0; i < 4; i++) {
          rec.normal[i] = (w0 >> (8 * i)) & 0xFF;
          rec.normal[4 + i] = (w1 >> (8 * i)) & 0xFF;
          rec.normal[8 + i] = (offs >> (8 * i)) & 0xFF;
        }
        u32 a0 = ABORTED | comb << 6 | t.index << 24;
        for (int i = 0; i < 4; i++) {
          rec.aborted[i] = (a0 >> (8 * i)) & 0xFF;
          rec.aborted[4 + i] = (t.tag >> (8 * i)) & 0xFF;
        }
        rec.payload = payload;
        recs[c.result_addr] = rec;
      }
      if (!c.list_error) {
        if (status == CRC_PASS) cand_pass++;
        else if (status == CRC_FAIL) cand_fail++;
        else if (status == EARLY_TERM) cand_et++;
        else if (status == ABORTED) cand_aborted_seen++;
        else cand_errors++;
      }
      // The token rate runs return results at once, so that the result
      // queue never holds tokens back.
      next_result_at = token_rate ? cycle : cycle + 5 + r.below(40);
    }
    top->res_valid_i = !res_beats.empty() && (top->res_valid_i || stall_ok());
    if (!res_beats.empty()) {
      set128(top->res_data_i, res_beats.front().data);
      top->res_record_i = res_beats.front().record;
      top->res_last_i = res_beats.front().last;
    }

    top->enc_job_ready_i = !enc_busy_model && stall_ok();
    top->enc_done_valid_i = enc_busy_model && cycle >= enc_done_at && !enc_pending.empty();
    if (!enc_pending.empty()) {
      top->enc_done_tag_i = enc_pending.front().second;
      top->enc_done_status_i = enc_jobs[enc_pending.front().first].done_status;
    }

    if (comb && !cw_req && !cw_done_wait && cw_data.empty() && !cr_req && !cr_active &&
        r.chance(2)) {
      cw_addr = comb_lo + 0x10 * r.below(0x400);
      cw_beats = 1 + r.below(128);
      cw_req = true;
      cw_expect_error = false;
      for (unsigned b = 0; b < cw_beats; b++) {
        std::vector<uint8_t> d(16);
        for (auto& v : d) v = (uint8_t)r.bits(8);
        u64 a = cw_addr + 16ULL * b;
        if (mem.wr_error.count(a)) cw_expect_error = true;
        else
          for (int i = 0; i < 16; i++) comb_shadow[a + i] = d[i];
        cw_data.push_back(d);
      }
    }
    if (split) {
      if (sp_phase == 0 && !cr_req && !cr_active && !cw_req && last_tok_tag >= 0 && finish_at == 0 &&
          r.chance(5)) {
        unsigned total = 1u << (2 + r.below(6));
        sp_body = total - 4;
        sp_addr = comb_lo + 0x10 * r.below(0x400);
        sp_tag = (unsigned)last_tok_tag;
        sp_bank_at = cycle + r.below(200);
        sp_aborted = sp_abort_sent = false;
        if (sp_body != 0) {
          cr_addr = sp_addr;
          cr_beats = sp_body;
          cr_req = true;
          sp_phase = 1;
        } else {
          sp_phase = 2;
        }
      }
      if (sp_phase == 2 && sp_aborted) {
        sp_phase = 0;
        if (sp_body != 0) {
          sp_dropped++;
          dropped_tail_lo = sp_addr + 16ULL * sp_body;
          dropped_tail_live = true;
        }
      } else if (sp_phase == 2 && cycle >= sp_bank_at && !cw_req) {
        cr_addr = sp_addr + 16ULL * sp_body;
        cr_beats = 4;
        cr_req = true;
        sp_phase = 3;
      }
    } else if (comb && !cr_req && !cr_active && !cw_req && finish_at == 0 &&
               r.chance(cw_done_wait ? 20 : 2)) {
      cr_addr = (cw_done_wait && r.chance(70)) ? cw_addr : comb_lo + 0x10 * r.below(0x400);
      cr_beats = 1 + r.below(128);
      cr_req = true;
    }
    top->comb_wr_req_valid_i = cw_req;
    top->comb_wr_req_addr_i = cw_addr;
    top->comb_wr_req_beats_i = cw_beats;
    top->comb_wr_valid_i = !cw_data.empty() && (top->comb_wr_valid_i || stall_ok());
    if (!cw_data.empty()) {
      set128(top->comb_wr_data_i, cw_data.front());
      top->comb_wr_last_i = cw_data.size() == 1;
    }
    top->comb_rd_req_valid_i = cr_req;
    top->comb_rd_req_addr_i = cr_addr;
    top->comb_rd_req_beats_i = cr_beats;
    top->comb_rd_ready_i = stall_ok();
    // Body beats wait in the read buffer until the bank or the abort.
    if (split && sp_phase == 1 && cycle < sp_bank_at && !sp_aborted) top->comb_rd_ready_i = 0;

    // ------------------------------------------------------------------------
    // Evaluate, then sample the transfers of this edge
    // ------------------------------------------------------------------------
    top->clk_i = 0;
    top->eval();

    // abort_missed (event bit 5) follows the request by one cycle
    if (pend_abort && cycle == pend_abort_cycle + 1) {
      bool missed = (top->events_o >> 5) & 1;
      if (pend_abort_job < 0)
        TB_CHECK(missed, "abort of an empty slot %u not reported", pend_abort_slot);
      if (!missed && pend_abort_job >= 0) {
        jobs[pend_abort_job].aborted = true;
        jobs[pend_abort_job].abort_cycle = pend_abort_cycle;
      }
      pend_abort = false;
    }

    bool ar_fire = top->m_axi_arvalid_o && top->m_axi_arready_i;
    bool r_fire = top->m_axi_rvalid_i && top->m_axi_rready_o;
    bool aw_fire = top->m_axi_awvalid_o && top->m_axi_awready_i;
    bool w_fire = top->m_axi_wvalid_o && top->m_axi_wready_i;
    bool b_fire = top->m_axi_bvalid_i && top->m_axi_bready_o;
    bool cand_fire = top->cand_valid_o && top->cand_ready_i;
    if (top->cand_valid_o) {
      for (unsigned n = expect_token_job; n < jobs.size(); n++) {
        if ((jobs[n].number & 0xFF) != top->cand_tag_o || !has_tokens(jobs[n])) continue;
        jobs[n].first_presented = std::min(jobs[n].first_presented, cycle);
        jobs[n].presented = std::max(jobs[n].presented, (unsigned)top->cand_index_o + 1);
        jobs[n].last_presented = cycle;
        break;
      }
    }
    bool table_fire = top->table_valid_o && top->table_ready_i;
    if (stream && top->cand_valid_o && sm_presented == NONE) sm_presented = cycle;
    if (last_taken && top->cand_valid_o && top->cand_first_o) tokens_across++;
    last_taken = cand_fire && top->cand_last_o;
    bool res_fire = top->res_valid_i && top->res_ready_o;
    bool ej_fire = top->enc_job_valid_o && top->enc_job_ready_i;
    bool ed_fire = top->enc_done_valid_i && top->enc_done_ready_o;

    if (ar_fire) {
      if (dbg) std::printf("%llu AR id %u addr %llx len %u\n", (unsigned long long)cycle, top->m_axi_arid_o, (unsigned long long)top->m_axi_araddr_o, top->m_axi_arlen_o);
      Burst b;
      b.id = top->m_axi_arid_o;
      b.addr = top->m_axi_araddr_o;
      b.len = top->m_axi_arlen_o;
      b.ready_at = token_rate ? cycle + rd_latency_min + r.below(rd_latency - rd_latency_min + 1)
                              : cycle + 4 + r.below(30);
      TB_CHECK(top->m_axi_arsize_o == 4 && top->m_axi_arburst_o == 1, "AR size or burst");
      TB_CHECK(b.len < 16, "AR len %u", b.len);
      TB_CHECK((b.addr & 0xFFF) + 16 * (b.len + 1) <= 0x1000, "AR crosses 4 KB at %llx",
               (unsigned long long)b.addr);
      TB_CHECK(b.id <= 3, "AR id %u", b.id);
      TB_CHECK(!(b.id == 2 && cr_held),
               "combining read issued before the response of an overlapping write-back");
      // Descriptor reads of both rings, each in its ring's fetch order
      auto check_descriptor = [&](const char* ring, u64 base, unsigned& next) {
        TB_CHECK(b.addr == base + 64ULL * next && b.len == 1,
                 "%s descriptor read at %llx of %u beats, expected slot %u of the ring at %llx",
                 ring, (unsigned long long)b.addr, b.len + 1, next, (unsigned long long)base);
        next = (next + 1) & (RING_SLOTS - 1);
      };
      if (b.id == 0 && b.addr >= DEC_BASE && b.addr < ENC_BASE)
        check_descriptor("decode", dec_base, desc_next);
      if (b.id == 3 && b.addr >= ENC_BASE && b.addr < LIST_BASE)
        check_descriptor("encode", enc_base, enc_desc_next);
      if (b.id == 0 && b.addr >= LIST_BASE && b.addr < TABLE_BASE)
        TB_CHECK((b.addr & 63) + 16 * (b.len + 1) <= 48, "list read of %u beats at %llx reaches "
                 "the reserved bytes of an entry", b.len + 1, (unsigned long long)b.addr);
      if (b.id == 2) {
        TB_CHECK(!comb_ar_expect.empty() && comb_ar_expect.front().addr == b.addr &&
                 b.len + 1 <= comb_ar_expect.front().beats,
                 "combining AR at %llx of %u beats matches no request", (unsigned long long)b.addr,
                 b.len + 1);
        TB_CHECK(!(dropped_tail_live && b.addr < dropped_tail_lo + 64 &&
                   dropped_tail_lo < b.addr + 16ULL * (b.len + 1)),
                 "tail AR at %llx after the abort of its candidate's job",
                 (unsigned long long)b.addr);
        if (!comb_ar_expect.empty()) {
          comb_ar_expect.front().addr += 16ULL * (b.len + 1);
          comb_ar_expect.front().beats -= std::min(comb_ar_expect.front().beats, b.len + 1);
          if (comb_ar_expect.front().beats == 0) comb_ar_expect.pop_front();
        }
      }
      rq[b.id].push_back(b);
    }
    if (r_fire) r_beat_cycles.push_back(cycle);
    if (r_fire) {
      if (r_cur.beat == r_cur.len && r_cur.id == 1 && r_cur.addr == REWRITE_FROZEN) frozen_reads++;
      if (r_cur.beat == r_cur.len && r_cur.id == 1 && r_cur.addr == REWRITE_MAP) map_reads++;
      if (r_cur.beat == r_cur.len) r_active = false;
      else r_cur.beat++;
    }
    if (aw_fire) {
      Burst b;
      b.id = top->m_axi_awid_o;
      b.addr = top->m_axi_awaddr_o;
      b.len = top->m_axi_awlen_o;
      TB_CHECK(top->m_axi_awsize_o == 4 && top->m_axi_awburst_o == 1, "AW size or burst");
      TB_CHECK(b.len < 16, "AW len %u", b.len);
      TB_CHECK((b.addr & 0xFFF) + 16 * (b.len + 1) <= 0x1000, "AW crosses 4 KB");
      TB_CHECK(b.id == 2 || b.id == 4 || b.id == 5, "AW id %u", b.id);
      if (b.id == 5 && b.addr >= DEC_BASE && b.addr < ENC_BASE) {
        TB_CHECK(b.addr == dec_base + 64ULL * status_next + 48,
                 "status word written at %llx, expected slot %u", (unsigned long long)b.addr,
                 status_next);
        status_next = (status_next + 1) & (RING_SLOTS - 1);
      }
      if (b.id == 5 && b.addr >= ENC_BASE && b.addr < LIST_BASE) {
        TB_CHECK(b.addr == enc_base + 64ULL * enc_status_next + 48,
                 "encode status word written at %llx, expected slot %u",
                 (unsigned long long)b.addr, enc_status_next);
        enc_status_next = (enc_status_next + 1) & (RING_SLOTS - 1);
      }
      awq.push_back(b);
    }
    if (w_fire) {
      TB_CHECK(!awq.empty(), "W without AW");
      Burst& b = awq.front();
      u64 a = b.addr + 16ULL * b.beat;
      TB_CHECK(top->m_axi_wstrb_o == 0xFFFF, "partial strobe");
      TB_CHECK(top->m_axi_wlast_o == (b.beat == b.len), "wlast at beat %u of %u", b.beat, b.len);
      if (mem.wr_error.count(a)) b.error = true;
      else b.data.emplace_back(a, get_bytes(top->m_axi_wdata_o, 16));
      if (b.beat == b.len) {
        b.ready_at = cycle + 3 + r.below(20);
        bq.push_back(b);
        awq.pop_front();
      } else {
        b.beat++;
      }
    }
    if (b_fire) {
      for (auto& w : bq.front().data)
        for (int i = 0; i < 16; i++) mem.wr8(w.first + i, w.second[i]);
      bq.pop_front();
    }

    if (cand_fire) last_tok_tag = top->cand_tag_o;
    // The abort of a split read's job, seen before its tail is requested,
    // drops the tail. A tail request not yet taken is withdrawn.
    if (split && top->abort_valid_o && top->abort_tag_o == sp_tag && !sp_aborted) {
      if (sp_phase == 1 || sp_phase == 2) sp_aborted = true;
      if (sp_phase == 3 && cr_req && !(top->comb_rd_req_valid_i && top->comb_rd_req_ready_o)) {
        cr_req = false;
        sp_aborted = true;
        sp_phase = 2;
        sp_withdrawn++;
      }
    }
    if (cand_fire) {
      token_cycles.push_back(cycle);
      if (stream) {
        StreamCand c;
        c.index = top->cand_index_o;
        c.beats = (top->cand_e_o + 15) / 16;
        c.pcms = (1u << top->cand_n_log2_o) / 32 + 8;
        c.presented = sm_presented;
        c.taken = cycle;
        sm.push_back(c);
        sm_presented = NONE;
      }
      if (dbg) std::printf("%llu TOKEN tag %u index %u\n", (unsigned long long)cycle, top->cand_tag_o, top->cand_index_o);
      Token t;
      t.tag = top->cand_tag_o;
      t.index = top->cand_index_o;
      t.status = top->cand_status_o;
      t.first = top->cand_first_o;
      t.last = top->cand_last_o;
      t.n_log2 = top->cand_n_log2_o;
      t.k = top->cand_k_o;
      t.e = top->cand_e_o;
      t.crc_len = top->cand_crc_len_o;
      // Skip jobs that carry no candidates, and jobs fetched ahead that were
      // aborted before their first token was offered, which issue none.
      while (expect_token_job < jobs.size()) {
        Job& x = jobs[expect_token_job];
        if (!has_tokens(x)) {
          expect_token_job++;
          continue;
        }
        if (expect_token_cand == 0 && x.aborted && t.tag != (x.number & 0xFF)) {
          TB_CHECK(x.first_presented > x.abort_cycle,
                   "job %u issued no token after a token was offered before its abort", x.number);
          x.dropped = true;
          expect_dropped(x);
          expect_token_job++;
          continue;
        }
        break;
      }
      TB_CHECK(expect_token_job < jobs.size(), "token with no job");
      Job& j = jobs[expect_token_job];
      Cand& c = j.cands[expect_token_cand];
      t.job = expect_token_job;
      if (stream) sm.back().job = t.job;
      TB_CHECK(t.tag == (j.number & 0xFF), "token tag %u job %u", t.tag, j.number);
      TB_CHECK(!(expect_token_cand == 0 && j.ahead && j.aborted &&
                 j.first_presented > j.abort_cycle),
               "job %u fetched ahead and aborted before its first token issued a token",
               j.number);
      j.tokens++;
      TB_CHECK(t.index == expect_token_cand, "token index %u expected %u", t.index,
               expect_token_cand);
      TB_CHECK(t.first == (expect_token_cand == 0), "token first");
      TB_CHECK(t.last == (expect_token_cand + 1 == j.cands.size()),
               "token last job %u cand %u of %zu status %u", j.number, t.index, j.cands.size(),
               t.status);
      if (dbg) std::printf("tok job %u cand %u: n %u/%u k %u/%u e %u/%u mode %u/%u crc %u/%u\n", j.number, t.index, t.n_log2, c.n_log2, t.k, c.k, t.e, c.e, (unsigned)top->cand_mode_o, c.mode, t.crc_len, j.eff_crc);
      bool ok_status = t.status == (unsigned)c.status ||
                       (j.aborted && t.status == ABORTED);
      TB_CHECK(ok_status, "job %u cand %u status %u expected %u", j.number, t.index, t.status,
               c.status);
      if (t.status == ABORTED) job_abort_token[t.job] = t.index;
      else TB_CHECK(job_abort_token[t.job] < 0, "token after an aborted one is live");
      if (!c.list_error && c.status != MALFORMED) {
        TB_CHECK(t.n_log2 == c.n_log2 && t.k == c.k && t.e == c.e,
                 "token fields job %u cand %u n %u/%u k %u/%u e %u/%u", j.number, t.index,
                 t.n_log2, c.n_log2, t.k, c.k, t.e, c.e);
        TB_CHECK(top->cand_id_o == c.id && top->cand_mode_o == c.mode &&
                 top->cand_shift_o == c.shift && top->cand_comb_read_o == c.comb_read &&
                 top->cand_comb_write_o == c.comb_write &&
                 top->cand_comb_addr_o == c.comb_addr, "token entry fields");
        TB_CHECK(top->cand_l_log2_o == j.eff_l && top->cand_m_log2_o == j.eff_m &&
                 top->cand_q_o == j.eff_q && t.crc_len == j.eff_crc &&
                 top->cand_crc_poly_o == j.eff_poly && top->cand_crc_init_o == j.eff_init &&
                 top->cand_et_o == j.eff_et, "token job fields job %u", j.number);
        TB_CHECK(top->cand_fast_o == j.eff_fast, "job %u fast-node kinds %x expected %x (word 0 "
                 "[30:27] %x, default flag %d)", j.number, top->cand_fast_o, j.eff_fast, j.fast,
                 j.fast_default);
        if (expect_token_cand == 0) {
          if (j.fast_default) fast_default_jobs++;
          for (int b = 0; b < 4; b++)
            if (!j.fast_default && ((j.fast >> b) & 1)) fast_flag_jobs[b]++;
        }
      }
      if (t.status == CRC_PASS) {
        auto mb = get_bytes(top->cand_map_o, 20);
        for (int s = 0; s < 32; s++) {
          unsigned v = 0;
          for (int b = 0; b < 5; b++) v |= ((mb[(5 * s + b) / 8] >> ((5 * s + b) % 8)) & 1) << b;
          TB_CHECK(v == c.map[s], "map entry %d", s);
        }
      }
      cand_q.push_back(t);
      tokens_seen++;
      expect_token_cand++;
      if (expect_token_cand == j.cands.size()) {
        expect_token_cand = 0;
        expect_token_job++;
      }
    }
    if (table_fire) {
      TableTok tt{top->table_half_o, top->table_loaded_o, top->table_status_o};
      if (tt.loaded) half_held[tt.half] = true;
      if (tt.loaded && token_rate && !stream) releases.emplace_back(cycle + 1, tt.half);
      table_q.push_back(tt);
    }
    if (top->ftab_wr_valid_o) {
      unsigned h = top->ftab_wr_half_o;
      TB_CHECK(!half_held[h], "table write into held half %u", h);
      half_rows[h][top->ftab_wr_addr_o] = get_bytes(top->ftab_wr_data_o, 16);
    }
    if (top->table_release_i) {
      half_held[top->table_release_half_i] = false;
      releases.pop_front();
    }
    if (res_fire) res_beats.pop_front();

    if (top->comb_wr_req_valid_i && top->comb_wr_req_ready_o) {
      cw_req = false;
      cw_done_wait = true;
    }
    if (top->comb_wr_valid_i && top->comb_wr_ready_o) cw_data.pop_front();
    if (top->comb_wr_done_valid_o) {
      TB_CHECK(cw_done_wait && cw_data.empty(), "write-back done without a write-back");
      cr_held = false;
      TB_CHECK(top->comb_wr_done_error_o == cw_expect_error, "write-back error %u expected %u",
               top->comb_wr_done_error_o, cw_expect_error);
      cw_done_wait = false;
      cw_ops++;
    }
    if (top->comb_rd_req_valid_i && top->comb_rd_req_ready_o) {
      comb_ar_expect.push_back({cr_addr, cr_beats});
      dropped_tail_live = false;
      // Only a write-back to an overlapping range holds the read, which is
      // taken and then waits in the job queue for the write response.
      bool overlap = cr_addr < cw_addr + 16ULL * cw_beats && cw_addr < cr_addr + 16ULL * cr_beats;
      cr_held = cw_done_wait && overlap;
      if (cr_held) cr_held_ops++;
      if (cw_done_wait) cr_beside_cw++;
      cr_req = false;
      cr_active = true;
      cr_beat = 0;
      cr_expect.assign(16 * cr_beats, 0);
      cr_expect_err.assign(cr_beats, false);
      for (unsigned b = 0; b < cr_beats; b++) {
        u64 a = cr_addr + 16ULL * b;
        cr_expect_err[b] = mem.rd_error.count(a) != 0;
        for (int i = 0; i < 16; i++) cr_expect[16 * b + i] = comb_byte(a + i);
      }
    }
    if (top->comb_rd_valid_o && top->comb_rd_ready_i) {
      TB_CHECK(cr_active, "combining data without a read");
      auto d = get_bytes(top->comb_rd_data_o, 16);
      TB_CHECK(top->comb_rd_error_o == cr_expect_err[cr_beat], "combining read error flag");
      if (!cr_expect_err[cr_beat])
        for (int i = 0; i < 16; i++)
          TB_CHECK(d[i] == cr_expect[16 * cr_beat + i], "combining read beat %u byte %d",
                   cr_beat, i);
      if (cr_expect_err[cr_beat]) cr_errors++;
      TB_CHECK(top->comb_rd_last_o == (cr_beat + 1 == cr_beats), "combining read last");
      if (++cr_beat == cr_beats) {
        cr_active = false;
        cr_ops++;
        if (split && sp_phase == 1) sp_phase = 2;
        if (split && sp_phase == 3) sp_phase = 0, sp_tails++;
      }
    }

    if (top->enc_ftab_wr_valid_o) {
      TB_CHECK(!enc_busy_model, "encoder table written while busy");
      enc_rows[top->enc_ftab_wr_addr_o] = get_bytes(top->enc_ftab_wr_data_o, 16);
    }
    if (ej_fire) {
      if (getenv("TBDBG")) std::printf("%llu enc job tag %u ok %u\n", (unsigned long long)cycle, top->enc_job_tag_o, top->enc_job_ok_o);
      unsigned idx = enc_done_jobs + enc_pending.size();
      TB_CHECK(idx < enc_jobs.size(), "extra encode job");
      EncJob& ej = enc_jobs[idx];
      bool ok = ej.status != J_DESC_FORMAT && ej.status != J_ENC_TABLE;
      TB_CHECK(top->enc_job_ok_o == ok, "encode job %u valid %u", idx, top->enc_job_ok_o);
      TB_CHECK(top->enc_job_tag_o == (idx & 0xFF), "encode tag");
      if (ok) {
        TB_CHECK(top->enc_job_n_log2_o == ej.n_log2 && top->enc_job_k_o == ej.k &&
                 top->enc_job_e_o == ej.e, "encode fields");
        const Table& tb = tables[ej.table];
        for (unsigned b = 0; b < tb.bytes.size() / 16; b++)
          for (int i = 0; i < 16; i++)
            TB_CHECK(enc_rows[b][i] == tb.bytes[16 * b + i], "encoder frozen set");
      }
      enc_pending.emplace_back(idx, idx & 0xFF);
      enc_busy_model = true;
      enc_done_at = cycle + 10 + r.below(100);
    }
    if (ed_fire) {
      if (getenv("TBDBG")) std::printf("%llu enc done tag %u\n", (unsigned long long)cycle, top->enc_done_tag_i);
      enc_pending.pop_front();
      enc_busy_model = false;
      enc_done_jobs++;
    }

    // events of the previous edge
    uint32_t ev = top->events_o;
    for (int b = 0; b < 18; b++)
      if ((ev >> b) & 1) events_count[b]++;
    if (top->abort_valid_o) {
      bool found = false;
      for (auto& j : jobs)
        if (j.aborted && !j.done && (j.number & 0xFF) == top->abort_tag_o) found = true;
      TB_CHECK(found, "abort broadcast for tag %u of no aborted job", top->abort_tag_o);
    }

    top->clk_i = 1;
    top->eval();

    // A job is fetched ahead for certain when the job ahead of it still has
    // two tokens to issue.
    while (fetch_seen != top->dec_fetch_o) {
      int jn = slot_job[fetch_seen];
      TB_CHECK(jn >= 0, "fetch passed an empty slot");
      // Only a descriptor read presented before the disable is issued after it.
      if (!dec_on) {
        dec_late++;
        TB_CHECK(++dec_off_fetches <= 1, "decode job %d fetched while the ring is disabled", jn);
      }
      Job& f = jobs[jn];
      f.fetched = true;
      f.fetch_cycle = cycle;
      // At most JOBS_IN_FLIGHT jobs fetched and not done with their tokens.
      // A job fetched with all the others taken was held for a place.
      unsigned busy = 0;
      for (int k = 0; k < jn; k++) {
        const Job& x = jobs[k];
        if (has_tokens(x) && !x.aborted && x.presented < x.cands.size()) busy++;
      }
      TB_CHECK(busy < JOBS_IN_FLIGHT, "job %u fetched while %u jobs ahead have tokens to offer",
               f.number, busy);
      f.held = busy == JOBS_IN_FLIGHT - 1 && f.fetch_cycle > f.queue_cycle;
      for (int k = jn - 1; k >= 0; k--) {
        if (!has_tokens(jobs[k])) continue;
        f.ahead = !jobs[k].aborted && jobs[k].tokens + 2 <= jobs[k].cands.size();
        break;
      }
      fetch_seen = (fetch_seen + 1) & (RING_SLOTS - 1);
    }

    while (enc_fetch_seen != top->enc_fetch_o) {
      if (!enc_on) {
        enc_late++;
        TB_CHECK(++enc_off_fetches <= 1, "encode slot %u fetched while the ring is disabled",
                 enc_fetch_seen);
      }
      enc_fetch_seen = (enc_fetch_seen + 1) & (RING_SLOTS - 1);
    }

    // head advance completes a job
    unsigned new_head = top->dec_head_o;
    while (head_seen != new_head) {
      int jn = slot_job[head_seen];
      TB_CHECK(jn >= 0, "head passed an empty slot");
      check_word(jobs[jn]);
      jobs[jn].done = true;
      jobs_done++;
      head_seen = (head_seen + 1) & (RING_SLOTS - 1);
    }
    // a few more cycles let the last events out
    if (jobs_done == njobs && enc_done_jobs == nenc && top->enc_head_o == enc_tail &&
        !top->dec_busy_o && !top->enc_busy_o && finish_at == 0 && !cw_req && !cw_done_wait &&
        cw_data.empty() && !cr_req && !cr_active && sp_phase == 0)
      finish_at = cycle + 4;
    if (finish_at != 0 && cycle == finish_at) break;
  }

  TB_CHECK(jobs_done == njobs, "only %u of %u decode jobs completed", jobs_done, njobs);
  TB_CHECK(resize_phase == 3, "rings not resized, phase %d", resize_phase);
  if (resize_jobs != 0)
    std::printf("resize: SIZE %u to %u at decode TAIL %u and encode TAIL %u\n", resize_from,
                resize_log2, resize_dec_at, resize_enc_at);
  if (toggle)
    std::printf("fetches after a disable: decode %u, encode %u\n", dec_late, enc_late);
  TB_CHECK(enc_done_jobs == nenc && top->enc_head_o == enc_tail, "encode jobs incomplete");

  // ==========================================================================
  // Final memory checks
  // ==========================================================================

  unsigned aborted_jobs = 0, status_fails = 0, result_fails = 0, error_jobs = 0;
  for (auto& e : enc_jobs) error_jobs += e.status != J_OK;
  for (auto& j : jobs) {
    status_fails += j.status_write_fails;
    error_jobs += j.aborted || j.status != J_OK;
    for (auto& c : j.cands) result_fails += c.writes && c.write_fails;
    if (j.aborted) aborted_jobs++;
    if (j.status == J_DESC_FORMAT || j.status == J_DESC_BUS || j.status == J_LIST_BUS)
      job_errors_expected++;
  }
  for (auto& j : jobs)
    if (j.aborted && has_tokens(j) && j.tokens == 0 && !j.dropped) expect_dropped(j);
  for (auto& kv : recs) {
    if (mem.wr_error.count(kv.first)) continue;
    std::vector<uint8_t> got(16);
    for (int i = 0; i < 16; i++) got[i] = mem.rd8(kv.first + i);
    bool normal = got == kv.second.normal;
    bool aborted = jobs[kv.second.job].aborted && got == kv.second.aborted;
    if (dbg && !(normal || aborted)) {
      for (int i = 0; i < 16; i++) std::printf("%02x/%02x ", got[i], kv.second.normal[i]);
      std::printf("\n");
    }
    TB_CHECK(normal || aborted, "record at %llx of job %u", (unsigned long long)kv.first,
             kv.second.job);
    if (normal)
      for (unsigned i = 0; i < kv.second.payload.size(); i++)
        TB_CHECK(mem.rd8(kv.first + 16 + i) == kv.second.payload[i], "payload byte %u at %llx",
                 i, (unsigned long long)kv.first);
  }
  // Directed scenarios
  if (rewrite) {
    // each job reads the rewritten table and map once, and only its own copy
    TB_CHECK(frozen_reads == njobs && map_reads == njobs,
             "rewritten table read %u times and map %u times for %u jobs", frozen_reads,
             map_reads, njobs);
  }
  if (ahead_abort) {
    TB_CHECK(ahead_aborts > 0 && late_aborts > 0, "aborts of fetched-ahead jobs: %u early, %u late",
             ahead_aborts, late_aborts);
    for (auto& j : jobs) {
      if (j.number % 2 == 0) {
        TB_CHECK(!j.aborted && j.tokens == j.cands.size(), "long job %u affected", j.number);
      } else if (j.aborted) {
        bool early = j.first_presented > j.abort_cycle;
        TB_CHECK(early ? j.tokens == 0 : j.tokens == j.cands.size(),
                 "aborted job %u issued %u of %zu tokens", j.number, j.tokens, j.cands.size());
      }
    }
  }
  if (ahead_error) {
    for (auto& j : jobs) {
      if (j.number % 2 == 0) TB_CHECK(j.status == J_OK, "long job %u status %d", j.number, j.status);
      else TB_CHECK(j.status != J_OK && j.ahead, "short job %u status %d, ahead %d", j.number,
                    j.status, j.ahead);
    }
  }

  for (unsigned i = 0; i < nenc; i++) {
    EncJob& ej = enc_jobs[i];
    bool overwritten = false;
    for (unsigned k = i + 1; k < nenc; k++)
      overwritten |= enc_jobs[k].base == ej.base && enc_jobs[k].slot == ej.slot;
    if (overwritten) continue;
    u64 sa = ej.base + 64ULL * ej.slot + 48;
    u32 e0 = ej.status | 1u << 4 | (i & 0xFF) << 16;
    TB_CHECK(mem.rd32(sa) == e0, "encode job %u status %08x expected %08x", i, mem.rd32(sa), e0);
  }

  // counters from events: dec done 17, enc done 16, pass 4, fail 3, et 2, aborted 1, error 0
  TB_CHECK(events_count[17] == njobs, "dec done events %u", events_count[17]);
  TB_CHECK(events_count[16] == nenc, "enc done events %u", events_count[16]);
  TB_CHECK(events_count[15] == error_jobs, "job error events %u expected %u", events_count[15],
           error_jobs);
  TB_CHECK(events_count[14] == result_fails, "result write error events %u expected %u",
           events_count[14], result_fails);
  TB_CHECK(events_count[13] == status_fails, "status write error events %u expected %u",
           events_count[13], status_fails);
  if (aborted_jobs == 0) {
    TB_CHECK(events_count[4] == cand_pass && events_count[3] == cand_fail &&
             events_count[2] == cand_et, "candidate events %u %u %u expected %u %u %u",
             events_count[4], events_count[3], events_count[2], cand_pass, cand_fail, cand_et);
    TB_CHECK(events_count[0] == cand_errors + job_errors_expected,
             "error events %u expected %u", events_count[0], cand_errors + job_errors_expected);
  }

  if (token_rate) {
    // Gap between consecutive tokens of one job, by whether the candidate
    // shares the previous candidate's frozen set
    u64 gap_sum[2] = {0, 0}, gap_max[2] = {0, 0}, gap_n[2] = {0, 0};
    size_t t = 0;
    for (auto& j : jobs) {
      if (j.status != J_OK) continue;
      for (size_t i = 0; i < j.cands.size() && t < token_cycles.size(); i++, t++) {
        if (i == 0) continue;
        int hit = j.cands[i].frozen_table == j.cands[i - 1].frozen_table;
        u64 gap = token_cycles[t] - token_cycles[t - 1];
        gap_sum[hit] += gap;
        gap_n[hit]++;
        gap_max[hit] = std::max(gap_max[hit], gap);
      }
    }
    for (int hit = 1; hit >= 0; hit--) {
      std::printf("token gap, frozen set %s: %llu tokens, mean %.1f cycles, max %llu (read latency %u to %u)\n",
                  hit ? "shared" : "fetched", (unsigned long long)gap_n[hit],
                  gap_n[hit] ? double(gap_sum[hit]) / double(gap_n[hit]) : 0.0,
                  (unsigned long long)gap_max[hit], rd_latency_min, rd_latency);
    }
    // A packet of N = E = 128 is 8 beats, so candidates that fetch their own
    // tables must come faster than one per 8 cycles to keep the stream going.
    double limit = tb::plusarg_u64(*ctx, "gap_limit", 0);
    if (limit > 0) {
      TB_CHECK(gap_n[0] > 0, "no token with a fetched frozen set");
      double mean = double(gap_sum[0]) / double(gap_n[0]);
      TB_CHECK(mean < limit, "mean token gap %.1f cycles, not below %.0f", mean, limit);
    }

    // Gaps across job boundaries, by the size of the job ahead
    std::map<size_t, std::vector<u64>> cross;
    t = 0;
    size_t ahead_size = 0;
    for (auto& j : jobs) {
      if (!has_tokens(j) || j.dropped) continue;
      if (t > 0 && ahead_size > 0 && t < token_cycles.size())
        cross[ahead_size].push_back(token_cycles[t] - token_cycles[t - 1]);
      t += j.cands.size();
      ahead_size = j.cands.size();
    }
    for (auto& kv : cross) {
      u64 sum = 0, max = 0;
      for (u64 g : kv.second) sum += g, max = std::max(max, g);
      std::printf("token gap across a job boundary, %zu candidates ahead: %zu boundaries, "
                  "mean %.1f cycles, max %llu\n", kv.first, kv.second.size(),
                  double(sum) / double(kv.second.size()), (unsigned long long)max);
    }
    // A job queued before the job ahead of it offered its first token is
    // fetched before that job's last token, and a boundary behind a long
    // job costs no more than a gap inside a list.
    if (tb::plusarg_u64(*ctx, "boundary", 0)) {
      const Job* prev = nullptr;
      for (auto& j : jobs) {
        if (!has_tokens(j)) continue;
        if (prev && j.queue_cycle < prev->first_presented)
          TB_CHECK(j.fetch_cycle < prev->last_presented,
                   "job %u fetched at %llu, after the last token of job %u at %llu", j.number,
                   (unsigned long long)j.fetch_cycle, prev->number,
                   (unsigned long long)prev->last_presented);
        prev = &j;
      }
      double within = gap_n[0] ? double(gap_sum[0]) / double(gap_n[0]) : 0.0;
      bool long_seen = false;
      for (auto& kv : cross) {
        if (kv.first < 8) continue;
        long_seen = true;
        u64 sum = 0, max = 0;
        for (u64 g : kv.second) sum += g, max = std::max(max, g);
        double mean = double(sum) / double(kv.second.size());
        TB_CHECK(mean <= within + 2.0 && max <= gap_max[0],
                 "gap across a boundary behind %zu candidates, mean %.1f max %llu, inside a "
                 "list mean %.1f max %llu", kv.first, mean, (unsigned long long)max, within,
                 (unsigned long long)gap_max[0]);
      }
      TB_CHECK(long_seen, "no boundary behind a job of 8 or more candidates");
    }
    // First packets of the stream runs. A job held for a place is fetched
    // when the job that many ahead has issued its last token, and its first
    // packet must still find its token ready. A job fetched at its TAIL
    // write may wait for its own reads, as the interface allows.
    if (stream) {
      TB_CHECK(sm_next_packet == sm.size(), "%zu of %zu packets started", sm_next_packet,
               sm.size());
      unsigned held_jobs = 0, held_waits = 0, free_jobs = 0, free_waits = 0;
      u64 held_wait_max = 0, free_wait_max = 0;
      long long held_slack_min = 1LL << 40;
      for (auto& c : sm) {
        if (c.index != 0 || c.job == 0) continue;
        const Job& j = jobs[c.job];
        u64 wait = c.start - c.other;
        long long slack = (long long)c.other - (long long)(c.presented + TAKE_TO_BEAT);
        if (j.held) {
          held_jobs++;
          held_waits += wait != 0;
          held_wait_max = std::max(held_wait_max, wait);
          held_slack_min = std::min(held_slack_min, slack);
          if (wait != 0 && held_waits <= 4)
            std::printf("job %u held for a place: queued %llu, fetched %llu, token offered %llu, "
                        "packet could start %llu, started %llu\n", j.number,
                        (unsigned long long)j.queue_cycle, (unsigned long long)j.fetch_cycle,
                        (unsigned long long)c.presented, (unsigned long long)c.other,
                        (unsigned long long)c.start);
        } else {
          free_jobs++;
          free_waits += wait != 0;
          free_wait_max = std::max(free_wait_max, wait);
        }
      }
      u64 first = sm.empty() ? 0 : sm.front().start, last = sm.empty() ? 0 : sm.back().start;
      std::printf("stream: %zu packets, %.1f cycles apart (decode %u cycles after "
                  "pre-computation, read latency %u to %u)\n", sm.size(),
                  sm.size() > 1 ? double(last - first) / double(sm.size() - 1) : 0.0,
                  decode_cycles, rd_latency_min, rd_latency);
      std::printf("stream: first packets of %u jobs held for a place: %u waited for the token, "
                  "longest %llu cycles, least slack %lld cycles\n", held_jobs, held_waits,
                  (unsigned long long)held_wait_max, held_slack_min);
      std::printf("stream: first packets of %u jobs fetched at their TAIL write: %u waited for "
                  "the token, longest %llu cycles\n", free_jobs, free_waits,
                  (unsigned long long)free_wait_max);
      TB_CHECK(held_jobs > 0, "no job was held for a place");
      TB_CHECK(held_waits == 0, "%u first packets of jobs held for a place waited for the token, "
               "up to %llu cycles", held_waits, (unsigned long long)held_wait_max);
    }
    // Read data beats between the first token and the last: the R channel
    // carries the list entry, map and frozen set of every candidate.
    if (!token_cycles.empty()) {
      size_t beats = 0;
      for (u64 c : r_beat_cycles) beats += c >= token_cycles.front() && c <= token_cycles.back();
      std::printf("read data: %zu beats in the %llu cycles of the tokens, %.2f per token\n", beats,
                  (unsigned long long)(token_cycles.back() - token_cycles.front() + 1),
                  double(beats) / double(token_cycles.size()));
    }
    std::printf("tokens: %zu in %llu cycles from the first to the last\n", token_cycles.size(),
                token_cycles.empty() ? 0ULL
                                     : (unsigned long long)(token_cycles.back() - token_cycles.front() + 1));
  }

  std::printf("first tokens offered right after the last token of the job ahead was taken: %u\n",
              tokens_across);
  if (tb::plusarg_u64(*ctx, "across_check", 0))
    TB_CHECK(tokens_across > 0, "no first token followed the job ahead without an idle cycle");
  // Fast-node kinds: each descriptor flag, and the default taken by word 0 [31]
  std::printf("fast-node kinds: jobs with rate-0 %u, rate-1 %u, REP %u, SPC %u from the "
              "descriptor, %u from the default %x\n", fast_flag_jobs[0], fast_flag_jobs[1],
              fast_flag_jobs[2], fast_flag_jobs[3], fast_default_jobs, defs.fast);
  if (tb::plusarg_u64(*ctx, "fast_check", 0)) {
    TB_CHECK(fast_flag_jobs[0] && fast_flag_jobs[1] && fast_flag_jobs[2] && fast_flag_jobs[3] &&
             fast_default_jobs, "a fast-node flag or the default was not exercised");
  }
  if (comb) std::printf("combining reads taken beside a write-back: %u, held for an overlapping "
                        "one: %u\n", cr_beside_cw, cr_held_ops);
  TB_CHECK(comb_ar_expect.empty(), "combining request of %u beats at %llx not read",
           comb_ar_expect.empty() ? 0 : comb_ar_expect.front().beats,
           (unsigned long long)(comb_ar_expect.empty() ? 0 : comb_ar_expect.front().addr));
  if (split) {
    std::printf("split combining reads: %u tails read, %u aborts sent, %u bodies dropped after "
                "an abort, %u tail requests withdrawn\n", sp_tails, sp_aborts, sp_dropped,
                sp_withdrawn);
    TB_CHECK(sp_tails > 0 && sp_dropped > 0, "no split read was both completed and dropped");
  }
  unsigned silent_jobs = 0;
  for (auto& j : jobs) silent_jobs += j.aborted && j.tokens == 0 && has_tokens(j);
  std::printf("jobs fetched ahead and aborted before their first token: %u\n", silent_jobs);
  std::printf("PASS tb_jobq: %u decode jobs, %u tokens, %u records, %u encode jobs, %u aborted, "
              "%u write-backs, %u combining reads, %llu cycles (SEED=%llu)\n",
              njobs, tokens_seen, (unsigned)recs.size(), nenc, aborted_jobs, cw_ops, cr_ops,
              (unsigned long long)cycle, (unsigned long long)seed);
  top->final();
  return 0;
}
