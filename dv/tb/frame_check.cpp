// ============================================================================
// frame_check.cpp : long-codeword frames fixed by seed and index
// ============================================================================

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "stimulus.h"

namespace tb {

uint64_t    g_cycle   = 0;
uint64_t    g_seed    = 1;
std::string g_test    = "frame_check";
bool        g_verbose = false;
void (*g_on_fail)()   = nullptr;
bool        g_defer   = false;

}  // namespace tb

namespace {

using tb::CandSpec;

constexpr int    kFrames = 64;
constexpr double kEbN0   = 1.35;

// Digest of frames 0 to 63 of seed 1, recorded from this generator with
// libstdc++. A change of generator, seeding or standard library moves it,
// and the acceptance figures recorded on seed 1 must then be run again.
constexpr uint64_t kSeedOneDigest = 0x4DC8E6748D85C2F6ULL;

cfy::CodeParams long_code() {
  tb::CodeChoice choice;
  choice.n_log2    = 10;
  choice.k         = 480;
  choice.e         = 1024;
  choice.crc_len   = 32;
  choice.crc_poly  = 0x1EDC6F41;
  choice.design_db = 0.0;
  tb::Rng unused(0);
  return tb::make_code(choice, unused);
}

}  // namespace

int main(int argc, char** argv) {
  const cfy::CodeParams cp = long_code();
  TB_CHECK(cp.k == 480, "K became %d", cp.k);
  const double es_n0 = kEbN0 + 10.0 * std::log10(static_cast<double>(cp.k - cp.crc_len) / 1024.0);

  // Digest and model CRC failures of the first frames of one seed, as
  // long_codeword prints them
  if (argc == 3) {
    uint64_t        seed   = std::strtoull(argv[1], nullptr, 0);
    int             frames = std::atoi(argv[2]);
    uint64_t        digest = tb::kFrameDigestInit;
    int             failed = 0;
    cfy::ListParams lp;
    lp.l = 4;
    lp.m = 4;
    lp.q = 4;
    for (int frame = 0; frame < frames; ++frame) {
      CandSpec cand = tb::frame_candidate(cp, es_n0, seed, frame);
      digest        = tb::frame_digest(digest, cand);
      auto rx       = cfy::rate_recover(cp, cand.llr, nullptr);
      if (!cfy::decode_fixed(cp, lp, rx.llr).crc_pass) ++failed;
    }
    std::printf("frame_check: %d frames of seed %" PRIu64 ", %d failed the CRC in the model, digest "
                "%016" PRIx64 "\n",
                frames, seed, failed, digest);
    return 0;
  }
  TB_CHECK(argc == 1, "usage: frame_check [SEED FRAMES]");

  // Frames in order
  std::vector<uint64_t> in_order(kFrames);
  uint64_t              digest = tb::kFrameDigestInit;
  for (int frame = 0; frame < kFrames; ++frame) {
    CandSpec cand   = tb::frame_candidate(cp, es_n0, 1, frame);
    in_order[frame] = tb::frame_digest(tb::kFrameDigestInit, cand);
    digest          = tb::frame_digest(digest, cand);
  }
  std::printf("frame_check: %d frames of seed 1, digest %016" PRIx64 "\n", kFrames, digest);

  // Reverse order, with harness-like draws in between
  tb::Rng harness(1);
  int     moved = 0;
  for (int frame = kFrames - 1; frame >= 0; --frame) {
    for (int draw = 0; draw < 1 + frame * 37; ++draw) harness.chance(20);
    CandSpec cand = tb::frame_candidate(cp, es_n0, 1, frame);
    if (tb::frame_digest(tb::kFrameDigestInit, cand) != in_order[frame]) ++moved;
  }
  TB_CHECK(moved == 0, "%d of %d frames changed with the order of drawing or with other draws", moved,
           kFrames);

  // Seed and index reach every frame
  int same = 0;
  for (int frame = 0; frame < kFrames; ++frame) {
    CandSpec other_seed  = tb::frame_candidate(cp, es_n0, 2, frame);
    CandSpec other_index = tb::frame_candidate(cp, es_n0, 1, frame + kFrames);
    if (tb::frame_digest(tb::kFrameDigestInit, other_seed) == in_order[frame]) ++same;
    if (tb::frame_digest(tb::kFrameDigestInit, other_index) == in_order[frame]) ++same;
  }
  TB_CHECK(same == 0, "%d frames did not change with the seed or the index", same);

  TB_CHECK(digest == kSeedOneDigest, "digest %016" PRIx64 " of seed 1, recorded %016" PRIx64, digest,
           kSeedOneDigest);
  std::printf("PASS frame_check\n");
  return 0;
}
