// ============================================================================
// job_dump.h : decoder inputs of a candidate, for the decode-core bench
// ============================================================================

#pragma once

#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <string>

#include "tests.h"

namespace tb {

// One line per candidate to the file named by +dump_jobs=, in the form read
// by the --cases option of the decode-core integration bench: the fields of
// the job and the first candidate, the frozen set as a string of 0 and 1,
// and the channel LLRs after rate recovery.
inline void dump_job(const Env& env, int job, const DecJob& done, const CandSpec& cand, uint64_t measured,
                     int budget) {
  static FILE* file  = nullptr;
  static bool  asked = false;
  if (!asked) {
    asked             = true;
    const char* match = env.context->commandArgsPlusMatch("dump_jobs=");
    if (match && std::strncmp(match, "+dump_jobs=", 11) == 0) {
      file = std::fopen(match + 11, "w");
      TB_CHECK(file != nullptr, "cannot open the job dump %s", match + 11);
    }
  }
  if (!file) return;

  cfy::CodeParams cp = Scoreboard::code_params(cand, done.effective);
  auto            rx = cfy::rate_recover(cp, cand.llr, nullptr);
  std::fprintf(file, "job=%d n_log2=%d l_log2=%d m_log2=%d q=%d k=%d crc_len=%d et=%u fast=%u measured=%" PRIu64
               " budget=%d frozen=", job, cp.n_log2, done.effective.l_log2, done.effective.m_log2,
               done.effective.q, cp.k, cp.crc_len, done.effective.et, done.effective.fast, measured, budget);
  for (uint8_t bit : cp.frozen) std::fputc(bit ? '1' : '0', file);
  std::fputs(" llr=", file);
  for (size_t i = 0; i < rx.llr.size(); ++i) std::fprintf(file, "%s%d", i ? "," : "", rx.llr[i]);
  std::fputc('\n', file);
  std::fflush(file);
}

}  // namespace tb
