// ============================================================================
// selftest_main.cpp : testbench models against the loopback stand-in
// ============================================================================

#include <verilated.h>

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <memory>

#include "stimulus.h"
#include "tb_env.h"

namespace {

constexpr uint16_t kCopyLength = 0x100;
constexpr uint16_t kCopySource = 0x104;
constexpr uint16_t kCopyDest   = 0x10C;
constexpr uint16_t kCopyDone   = 0x114;
constexpr uint16_t kLlrBeats   = 0x118;
constexpr uint16_t kIrqEnable  = 0x11C;

void copy(tb::Env& env, uint64_t source, uint64_t dest, int beats, uint32_t expect_resp) {
  env.mem.allow_writes(tb::AxiMem::kIdResult, dest, dest + 16ULL * beats);
  env.fw.write(kCopySource, static_cast<uint32_t>(source));
  env.fw.write(kCopySource + 4, static_cast<uint32_t>(source >> 32));
  env.fw.write(kCopyDest, static_cast<uint32_t>(dest));
  env.fw.write(kCopyDest + 4, static_cast<uint32_t>(dest >> 32));
  env.fw.write(kCopyLength, beats - 1);
  env.wait_until([&] { return env.dut->irq_o != 0; }, 10000, "copy done");
  uint32_t done = env.fw.read(kCopyDone);
  TB_CHECK((done & 1) && ((done >> 1) & 3) == expect_resp, "copy status 0x%x, expected resp %u",
           done, expect_resp);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  tb::g_seed           = seed_arg[0] ? std::strtoull(seed_arg + 6, nullptr, 0) : 1;
  tb::g_test           = "selftest";
  tb::g_verbose        = context->commandArgsPlusMatch("verbose")[0] != '\0';
  std::printf("test selftest SEED=%" PRIu64 "\n", tb::g_seed);

  tb::Env env(context.get(), tb::g_seed);
  env.set_backpressure(40);
  env.reset(3);

  // Register file with byte strobes and an unmapped address
  for (int i = 0; i < 200; ++i) {
    uint16_t addr  = static_cast<uint16_t>(4 * env.rng.below(64));
    uint32_t old   = env.fw.read(addr);
    uint32_t value = static_cast<uint32_t>(env.rng.bits(32));
    uint8_t  strb  = static_cast<uint8_t>(env.rng.bits(4));
    env.fw.write(addr, value, strb);
    uint32_t mask = 0;
    for (int b = 0; b < 4; ++b) mask |= (strb >> b & 1) ? 0xFFu << (8 * b) : 0;
    uint32_t got = env.fw.read(addr);
    TB_CHECK(got == ((old & ~mask) | (value & mask)), "scratch 0x%03x reads 0x%08x", addr, got);
  }
  env.fw.read(0x800, true);
  env.fw.write(kIrqEnable, 1);

  // Copies through the memory model, across IDs and latencies
  for (int i = 0; i < 300; ++i) {
    int      beats  = env.rng.range(1, 16);
    uint64_t source = (env.rng.bits(40) & ~0xFFFULL) + 16 * env.rng.below(257 - 16 * 0 - beats);
    uint64_t dest   = (env.rng.bits(40) & ~0xFFFULL) + 16 * env.rng.below(257 - beats);
    std::vector<uint8_t> data(16 * beats);
    for (auto& byte : data) byte = static_cast<uint8_t>(env.rng.bits(8));
    env.mem.write_bytes(source, data.data(), data.size());
    uint32_t resp = 0;
    if (i % 10 == 9) {
      tb::AxiErrorRange error;
      error.low   = i % 20 == 9 ? source : dest;
      error.high  = error.low + 16;
      error.read  = i % 20 == 9;
      error.write = i % 20 != 9;
      error.count = 1;
      error.resp  = 2;
      env.mem.add_error(error);
      resp = 2;
    }
    std::vector<uint8_t> before(data.size());
    env.mem.read_bytes(dest, before.data(), before.size());
    copy(env, source, dest, beats, resp);
    env.mem.clear_errors();
    std::vector<uint8_t> got(data.size());
    env.mem.read_bytes(dest, got.data(), got.size());
    if (resp && i % 20 != 9) {
      TB_CHECK(got == before, "copy %d: failed write changed memory", i);
    } else if (!resp) {
      TB_CHECK(got == data, "copy %d: destination differs", i);
    }
  }

  // LLR beats and the encoder loopback
  int beats_sent = 0;
  for (int p = 0; p < 20; ++p) {
    std::vector<int> llr(env.rng.range(1, 200));
    for (auto& value : llr) value = static_cast<int>(env.rng.bits(8)) - 128;
    env.llr.send(llr, p == 0, 0);
    beats_sent += static_cast<int>((llr.size() + 15) / 16);
    std::vector<uint8_t> bits = tb::random_bits(env.rng, env.rng.range(1, 300));
    env.enc_in.push(tb::EncSource::make_packet(bits));
    auto expect = tb::EncSource::make_packet(bits);
    env.wait_until([&] { return !env.enc_out.packets.empty(); }, 10000, "encoder loopback");
    const auto& got = env.enc_out.packets.front();
    TB_CHECK(got.size() == expect.size(), "loopback packet of %zu beats, expected %zu", got.size(),
             expect.size());
    for (size_t b = 0; b < got.size(); ++b) {
      TB_CHECK(got[b].data == expect[b].data && got[b].keep == expect[b].keep,
               "loopback beat %zu differs", b);
    }
    env.enc_out.packets.pop_front();
  }
  env.wait_until([&] { return env.llr.idle(); }, 10000, "LLR beats");
  uint32_t counted = env.fw.read(kLlrBeats);
  TB_CHECK(static_cast<int>(counted) == beats_sent, "LLR beats counted %u, sent %d", counted,
           beats_sent);

  // Reset with a copy in flight, then a copy exact
  env.mem.config.read_latency_min = 30;
  env.mem.config.read_latency_max = 40;
  env.fw.write(kCopySource, 0x1000);
  env.fw.write(kCopyDest, 0x2000);
  env.fw.write(kCopyLength, 7);
  env.ticks(10);
  TB_CHECK(env.mem.outstanding_reads() == 1, "no read in flight before reset");
  env.reset(2);
  TB_CHECK(env.mem.idle(), "memory model kept a transaction across reset");
  env.mem.config.read_latency_min = 1;
  env.mem.config.read_latency_max = 12;
  env.fw.write(kIrqEnable, 1);
  std::vector<uint8_t> data(64, 0x5A);
  env.mem.write_bytes(0x3000, data.data(), data.size());
  copy(env, 0x3000, 0x4000, 4, 0);
  std::vector<uint8_t> got(64);
  env.mem.read_bytes(0x4000, got.data(), got.size());
  TB_CHECK(got == data, "copy after reset differs");

  std::printf("PASS selftest SEED=%" PRIu64 " (%" PRIu64 " cycles, %" PRIu64 " read and %" PRIu64
              " write beats)\n",
              tb::g_seed, tb::g_cycle, env.mem.read_beats, env.mem.write_beats);
  return 0;
}
