// ============================================================================
// tb_main.cpp : top-level test runner for cfy_top
// ============================================================================

#include <verilated.h>

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <memory>

#include "tests.h"

namespace {

std::string plusarg(VerilatedContext& context, const char* name) {
  std::string key   = std::string(name) + "=";
  const char* match = context.commandArgsPlusMatch(key.c_str());
  if (!match || std::strncmp(match + 1, key.c_str(), key.size()) != 0) return "";
  return std::string(match + 1 + key.size());
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  std::string test   = plusarg(*context, "test");
  std::string seed   = plusarg(*context, "seed");
  std::string frames = plusarg(*context, "frames");
  tb::Options options;
  options.large  = plusarg(*context, "size") == "large";
  options.frames = frames.empty() ? 0 : std::atoi(frames.c_str());
  tb::g_verbose  = context->commandArgsPlusMatch("verbose")[0] != '\0';
  tb::g_seed     = seed.empty() ? 1 : std::strtoull(seed.c_str(), nullptr, 0);
  tb::g_test     = test;
  std::printf("test %s SEED=%" PRIu64 "\n", test.c_str(), tb::g_seed);

  auto& tests = tb::registry();
  auto  found = tests.find(test);
  if (found == tests.end()) {
    std::fprintf(stderr, "unknown test '%s'; tests:", test.c_str());
    for (const auto& entry : tests) std::fprintf(stderr, " %s", entry.first.c_str());
    std::fprintf(stderr, "\n");
    return 2;
  }

  static tb::Env* current = nullptr;
  tb::Env         env(context.get(), tb::g_seed);
  current       = &env;
  tb::g_on_fail = [] {
    current->sb.print_cover();
    tb::print_rate("all decode jobs", tb::decode_totals());
    const auto& mismatches = current->sb.mismatches;
    for (size_t i = 0; i < mismatches.size() && i < 20; ++i) {
      std::printf("mismatch: %s\n", mismatches[i].c_str());
    }
    if (!mismatches.empty()) std::printf("%zu checks differ from the model\n", mismatches.size());
  };
  if (options.large) env.cycle_limit = 1'000'000'000;
  if (context->commandArgsPlusMatch("fast_off")[0] != '\0') {
    env.fw.fast_mask = 0;
    std::printf("fast-node kinds masked off in every descriptor and in DEF_FAST\n");
  }
  found->second(env, options);

  // Records that differed in a test that goes on past them
  const auto& mismatches = env.sb.mismatches;
  if (!mismatches.empty()) {
    tb::fail("%zu checks differ from the model, the first: %s", mismatches.size(),
             mismatches.front().c_str());
  }
  tb::g_on_fail = nullptr;
  env.sb.print_cover();
  tb::print_rate("all decode jobs", tb::decode_totals());
  std::printf("PASS %s SEED=%" PRIu64 " (%" PRIu64 " cycles, %" PRIu64 " candidates and %" PRIu64
              " jobs checked)\n",
              test.c_str(), tb::g_seed, tb::g_cycle, env.sb.candidates_checked,
              env.sb.jobs_checked);
  return 0;
}
