// ============================================================================
// tb_ram.cpp : RAM wrapper and lane RAM testbench
// ============================================================================

#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

#ifndef P_WIDTH
#define P_WIDTH 32
#endif
#ifndef P_DEPTH
#define P_DEPTH 64
#endif
#ifndef P_NREAD
#define P_NREAD 1
#endif
#ifndef P_REG_READ
#define P_REG_READ 0
#endif
static_assert(P_WIDTH >= 1 && P_WIDTH <= 64, "bench handles WIDTH 1..64");
#ifdef TB_LANE_RAM
static_assert(P_WIDTH * P_NREAD <= 64, "bench packs all read ports in 64 bits");
#endif

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const uint64_t ncycles = tb::plusarg_u64(*ctx, "cycles", 20000);
  std::printf("tb_ram: WIDTH=%d DEPTH=%d NREAD=%d REG_READ=%d cycles=%llu SEED=%llu\n", P_WIDTH, P_DEPTH, P_NREAD,
              P_REG_READ, (unsigned long long)ncycles, (unsigned long long)seed);

  tb::Rng rng(seed);
  auto dut = std::make_unique<Vdut>(ctx.get());
  std::vector<uint64_t> mem(P_DEPTH, 0);
  std::vector<bool> valid(P_DEPTH, false);
  uint64_t cycle = 0, n_checked = 0, n_rdw = 0;

  auto half = [&](int clk) {
    dut->clk_i = clk;
    dut->eval();
    ctx->timeInc(1);
  };
  dut->rst_ni = 0;
  half(0);
  half(1);
  half(0);
  dut->rst_ni = 1;
  half(0);

  // Expected read data per port
  std::vector<bool> exp_ok(P_NREAD, false);
  std::vector<uint64_t> exp(P_NREAD, 0);
  unsigned p_we = 50, p_re = 50;

  for (cycle = 0; cycle < ncycles; cycle++) {
    if (cycle % 500 == 0) {
      static const unsigned pct[] = {10, 50, 90};
      p_we = pct[rng.below(3)];
      p_re = pct[rng.below(3)];
    }
    // Half from a hot set, to hit read-during-write
    auto addr = [&]() { return rng.chance(50) ? rng.below(P_DEPTH < 4 ? P_DEPTH : 4) : rng.below(P_DEPTH); };
    const bool we = rng.chance(p_we);
    const uint64_t wa = addr(), wd = rng.bits(P_WIDTH);

#if defined(TB_RAM_1P)
    const bool req = we || rng.chance(p_re);
    const uint64_t a = we ? wa : addr();
    dut->req_i = req;
    dut->we_i = we;
    dut->addr_i = a;
    dut->wdata_i = wd;
    dut->eval();
    if (exp_ok[0]) {
      TB_CHECK((uint64_t)dut->rdata_o == exp[0], "rdata=0x%llx, expected 0x%llx", (unsigned long long)dut->rdata_o,
               (unsigned long long)exp[0]);
      n_checked++;
    }
    exp_ok[0] = req && !we && valid[a];
    exp[0] = mem[a];
#elif defined(TB_RAM_1R1W)
    const bool re = rng.chance(p_re);
    const uint64_t ra = addr();
    dut->we_i = we;
    dut->waddr_i = wa;
    dut->wdata_i = wd;
    dut->re_i = re;
    dut->raddr_i = ra;
    dut->eval();
    if (exp_ok[0]) {
      TB_CHECK((uint64_t)dut->rdata_o == exp[0], "rdata=0x%llx, expected 0x%llx", (unsigned long long)dut->rdata_o,
               (unsigned long long)exp[0]);
      n_checked++;
    }
    exp_ok[0] = re && valid[ra];  // old data on read-during-write
    exp[0] = mem[ra];
    n_rdw += re && we && ra == wa && valid[ra];
#elif defined(TB_LANE_RAM)
    constexpr unsigned AW = P_DEPTH > 1 ? 64 - __builtin_clzll((uint64_t)P_DEPTH - 1) : 1;
    uint64_t re = 0, raddr = 0;
    std::vector<uint64_t> ra(P_NREAD);
    for (unsigned i = 0; i < P_NREAD; i++) {
      ra[i] = addr();
      re |= uint64_t(rng.chance(p_re)) << i;
      raddr |= ra[i] << (i * AW);
    }
    dut->we_i = we;
    dut->waddr_i = wa;
    dut->wdata_i = wd;
    dut->re_i = re;
    dut->raddr_i = raddr;
    dut->eval();
    for (unsigned i = 0; i < P_NREAD; i++) {
      const uint64_t got = ((uint64_t)dut->rdata_o >> (i * P_WIDTH)) & tb::mask(P_WIDTH);
      if (!P_REG_READ) {
        exp_ok[i] = valid[ra[i]];
        exp[i] = mem[ra[i]];
      }
      if (exp_ok[i]) {
        TB_CHECK(got == exp[i], "port %u rdata=0x%llx, expected 0x%llx", i, (unsigned long long)got,
                 (unsigned long long)exp[i]);
        n_checked++;
      }
      if (P_REG_READ && ((re >> i) & 1)) {
        exp_ok[i] = valid[ra[i]];
        exp[i] = mem[ra[i]];
      }
      n_rdw += we && ra[i] == wa && valid[wa];
    }
#else
#error "define TB_RAM_1P, TB_RAM_1R1W or TB_LANE_RAM"
#endif

    half(1);
    if (we) {
      mem[wa] = wd;
      valid[wa] = true;
    }
    half(0);
    if (ctx->gotError() || ctx->gotFinish()) break;
  }
  dut->final();
  TB_CHECK(!ctx->gotError(), "assertion failure (see above)");
  std::printf("tb_ram: %llu reads checked, %llu read-during-write\n", (unsigned long long)n_checked,
              (unsigned long long)n_rdw);
  TB_CHECK(n_checked > ncycles / 10, "weak stimulus");
  std::printf("PASS\n");
  return 0;
}
