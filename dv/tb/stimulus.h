// ============================================================================
// stimulus.h : codes, payloads and received frames for the tests
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "cfy_model.h"
#include "job.h"
#include "tb_util.h"

namespace tb {

struct CodeChoice {
  int          n_log2    = 7;
  int          k         = 32;
  int          e         = 128;
  cfy::RrMode  mode      = cfy::RrMode::Repeat;
  int          llr_shift = 0;
  int          crc_len   = 0;
  uint32_t     crc_poly  = 0;
  uint32_t     crc_init  = 0;
  uint16_t     id        = 0;
  bool         random_map = false;
  double       design_db = 1.0;
};

// Standard generators (without the x^c term) by length, random otherwise
uint32_t crc_poly_for(int length, Rng& rng);

// Code with a frozen set from the model's construction. The K chosen may be
// lowered when shortening leaves too few positions.
cfy::CodeParams make_code(const CodeChoice& choice, Rng& rng);

std::vector<uint8_t> random_bits(Rng& rng, int count);

// BPSK over AWGN at es_n0_db, LLRs scaled to 8 bits; noiseless when
// es_n0_db is above 90
std::vector<int> channel(const std::vector<uint8_t>& code_bits, double es_n0_db, double scale,
                         Rng& rng);
std::vector<int> noise_only(int count, Rng& rng);

// Candidate with a random payload sent through the channel
CandSpec make_candidate(const cfy::CodeParams& cp, double es_n0_db, Rng& rng);

// Frames drawn from their own generator, seeded from the test seed and the
// frame index alone. The harness models draw from the test's generator on
// every cycle, so frames drawn from it would change with the block's timing.
Rng      frame_rng(uint64_t seed, uint64_t index);
CandSpec frame_candidate(const cfy::CodeParams& cp, double es_n0_db, uint64_t seed, uint64_t index);

// FNV-1a over the payload bits and LLRs, to compare frames between runs
uint64_t frame_digest(uint64_t digest, const CandSpec& cand);
constexpr uint64_t kFrameDigestInit = 0xCBF29CE484222325ULL;

// Job parameters with the CRC of the code
JobParams job_params(int l_log2, int m_log2, int q, const cfy::CodeParams& cp);

}  // namespace tb
