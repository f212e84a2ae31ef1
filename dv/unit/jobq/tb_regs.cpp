// ============================================================================
// tb_regs.cpp : cfy_regs unit testbench
// ============================================================================

#include <map>
#include <vector>

#include "Vdut.h"
#include "../common/tb_common.h"

namespace {

uint64_t seed = 1;
uint64_t cycle = 0;
Vdut* top;

// event_t bit positions, LSB first
enum {
  EV_CAND_ERROR = 0,
  EV_CAND_ABORTED = 1,
  EV_CAND_ET = 2,
  EV_CAND_FAIL = 3,
  EV_CAND_PASS = 4,
  EV_ABORT_MISSED = 5,
  EV_STATUS_INDEX = 6,
  EV_STATUS_RING = 12,
  EV_STATUS_ERROR = 13,
  EV_RESULT_ERROR = 14,
  EV_JOB_ERROR = 15,
  EV_ENC_DONE = 16,
  EV_DEC_DONE = 17
};

uint32_t events = 0;
unsigned abort_pulses = 0;
unsigned abort_index = 0;

void tick() {
  top->events_i = events;
  top->clk_i = 0;
  top->eval();
  if (top->abort_valid_o) {
    abort_pulses++;
    abort_index = top->abort_index_o;
  }
  top->clk_i = 1;
  top->eval();
  events = 0;
  cycle++;
}

struct Resp {
  uint32_t data;
  bool err;
};

// Two-cycle APB transfer; events set before the call land on the access edge
Resp apb(bool write, uint32_t addr, uint32_t wdata = 0, unsigned strb = 0xF,
         uint32_t access_events = 0) {
  top->psel_i = 1;
  top->penable_i = 0;
  top->pwrite_i = write;
  top->paddr_i = addr;
  top->pwdata_i = wdata;
  top->pstrb_i = strb;
  top->clk_i = 0;
  top->eval();
  TB_CHECK(top->prdata_o == 0, "prdata %08x in the setup phase of %03x", top->prdata_o, addr);
  tick();
  top->penable_i = 1;
  events = access_events;
  top->events_i = events;
  top->clk_i = 0;
  top->eval();
  Resp r{top->prdata_o, top->pslverr_o != 0};
  TB_CHECK(top->pready_o, "pready low in the access phase of %03x", addr);
  tick();
  top->psel_i = 0;
  top->penable_i = 0;
  return r;
}

uint32_t rd(uint32_t addr) {
  Resp r = apb(false, addr);
  TB_CHECK(!r.err, "slave error on read of %03x", addr);
  return r.data;
}

void wr(uint32_t addr, uint32_t v, unsigned strb = 0xF, uint32_t ev = 0) {
  Resp r = apb(true, addr, v, strb, ev);
  TB_CHECK(!r.err, "slave error on write of %03x", addr);
}

uint32_t strb_mask(unsigned strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) m |= 0xFFu << (8 * b);
  return m;
}

struct Reg {
  uint32_t addr;
  uint32_t reset;
  uint32_t rw_mask;  // bits that read back what was written (RW)
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  seed = tb::plusarg_u64(*ctx, "seed", 1);
  tb::Rng r(seed);
  auto dut = std::make_unique<Vdut>(ctx.get());
  top = dut.get();

  // ==========================================================================
  // Reset, and an access held during reset
  // ==========================================================================

  top->dec_state_i = 0;
  top->enc_state_i = 0;
  top->dec_busy_i = 0;
  top->enc_busy_i = 0;
  top->pprot_i = 0;
  top->pstrb_i = 0xF;

  // the falling edge applies the asynchronous reset
  top->rst_ni = 1;
  top->clk_i = 0;
  top->eval();
  top->rst_ni = 0;
  top->psel_i = 1;
  top->penable_i = 1;
  top->paddr_i = 0;
  top->pwrite_i = 0;
  top->eval();
  TB_CHECK(!top->pready_o, "pready high for an access during reset");
  TB_CHECK(!top->irq_o && !top->abort_valid_o, "outputs active in reset");
  top->psel_i = 0;
  top->penable_i = 0;
  top->eval();
  TB_CHECK(top->pready_o, "pready low in reset without an access");
  for (int i = 0; i < 3; i++) tick();
  top->rst_ni = 1;

