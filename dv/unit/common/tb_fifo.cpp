// ============================================================================
// tb_fifo.cpp : FIFO and skid buffer testbench
// ============================================================================

#include <deque>
#include <memory>

#include "Vdut.h"
#include "tb_common.h"

#ifndef P_WIDTH
#define P_WIDTH 8
#endif
#ifndef P_DEPTH
#define P_DEPTH 4
#endif
static_assert(P_WIDTH >= 1 && P_WIDTH <= 64, "bench handles WIDTH 1..64");

#ifdef TB_SKID
static_assert(P_DEPTH == 2, "cfy_skid behaves as a two-entry FIFO");
#define PUSH_VALID in_valid_i
#define PUSH_READY in_ready_o
#define PUSH_DATA in_data_i
#define POP_VALID out_valid_o
#define POP_READY out_ready_i
#define POP_DATA out_data_o
#else
#define PUSH_VALID push_valid_i
#define PUSH_READY push_ready_o
#define PUSH_DATA push_data_i
#define POP_VALID pop_valid_o
#define POP_READY pop_ready_i
#define POP_DATA pop_data_o
#endif

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);  // an assertion failure is reported through gotError()
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const uint64_t ncycles = tb::plusarg_u64(*ctx, "cycles", 20000);
  const bool violate = ctx->commandArgsPlusMatch("violate")[0] != '\0';
  std::printf("tb_fifo: WIDTH=%d DEPTH=%d%s cycles=%llu SEED=%llu\n", P_WIDTH, P_DEPTH,
#ifdef TB_SKID
              " (cfy_skid)",
#else
              "",
#endif
              (unsigned long long)ncycles, (unsigned long long)seed);

  tb::Rng rng(seed);
  auto dut = std::make_unique<Vdut>(ctx.get());
  std::deque<uint64_t> model;
  uint64_t cycle = 0;
  uint64_t n_push = 0, n_pop = 0, n_full = 0, n_empty_stall = 0, n_both = 0, n_resets = 0;

  auto half = [&](int clk) {
    dut->clk_i = clk;
    dut->eval();
    ctx->timeInc(1);
  };

  // Reset with random inputs
  dut->rst_ni = 0;
  dut->PUSH_VALID = rng.bits(1);
  dut->PUSH_DATA = rng.bits(P_WIDTH);
  dut->POP_READY = rng.bits(1);
  half(0);
  for (int i = 0; i < 3; i++) {
    half(1);
    half(0);
  }
  dut->rst_ni = 1;
  half(0);

  unsigned p_push = 50, p_pop = 50;
  bool pending = false;
  uint64_t pend_data = 0;
  int reset_left = 0;
  bool violated = false;

  for (cycle = 0; cycle < ncycles; cycle++) {
    if (cycle % 256 == 0) {
      static const unsigned pct[] = {0, 10, 50, 90, 100};
      p_push = pct[rng.below(5)];
      p_pop = pct[rng.below(5)];
    }
    // Rare mid-run reset, clock low
    if (reset_left == 0 && cycle > 100 && rng.below(5000) == 0) {
      reset_left = 1 + (int)rng.below(3);
      dut->rst_ni = 0;
      model.clear();
      pending = false;
      n_resets++;
    } else if (reset_left > 0 && --reset_left == 0) {
      dut->rst_ni = 1;
    }

    // Drive inputs, clock low
    bool pv;
    uint64_t pd;
    if (pending && !(violate && !violated && cycle > 1000)) {
      pv = true;
      pd = pend_data;
    } else {
      if (pending) violated = true;
      pv = rng.chance(p_push);
      pd = rng.bits(P_WIDTH);
    }
    dut->PUSH_VALID = pv;
    dut->PUSH_DATA = pd;
    dut->POP_READY = rng.chance(p_pop);
    dut->eval();

    if (dut->rst_ni) {
      const size_t n = model.size();
#ifndef TB_SKID
      TB_CHECK(dut->count_o == n, "count_o=%u, model %zu", (unsigned)dut->count_o, n);
#endif
      TB_CHECK(dut->PUSH_READY == (n < P_DEPTH), "push_ready=%u with %zu entries", (unsigned)dut->PUSH_READY, n);
      TB_CHECK(dut->POP_VALID == (n > 0), "pop_valid=%u with %zu entries", (unsigned)dut->POP_VALID, n);
      if (n > 0) {
        TB_CHECK((uint64_t)dut->POP_DATA == model.front(), "pop_data=0x%llx, expected 0x%llx",
                 (unsigned long long)dut->POP_DATA, (unsigned long long)model.front());
      }
    }
    const bool do_push = dut->rst_ni && pv && dut->PUSH_READY;
    const bool do_pop = dut->rst_ni && dut->POP_VALID && dut->POP_READY;
    pending = dut->rst_ni && pv && !dut->PUSH_READY;
    pend_data = pd;
    if (dut->rst_ni) {
      n_full += model.size() == P_DEPTH;
      n_empty_stall += model.empty() && dut->POP_READY;
      n_both += do_push && do_pop;
    }

    half(1);
    if (do_pop) {
      model.pop_front();
      n_pop++;
    }
    if (do_push) {
      model.push_back(pd);
      n_push++;
    }
    half(0);
    if (ctx->gotError() || ctx->gotFinish()) break;
  }

  dut->final();
  if (violate) {
    if (violated && ctx->gotError()) {
      std::printf("tb_fifo: handshake assertion fired as intended at cycle %llu\nPASS\n",
                  (unsigned long long)cycle);
      return 0;
    }
    std::fprintf(stderr, "FAIL (SEED=%llu): +violate %s\n", (unsigned long long)seed,
                 violated ? "dropped a pending push but no assertion fired" : "found no pending push to drop");
    return 3;
  }
  TB_CHECK(!ctx->gotError(), "assertion failure (see above)");
  std::printf("tb_fifo: %llu pushes, %llu pops, %llu cycles full, %llu empty+ready, %llu push&pop, %llu resets\n",
              (unsigned long long)n_push, (unsigned long long)n_pop, (unsigned long long)n_full,
              (unsigned long long)n_empty_stall, (unsigned long long)n_both, (unsigned long long)n_resets);
  // Coverage of the phases
  TB_CHECK(n_push > ncycles / 10 && n_full > 0 && n_empty_stall > 0 && n_both > 0, "weak stimulus");
  std::printf("PASS\n");
  return 0;
}
