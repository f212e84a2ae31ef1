// ============================================================================
// stimulus.cpp : codes, payloads and received frames for the tests
// ============================================================================

#include "stimulus.h"

#include <algorithm>
#include <cmath>

namespace tb {

uint32_t crc_poly_for(int length, Rng& rng) {
  switch (length) {
    case 0: return 0;
    case 6: return 0x21;
    case 11: return 0x621;
    case 16: return 0x1021;
    case 24: return 0xB2B117;
    case 32: return 0x1EDC6F41;
    default: break;
  }
  uint32_t mask = length >= 32 ? 0xFFFFFFFFu : ((1u << length) - 1);
  return (static_cast<uint32_t>(rng.bits(32)) & mask) | 1u;
}

cfy::CodeParams make_code(const CodeChoice& choice, Rng& rng) {
  cfy::CodeParams cp;
  cp.n_log2    = choice.n_log2;
  cp.e         = choice.e;
  cp.mode      = choice.mode;
  cp.llr_shift = choice.llr_shift;
  cp.crc_len   = choice.crc_len;
  cp.crc_poly  = choice.crc_poly;
  cp.crc_init  = choice.crc_init;
  cp.id        = choice.id;
  if (choice.random_map) {
    std::vector<uint8_t> order(32);
    for (int i = 0; i < 32; ++i) order[i] = static_cast<uint8_t>(i);
    for (int i = 31; i > 0; --i) std::swap(order[i], order[rng.below(i + 1)]);
    std::copy(order.begin(), order.end(), cp.map.begin());
  } else {
    cp.map = cfy::bitrev_map();
  }

  // Shortening can leave fewer free positions than K asks for, and a random
  // map spreads the shortened positions over many u indices, so the
  // bit-reversal map is tried next.
  for (int attempt = 0; attempt < 2; ++attempt) {
    for (int k = choice.k; k > choice.crc_len; --k) {
      cp.frozen = cfy::design_frozen(cp.n_log2, k, cp.e, cp.mode, cp.map, choice.design_db);
      if (!cp.frozen.empty()) {
        cp.k = k;
        return cp;
      }
    }
    cp.map = cfy::bitrev_map();
  }
  fail("no frozen set for N %d K %d E %d mode %d", 1 << cp.n_log2, choice.k, cp.e,
       static_cast<int>(cp.mode));
}

std::vector<uint8_t> random_bits(Rng& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& bit : bits) bit = static_cast<uint8_t>(rng.bits(1));
  return bits;
}

std::vector<int> channel(const std::vector<uint8_t>& code_bits, double es_n0_db, double scale,
                         Rng& rng) {
  std::vector<int> llr(code_bits.size());
  bool   noiseless = es_n0_db > 90.0;
  double sigma     = std::sqrt(0.5 / std::pow(10.0, es_n0_db / 10.0));
  for (size_t i = 0; i < code_bits.size(); ++i) {
    double x = code_bits[i] ? -1.0 : 1.0;
    double value;
    if (noiseless) {
      value = x * rng.range(1, 127);
    } else {
      double y = x + sigma * rng.gauss();
      value    = scale * 2.0 * y / (sigma * sigma);
    }
    llr[i] = std::clamp(static_cast<int>(std::lround(value)), -128, 127);
  }
  return llr;
}

std::vector<int> noise_only(int count, Rng& rng) {
  std::vector<int> llr(count);
  for (auto& value : llr) value = static_cast<int>(rng.bits(8)) - 128;
  return llr;
}

CandSpec make_candidate(const cfy::CodeParams& cp, double es_n0_db, Rng& rng) {
  CandSpec cand;
  cand.cp      = cp;
  cand.payload = random_bits(rng, cp.k - cp.crc_len);
  std::vector<uint8_t> code = cfy::encode(cp, cand.payload);
  cand.llr                  = channel(code, es_n0_db, 2.0, rng);
  return cand;
}

JobParams job_params(int l_log2, int m_log2, int q, const cfy::CodeParams& cp) {
  JobParams params;
  params.l_log2   = l_log2;
  params.m_log2   = m_log2;
  params.q        = q;
  params.crc_len  = cp.crc_len;
  params.crc_poly = cp.crc_poly;
  params.crc_init = cp.crc_init;
  return params;
}

// ============================================================================
// Frames of their own generator
// ============================================================================

namespace {

uint64_t splitmix(uint64_t value) {
  value += 0x9E3779B97F4A7C15ULL;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ULL;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBULL;
  return value ^ (value >> 31);
}

}  // namespace

Rng frame_rng(uint64_t seed, uint64_t index) { return Rng(splitmix(splitmix(seed) ^ index)); }

CandSpec frame_candidate(const cfy::CodeParams& cp, double es_n0_db, uint64_t seed, uint64_t index) {
  Rng rng = frame_rng(seed, index);
  return make_candidate(cp, es_n0_db, rng);
}

uint64_t frame_digest(uint64_t digest, const CandSpec& cand) {
  const uint64_t prime = 0x100000001B3ULL;
  for (uint8_t bit : cand.payload) digest = (digest ^ bit) * prime;
  for (int value : cand.llr) digest = (digest ^ static_cast<uint8_t>(value)) * prime;
  return digest;
}

}  // namespace tb