  // ==========================================================================
  // Reset values and the map
  // ==========================================================================

  const std::vector<Reg> regs = {
      {0x000, 0x43465912, 0},          {0x004, 0, 0x3},
      {0x008, 0, 0},                   {0x00C, 0, 0},
      {0x010, 0, 0x3F},                {0x014, 0, 0},
      {0x018, 0, 0},                   {0x020, 0, 0xFFFFFFC0},
      {0x024, 0, 0xFF},                {0x028, 1, 0},
      {0x02C, 0, 0},                   {0x030, 0, 0x3F},
      {0x034, 0, 0},                   {0x038, 0, 0},
      {0x040, 0, 0xFFFFFFC0},          {0x044, 0, 0xFF},
      {0x048, 1, 0},                   {0x04C, 0, 0},
      {0x050, 0, 0x3F},                {0x054, 0, 0},
      {0x058, 0, 0},                   {0x060, 0x10, 0x1FF},
      {0x064, 0, 0xFFFFFFFF},          {0x068, 0, 0xFFFFFFFF},
      {0x06C, 0, 0x3F},                {0x070, 0, 0xFFFFF},
      {0x074, 0, 0xF},
      {0x080, 0, 0},                   {0x084, 0, 0},
      {0x088, 0, 0},                   {0x08C, 0, 0},
      {0x090, 0, 0},                   {0x094, 0, 0},
  };
  std::map<uint32_t, const Reg*> by_addr;
  for (auto& g : regs) by_addr[g.addr] = &g;

  for (auto& g : regs) TB_CHECK(rd(g.addr) == g.reset, "reset value of %03x", g.addr);

  for (uint32_t a = 0; a < 0x1000; a += (a < 0x100 ? 1 : 0x3C)) {
    if (by_addr.count(a)) continue;
    Resp rr = apb(false, a);
    TB_CHECK(rr.err && rr.data == 0, "unmapped read at %03x", a);
    Resp rw = apb(true, a, 0xFFFFFFFF);
    TB_CHECK(rw.err, "unmapped write at %03x", a);
  }
  for (auto& g : regs) TB_CHECK(rd(g.addr) == g.reset, "%03x changed by unmapped writes", g.addr);

  // ==========================================================================
  // RW fields with byte strobes
  // ==========================================================================

  // TAIL keeps its value modulo the slot count, so both rings are set to 64
  // slots for the full six bits.
  wr(0x028, 6);
  wr(0x048, 6);

  std::map<uint32_t, uint32_t> shadow;
  for (auto& g : regs)
    if (g.rw_mask) shadow[g.addr] = g.reset;
  for (int n = 0; n < 400; n++) {
    auto it = shadow.begin();
    std::advance(it, r.below(shadow.size()));
    uint32_t a = it->first;
    uint32_t v = (uint32_t)r.bits(32);
    unsigned strb = (unsigned)r.bits(4);
    wr(a, v, strb);
    uint32_t m = strb_mask(strb) & by_addr[a]->rw_mask;
    it->second = (it->second & ~m) | (v & m);
    uint32_t check = (uint32_t)r.below(shadow.size());
    auto jt = shadow.begin();
    std::advance(jt, check);
    TB_CHECK(rd(jt->first) == jt->second, "read back of %03x", jt->first);
  }
  for (auto& kv : shadow) TB_CHECK(rd(kv.first) == kv.second, "final read of %03x", kv.first);

