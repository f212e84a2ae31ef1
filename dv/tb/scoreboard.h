// ============================================================================
// scoreboard.h : result, status and encoder checks against the model
// ============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "enc_stream.h"
#include "job.h"

namespace tb {

// Processing units of the build, lanes/L for each list position
#ifdef CFY_REDUCED
constexpr int kLanes = 64;
#else
constexpr int kLanes = 128;
#endif

struct Counters {
  uint32_t decoded    = 0;
  uint32_t crc_pass   = 0;
  uint32_t crc_fail   = 0;
  uint32_t early_term = 0;
  uint32_t aborted    = 0;
  uint32_t errors     = 0;
};

struct CandExpect {
  int                  status       = kCandCrcFail;
  bool                 decoded      = false;
  bool                 crc_pass     = false;
  bool                 early_term   = false;
  bool                 comb_updated = false;
  int                  position     = 0;
  uint32_t             pm           = 0;
  uint32_t             model_pm     = 0;  // the model's PM of the position
  uint32_t             offset       = 0;
  bool                 last_symbol  = false;  // stopped early at the final symbol
  std::vector<std::string> corners;          // corner cases met in the model's decode
  std::vector<uint8_t> payload;
  std::vector<int>     acc;
};

class Scoreboard {
 public:
  explicit Scoreboard(AxiMem& mem) : mem_(mem) {}

  // Spec checks of a candidate entry and its tables
  static std::string entry_error(const CandSpec& cand, const JobParams& params);
  static bool        descriptor_ok(const DecJob& job);
  static cfy::CodeParams code_params(const CandSpec& cand, const JobParams& params);
  static cfy::ListParams list_params(const JobParams& params);
  static std::vector<std::string> corners(const cfy::CodeParams& cp, const cfy::ListParams& lp,
                                          const cfy::Trace& trace, const cfy::DecResult& dec);

  CandExpect expect(const DecJob& job, const CandSpec& cand);
  void       check_decode(const DecJob& job, uint64_t slot_addr);
  void       check_encode(const EncJob& job, uint64_t slot_addr, const std::vector<EncBeat>* packet);
  void       check_counters(const Counters& read_back);

  // Payload of a result as written by the block
  std::vector<uint8_t> read_payload(uint64_t result_addr, int bits) const;

  // Combining buffers as the model left them
  std::map<uint64_t, std::vector<int>> comb_state;

  // Cover points hit by checked candidates
  std::map<std::string, uint64_t> cover;
  void                            print_cover() const;

  // Fails the test on the first cover point not reached
  void require_cover(const std::vector<std::string>& points) const;

  // Records that differ from the model are listed and the test goes on,
  // failing at its end (the test runner reports them)
  bool                     keep_going = false;
  std::vector<std::string> mismatches;

  Counters expected;
  uint64_t candidates_checked = 0;
  uint64_t jobs_checked       = 0;
  uint64_t crc_pass_seen      = 0;
  uint64_t early_term_seen    = 0;

 private:
  void count(int status);

  // Entries of the next write-back to a combining buffer, from the writes
  // with the combining ID in response order. A later candidate can write the
  // same buffer before this job's status word, so memory is not read.
  bool next_write_back(uint64_t address, int entries, std::vector<int>& values);
  std::map<uint64_t, size_t> comb_cursor_;

  // First combining write to a buffer after the last checked write-back,
  // accepted from since up to before a cycle, or none
  const AxiWriteEvent* write_before(uint64_t address, int entries, uint64_t since, uint64_t cycle) const;
  uint64_t record_cycle(const DecJob& job, const CandSpec& cand) const;

  std::string comb_detail(const DecJob& job, const CandSpec& cand, int position) const;
  std::string offset_detail(const DecJob& job, const CandSpec& cand, uint32_t got) const;
  AxiMem& mem_;
};

}  // namespace tb
