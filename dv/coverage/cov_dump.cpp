// ============================================================================
// cov_dump.cpp : writes a model's coverage counts for the report
// ============================================================================

#include <verilated.h>
#include <verilated_cov.h>

#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

namespace {

std::vector<VerilatedContext*>& live() {
  static std::vector<VerilatedContext*> contexts;
  return contexts;
}

// One file per model, named after the test so that the report can tell
// which tests left no data. Nothing is written outside a coverage run.
void write(VerilatedContext* context) {
  const char* dir = std::getenv("CFY_COVERAGE_DIR");
  if (dir == nullptr || *dir == '\0') return;
  const char* test = std::getenv("CFY_TEST_NAME");
  static int  count = 0;
  std::string path  = std::string(dir) + "/" + (test != nullptr && *test ? test : "untitled") + "." +
                     std::to_string(getpid()) + "." + std::to_string(count++) + ".dat";
  // Points of one instance are otherwise summed over its generate blocks,
  // which would merge g_cover_m[0] with g_cover_m[1]. The report sums the
  // line and branch points over instances itself.
  context->coveragep()->forcePerInstance(true);
  context->coveragep()->write(path);
}

void write_live() {
  for (VerilatedContext* context : live()) write(context);
  live().clear();
}

}  // namespace

// Models that are never freed, or a run ended by exit(), are written at exit.
// The handler is registered after the context exists, so it runs before a
// static context is destroyed.
void cfy_coverage_attach(VerilatedContext* context) {
  static bool registered = false;
  if (!registered) {
    std::atexit(write_live);
    registered = true;
  }
  live().push_back(context);
}

void cfy_coverage_detach(VerilatedContext* context) {
  auto& contexts = live();
  auto  found    = std::find(contexts.begin(), contexts.end(), context);
  if (found == contexts.end()) return;
  contexts.erase(found);
  write(context);
}
