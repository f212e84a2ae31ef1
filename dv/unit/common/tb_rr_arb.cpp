// ============================================================================
// tb_rr_arb.cpp : round-robin arbiter testbench
// ============================================================================

#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

#ifndef P_N
#define P_N 4
#endif
static_assert(P_N >= 1 && P_N <= 64, "bench handles N 1..64");

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const uint64_t ncycles = tb::plusarg_u64(*ctx, "cycles", 20000);
  std::printf("tb_rr_arb: N=%d cycles=%llu SEED=%llu\n", P_N, (unsigned long long)ncycles,
              (unsigned long long)seed);

  tb::Rng rng(seed);
  auto dut = std::make_unique<Vdut>(ctx.get());
  uint64_t cycle = 0;
  unsigned ptr = 0;
  std::vector<uint64_t> wait(P_N, 0), grants(P_N, 0);
  uint64_t max_wait = 0, n_accept = 0, n_hold = 0;

  auto half = [&](int clk) {
    dut->clk_i = clk;
    dut->eval();
    ctx->timeInc(1);
  };

  dut->rst_ni = 0;
  dut->req_i = rng.bits(P_N);
  dut->accept_i = 0;
  half(0);
  half(1);
  half(0);
  dut->rst_ni = 1;
  half(0);

  unsigned p_req = 50, p_acc = 50;
  uint64_t held = 0;
  for (cycle = 0; cycle < ncycles; cycle++) {
    if (cycle % 200 == 0) {
      static const unsigned pct[] = {5, 30, 70, 100};
      p_req = pct[rng.below(4)];
      p_acc = pct[rng.below(4)];
    }
    if (rng.below(4000) == 0) {
      dut->rst_ni = 0;
      half(0);
      half(1);
      half(0);
      dut->rst_ni = 1;
      ptr = 0;
      held = 0;
      wait.assign(P_N, 0);
    }
    // Half the requests held until accepted
    uint64_t req = 0;
    for (unsigned i = 0; i < P_N; i++) {
      const bool sticky = i % 2 == 0;
      const bool r = (sticky && ((held >> i) & 1)) || rng.chance(p_req);
      req |= uint64_t(r) << i;
    }
    held = req;
    dut->req_i = req;
    dut->accept_i = 0;
    dut->eval();

    // Model grant
    uint64_t exp = 0;
    unsigned exp_idx = 0;
    for (unsigned k = 0; k < P_N; k++) {
      unsigned i = (ptr + k) % P_N;
      if ((req >> i) & 1) {
        exp = uint64_t(1) << i;
        exp_idx = i;
        break;
      }
    }
    TB_CHECK((uint64_t)dut->gnt_o == exp, "req=0x%llx ptr=%u: gnt=0x%llx, expected 0x%llx",
             (unsigned long long)req, ptr, (unsigned long long)dut->gnt_o, (unsigned long long)exp);
    if (exp) TB_CHECK(dut->gnt_idx_o == exp_idx, "gnt_idx=%u, expected %u", (unsigned)dut->gnt_idx_o, exp_idx);

    const bool acc = exp && rng.chance(p_acc);
    dut->accept_i = acc;
    dut->eval();
    TB_CHECK((uint64_t)dut->gnt_o == exp, "grant changed with accept_i");
    if (acc) {
      ptr = (exp_idx + 1) % P_N;
      grants[exp_idx]++;
      n_accept++;
      held &= ~exp;
    } else if (exp) {
      n_hold++;
    }
    // Fairness bound
    for (unsigned i = 0; i < P_N; i++) {
      if (((req >> i) & 1) && !(acc && exp_idx == i)) {
        if (acc) wait[i]++;
        if (wait[i] > max_wait) max_wait = wait[i];
        TB_CHECK(!(i % 2 == 0) || wait[i] < P_N, "requester %u passed over %llu times", i,
                 (unsigned long long)wait[i]);
      } else {
        wait[i] = 0;
      }
    }
    half(1);
    half(0);
    if (ctx->gotError() || ctx->gotFinish()) break;
  }
  dut->final();
  TB_CHECK(!ctx->gotError(), "assertion failure (see above)");
  std::printf("tb_rr_arb: %llu accepts, %llu unaccepted grants, max wait %llu\n", (unsigned long long)n_accept,
              (unsigned long long)n_hold, (unsigned long long)max_wait);
  for (unsigned i = 0; i < P_N; i++) TB_CHECK(grants[i] > 0, "requester %u never granted", i);
  TB_CHECK(n_hold > 0, "weak stimulus");
  std::printf("PASS\n");
  return 0;
}