  // ring and default outputs follow the registers
  {
    uint64_t dec = top->dec_ring_o;
    uint64_t base = ((uint64_t)shadow[0x024] << 32) | shadow[0x020];
    TB_CHECK((dec & 0x3F) == shadow[0x030], "dec tail output");
    TB_CHECK(((dec >> 9) & ((1ULL << 40) - 1)) == base, "dec base output");
    TB_CHECK(((dec >> 49) & 1) == (shadow[0x004] & 1), "dec enable output");
    uint64_t enc = top->enc_ring_o;
    TB_CHECK(((enc >> 49) & 1) == ((shadow[0x004] >> 1) & 1), "enc enable output");
    TB_CHECK((enc & 0x3F) == shadow[0x050], "enc tail output");
    // job_defaults_t, LSB first: et[19:0] init[51:20] poly[83:52] crc_len[89:84] q[94:90]
    // m[96:95] l[98:97] fast[102:99]
    auto bits = [&](unsigned lsb, unsigned width) {
      uint64_t v = 0;
      for (unsigned i = 0; i < width; i++)
        v |= (uint64_t)((top->defaults_o[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1) << i;
      return v;
    };
    TB_CHECK(bits(0, 20) == shadow[0x070], "default ET");
    TB_CHECK(bits(20, 32) == shadow[0x068], "default CRC init");
    TB_CHECK(bits(52, 32) == shadow[0x064], "default CRC poly");
    TB_CHECK(bits(84, 6) == shadow[0x06C], "default CRC length");
    TB_CHECK(bits(90, 5) == ((shadow[0x060] >> 4) & 31), "default q");
    TB_CHECK(bits(95, 2) == ((shadow[0x060] >> 2) & 3), "default M");
    TB_CHECK(bits(97, 2) == (shadow[0x060] & 3), "default L");
    TB_CHECK(bits(99, 4) == shadow[0x074], "default fast-node kinds");

    // DEF_FAST one kind at a time, with the bits above [3:0] written as ones
    for (unsigned b = 0; b < 4; b++) {
      Resp w = apb(true, 0x074, 0xFFFFFFF0u | 1u << b);
      TB_CHECK(!w.err && rd(0x074) == 1u << b, "DEF_FAST reads %x after kind %u", rd(0x074), b);
      TB_CHECK(bits(99, 4) == 1u << b, "default fast-node kinds output after kind %u", b);
    }
    wr(0x074, 0);
    TB_CHECK(rd(0x074) == 0 && bits(99, 4) == 0, "DEF_FAST cleared");
  }

  // ==========================================================================
  // Ring SIZE range
  // ==========================================================================

  wr(0x028, 1);
  wr(0x048, 1);
  // ring_cfg_t, LSB first: tail[5:0] size[8:6] base[48:9] enable[49]
  auto size_out = [&](uint32_t a) {
    return (unsigned)(((a == 0x028 ? top->dec_ring_o : top->enc_ring_o) >> 6) & 7);
  };
  for (uint32_t a : {0x028u, 0x048u}) {
    // out-of-range values over the reset value, then over every legal value
    for (unsigned v : {0u, 7u}) {
      Resp w = apb(true, a, v);
      TB_CHECK(w.err, "no PSLVERR for SIZE %u at %03x over its reset value", v, a);
      TB_CHECK(rd(a) == 1 && size_out(a) == 1, "%03x changed from its reset value by %u", a, v);
    }
    for (unsigned from = 1; from <= 6; from++) {
      for (unsigned v = 0; v < 8; v++) {
        wr(a, from);
        TB_CHECK(rd(a) == from && size_out(a) == from, "%03x after writing %u", a, from);
        bool bad = v == 0 || v == 7;
        uint32_t upper = (uint32_t)r.bits(29) << 3;
        Resp w = apb(true, a, upper | v);
        TB_CHECK(w.err == bad, "%03x write of %u: PSLVERR %d", a, v, w.err);
        uint32_t expect = bad ? from : v;
        TB_CHECK(rd(a) == expect, "%03x reads %u after a write of %u, expected %u", a, rd(a), v,
                 expect);
        TB_CHECK(size_out(a) == expect, "%03x size output after a write of %u", a, v);
      }
    }
    // the field is checked after byte merging
    wr(a, 4);
    Resp keep = apb(true, a, 7, 0xE);
    TB_CHECK(!keep.err && rd(a) == 4, "%03x write of 7 without byte 0", a);
    Resp lone = apb(true, a, 0xFFFFFF00, 0x1);
    TB_CHECK(lone.err && rd(a) == 4, "%03x write of 0 in byte 0 alone", a);
    Resp err_read = apb(false, a);
    TB_CHECK(!err_read.err && err_read.data == 4, "%03x read after a refused write", a);
  }
  TB_CHECK(rd(0x028) == 4 && rd(0x048) == 4, "one SIZE write changed the other ring");

  // ==========================================================================
  // TAIL after SIZE and TAIL writes
  // ==========================================================================

  // A SIZE write leaves TAIL at its value modulo the new slot count, and a
  // TAIL write keeps the written field modulo the slot count.
  auto tail_out = [&](uint32_t a) {
    return (unsigned)((a == 0x030 ? top->dec_ring_o : top->enc_ring_o) & 0x3F);
  };
  for (uint32_t a : {0x028u, 0x048u}) {
    const uint32_t tail_addr = a + 8;
    const uint32_t other_tail = a == 0x028 ? 0x050 : 0x030;
    const unsigned other = rd(other_tail);
    wr(a, 6);
    wr(tail_addr, 41);
    TB_CHECK(rd(tail_addr) == 41, "%03x reads %u after a write of 41", tail_addr, rd(tail_addr));
    wr(a, 3);
    TB_CHECK(rd(tail_addr) == 1 && tail_out(tail_addr) == 1,
             "%03x reads %u, output %u, after SIZE 6 to 3 at 41", tail_addr, rd(tail_addr),
             tail_out(tail_addr));
    wr(tail_addr, 2);
    TB_CHECK(rd(tail_addr) == 2, "%03x after a write of 2 at SIZE 3", tail_addr);
    wr(tail_addr, 0xFFFFFFFF);
    TB_CHECK(rd(tail_addr) == 7, "%03x reads %u after a write of ones at SIZE 3", tail_addr,
             rd(tail_addr));
    wr(a, 6);
    TB_CHECK(rd(tail_addr) == 7, "%03x changed by SIZE 3 to 6", tail_addr);

    unsigned size = 6, tail = 7;
    for (int n = 0; n < 400; n++) {
      uint32_t v = (uint32_t)r.bits(32);
      unsigned strb = (unsigned)r.bits(4);
      if (r.chance(50)) {
        if (r.chance(70)) v = (v & ~7u) | (1 + (unsigned)r.below(6));
        Resp w = apb(true, a, v, strb);
        unsigned field = v & 7;
        bool bad = (strb & 1) && (field == 0 || field == 7);
        TB_CHECK(w.err == bad, "%03x write of %u with strobes %x: PSLVERR %d", a, field, strb,
                 w.err);
        if ((strb & 1) && !bad) size = field;
        tail &= (1u << size) - 1;
      } else {
        Resp w = apb(true, tail_addr, v, strb);
        TB_CHECK(!w.err, "slave error on a TAIL write");
        if (strb & 1) tail = v & 0x3F & ((1u << size) - 1);
      }
      TB_CHECK(rd(a) == size, "%03x reads %u, expected %u", a, rd(a), size);
      TB_CHECK(rd(tail_addr) == tail, "%03x reads %u, expected %u at SIZE %u", tail_addr,
               rd(tail_addr), tail, size);
      TB_CHECK(tail_out(tail_addr) == tail, "%03x output %u, expected %u", tail_addr,
               tail_out(tail_addr), tail);
    }
    TB_CHECK(rd(other_tail) == other, "%03x changed by the other ring", other_tail);
  }
  wr(0x028, 4);
  wr(0x048, 4);

  // read-only registers ignore writes and follow their inputs
  top->dec_state_i = (5u << 14) | (9u << 8) | 0xA7;
  top->enc_state_i = (2u << 14) | (3u << 8) | 0x11;
  top->dec_busy_i = 1;
  wr(0x02C, 0xFFFFFFFF);
  wr(0x000, 0);
  TB_CHECK(rd(0x02C) == 5 && rd(0x034) == 9 && rd(0x038) == 0xA7, "dec state registers");
  TB_CHECK(rd(0x04C) == 2 && rd(0x054) == 3 && rd(0x058) == 0x11, "enc state registers");
  TB_CHECK(rd(0x008) == 1 && rd(0x000) == 0x43465912, "STATUS or ID");
  top->enc_busy_i = 1;
  top->dec_busy_i = 0;
  TB_CHECK(rd(0x008) == 2, "STATUS encode busy");

  // ==========================================================================
  // Abort
  // ==========================================================================

  for (int n = 0; n < 20; n++) {
    unsigned idx = (unsigned)r.bits(6);
    abort_pulses = 0;
    wr(0x00C, idx | (uint32_t)r.bits(26) << 6);
    tick();
    TB_CHECK(abort_pulses == 1 && abort_index == idx, "abort pulse %u index %u", abort_pulses,
             abort_index);
    TB_CHECK(rd(0x00C) == 0, "ABORT reads zero");
  }
  abort_pulses = 0;
  wr(0x00C, 3, 0xE);
  tick();
  TB_CHECK(abort_pulses == 0, "abort without the index byte");

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  // A job error event always comes with the done event of its job, so the
  // job error cause is set together with a done cause.
  const uint32_t cause_event[6] = {1u << EV_DEC_DONE,
                                   1u << EV_ENC_DONE,
                                   1u << EV_JOB_ERROR | 1u << EV_DEC_DONE,
                                   1u << EV_RESULT_ERROR,
                                   1u << EV_STATUS_ERROR,
                                   1u << EV_ABORT_MISSED};
  const uint32_t cause_set[6] = {1u << 0, 1u << 1, 1u << 2 | 1u << 0, 1u << 3, 1u << 4, 1u << 5};
  wr(0x010, 0);
  wr(0x014, 0x3F);
  for (int c = 0; c < 6; c++) {
    uint32_t others = cause_set[c] & ~(1u << c);
    events = cause_event[c];
    tick();
    TB_CHECK(rd(0x014) == cause_set[c], "cause %d", c);
    TB_CHECK(!top->irq_o, "irq without enable");
    wr(0x010, 1u << c);
    top->eval();
    TB_CHECK(top->irq_o, "irq with cause %d enabled", c);
    wr(0x014, ~(1u << c));
    TB_CHECK(top->irq_o, "W1C of other bits cleared cause %d", c);
    wr(0x014, 1u << c);
    top->eval();
    TB_CHECK(!top->irq_o && rd(0x014) == 0, "W1C of cause %d", c);
    // set and clear in one cycle: the cause stays
    wr(0x014, 1u << c, 0xF, cause_event[c]);
    TB_CHECK(rd(0x014) == cause_set[c], "cause %d set with its clear", c);
    wr(0x014, 1u << c | others);
    wr(0x010, 0);
  }

  // an encode job error raises the job error cause as a decode one does
  events = 1u << EV_JOB_ERROR | 1u << EV_ENC_DONE;
  tick();
  TB_CHECK(rd(0x014) == (1u << 2 | 1u << 1), "causes of an encode job error: %02x", rd(0x014));
  wr(0x014, 0x3F);

  // ==========================================================================
  // Error capture
  // ==========================================================================

  wr(0x018, 1);
  TB_CHECK(rd(0x018) == 0, "ERR_CAPTURE after clear");
  events = 1u << EV_STATUS_ERROR | 1u << EV_STATUS_RING | 17u << EV_STATUS_INDEX;
  tick();
  TB_CHECK(rd(0x018) == (1u | 2u | 17u << 8), "ERR_CAPTURE %08x", rd(0x018));
  events = 1u << EV_STATUS_ERROR | 33u << EV_STATUS_INDEX;
  tick();
  TB_CHECK(rd(0x018) == (1u | 2u | 17u << 8), "ERR_CAPTURE keeps the first");
  wr(0x018, 0xFFFFFFFE);
  TB_CHECK(rd(0x018) & 1, "ERR_CAPTURE cleared by a zero bit");
  wr(0x018, 1);
  TB_CHECK((rd(0x018) & 1) == 0, "ERR_CAPTURE W1C");
  wr(0x018, 1, 0xF, 1u << EV_STATUS_ERROR | 40u << EV_STATUS_INDEX);
  TB_CHECK(rd(0x018) == (1u | 40u << 8), "capture with the clear");
  wr(0x018, 1);
  wr(0x014, 0x3F);

  // ==========================================================================
  // Counters
  // ==========================================================================

  const uint32_t cnt_addr[6] = {0x080, 0x084, 0x088, 0x08C, 0x090, 0x094};
  const uint32_t enc_error = 1u << EV_ENC_DONE | 1u << EV_JOB_ERROR;
  const uint32_t dec_error = 1u << EV_DEC_DONE | 1u << EV_JOB_ERROR;
  for (auto a : cnt_addr) wr(a, 0);
  uint32_t expect[6] = {0};
  for (int n = 0; n < 800; n++) {
    unsigned kind = (unsigned)r.below(10);
    uint32_t ev = 0;
    if (kind == 0) ev = 1u << EV_CAND_PASS, expect[0]++, expect[1]++;
    if (kind == 1) ev = 1u << EV_CAND_FAIL, expect[0]++, expect[2]++;
    if (kind == 2) ev = 1u << EV_CAND_ET, expect[0]++, expect[3]++;
    if (kind == 3) ev = 1u << EV_CAND_ABORTED, expect[4]++;
    if (kind == 4) ev = 1u << EV_CAND_ERROR, expect[5]++;
    if (kind == 5) ev = enc_error, expect[5]++;
    if (kind == 6) ev = enc_error | 1u << EV_CAND_ERROR, expect[5] += 2;
    // done events without an error, and a decode job error, which counts
    // through the candidate error event only
    if (kind == 7) ev = 1u << EV_ENC_DONE;
    if (kind == 8) ev = dec_error;
    if (kind == 9) ev = 1u << EV_DEC_DONE | 1u << EV_CAND_ERROR, expect[5]++;
    events = ev;
    tick();
  }
  for (int c = 0; c < 6; c++)
    TB_CHECK(rd(cnt_addr[c]) == expect[c], "counter %03x %u expected %u", cnt_addr[c],
             rd(cnt_addr[c]), expect[c]);

  // encode job errors alone, one per event
  wr(0x094, 0);
  for (int n = 0; n < 5; n++) {
    events = enc_error;
    tick();
    tick();
  }
  TB_CHECK(rd(0x094) == 5, "CNT_ERRORS %u after five encode job errors", rd(0x094));
  wr(0x094, 0, 0xF, enc_error);
  TB_CHECK(rd(0x094) == 0, "CNT_ERRORS write with an encode job error");
  wr(0x014, 0x3F);
  // any write clears, and wins over an increment in the same cycle
  wr(0x084, 0x12345678, 0x1, 1u << EV_CAND_PASS);
  TB_CHECK(rd(0x084) == 0, "counter write with an increment");
  TB_CHECK(rd(0x080) == expect[0] + 1, "CNT_DECODED counts the same pass");
  wr(0x080, 0, 0);
  TB_CHECK(rd(0x080) == 0, "counter write without strobes");

  std::printf("PASS tb_regs (SEED=%llu)\n", (unsigned long long)seed);
  top->final();
  return 0;
}
