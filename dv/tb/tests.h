// ============================================================================
// tests.h : top-level test registry and common test steps
// ============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "stimulus.h"
#include "tb_env.h"

namespace tb {

struct Options {
  bool    large  = false;  // the variant outside CI
  int     frames = 0;      // frame count override, 0 = the test's own
  uint8_t fast   = 0;      // fast-node kinds of a variant, cfy::kFast* bits
};

using TestFunction = std::function<void(Env&, const Options&)>;
std::map<std::string, TestFunction>& registry();

struct Register {
  Register(const char* name, TestFunction function) { registry()[name] = std::move(function); }
};

#define TB_TEST(name)                                   \
  static void test_##name(tb::Env&, const tb::Options&); \
  static tb::Register register_##name(#name, test_##name); \
  static void test_##name(tb::Env& env, const tb::Options& options)

// ============================================================================
// Common steps
// ============================================================================

constexpr uint64_t kDecRingBase = 0x00'8000'0000ULL;
constexpr uint64_t kEncRingBase = 0x00'8001'0000ULL;
constexpr uint64_t kJobLimit    = 3'000'000;

// Reset with the models, then rings of 2^log2size slots and all interrupts
void bring_up(Env& env, int log2size = 4);

// Code of one candidate with the job's CRC, a fresh identifier and K from
// c + 1 to k_max, rate recovery left to the caller
CodeChoice code_choice(Rng& rng, int n_log2, int crc_len, uint32_t crc_init, int k_max);

// Encode job by repetition: a CRC of crc_len bits with a random generator
// and initial value, K from c + 9 to N, E from N to (copies + 1) N - 1 and a
// random payload
EncJob repeat_enc_job(Rng& rng, int n_log2, int crc_len, int copies);

uint64_t dec_slot_addr(const Env& env, const DecJob& job);
uint64_t enc_slot_addr(const Env& env, const EncJob& job);

// Cycle of the first write response at address, at or after since
uint64_t write_response_cycle(const Env& env, uint64_t address, uint64_t since);

struct RunStats {
  uint64_t candidates  = 0;
  uint64_t cycles      = 0;  // first LLR beat to last status word
  uint64_t first_cycle = 0;
  uint64_t last_cycle  = 0;
};

// Submit jobs with up to depth queued, send their packets, wait and check
// each in order
RunStats run_decode(Env& env, std::vector<DecJob>& jobs, int depth = 2);
void     finish_decode(Env& env, DecJob& job);

// Submit an encode job, wait for its status word, check its output packet
// against the model and return the code bits
std::vector<uint8_t> encode_and_check(Env& env, EncJob& job);
// The same for an encode job already submitted
std::vector<uint8_t> finish_encode_job(Env& env, EncJob& job);

// Every decode job checked, first LLR beat to status word
RunStats& decode_totals();

Counters read_counters(Env& env);
void     check_counters(Env& env);
void     print_rate(const char* what, const RunStats& stats);

// Fixed-point model decode of one candidate under a job's parameters
// (tests_fast.cpp)
cfy::DecResult model_run(const CandSpec& cand, const JobParams& params, cfy::Trace* trace = nullptr);

// Code with nodes of every kind, half of them planted (tests_fast.cpp)
cfy::CodeParams node_code(Rng& rng, int n_log2, int l_log2, int m_log2, int crc_len);

// Threshold that stops the candidate at the end of one of its nodes, zero
// when there is none (tests_fast.cpp)
uint32_t node_end_threshold(const CandSpec& cand, const JobParams& params, Rng& rng, bool inside = false);

}  // namespace tb
