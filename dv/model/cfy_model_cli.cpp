// ============================================================================
// cfy_model_cli.cpp : command-line access to the reference model
// ============================================================================

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <string>
#include <vector>

#include "cfy_frames.h"
#include "cfy_model.h"

namespace {

int usage() {
  std::fprintf(stderr,
               "usage: cfy_model_cli crc LEN POLY INIT BITS\n"
               "       cfy_model_cli frames FILE [--fast KINDS] [--lanes 64|128]\n"
               "       cfy_model_cli trace FILE INDEX [--fast KINDS] [--lanes 64|128]\n"
               "       cfy_model_cli frozen N_LOG2 K E MODE ESN0_DB\n"
               "KINDS is a mask of fast-node kinds: 1 rate-0, 2 rate-1, 4 REP, 8 SPC\n");
  return 2;
}

// Decoder options after the positional arguments, applied to every frame
struct DecodeOptions {
  uint8_t fast  = 0;
  int     lanes = 128;
};

bool parse_options(int argc, char** argv, int first, DecodeOptions& options) {
  for (int a = first; a < argc; ++a) {
    std::string name = argv[a];
    if (a + 1 >= argc) return false;
    char* end = nullptr;
    unsigned long value = std::strtoul(argv[++a], &end, 0);
    if (*end != '\0') return false;
    if (name == "--fast" && value <= cfy::kFastAll) {
      options.fast = static_cast<uint8_t>(value);
    } else if (name == "--lanes" && (value == 64 || value == 128)) {
      options.lanes = static_cast<int>(value);
    } else {
      return false;
    }
  }
  return true;
}

cfy::ListParams with_options(cfy::ListParams lp, const DecodeOptions& options) {
  lp.fast  = options.fast;
  lp.lanes = options.lanes;
  return lp;
}

bool load(const char* path, std::vector<cfy::Frame>& frames) {
  std::ifstream in(path);
  if (!in) {
    std::fprintf(stderr, "cannot open %s\n", path);
    return false;
  }
  std::string error;
  if (!cfy::read_frames(in, frames, &error)) {
    std::fprintf(stderr, "%s: %s\n", path, error.c_str());
    return false;
  }
  return true;
}

const char* status_name(cfy::CandStatus status) {
  static const char* names[] = {"crc_pass", "crc_fail",  "early_term", "malformed",
                                "bus_error", "length", "framing",    "aborted"};
  return names[static_cast<int>(status)];
}

// ============================================================================
// Commands
// ============================================================================

int run_crc(int argc, char** argv) {
  if (argc != 6) return usage();
  int len = std::atoi(argv[2]);
  uint32_t poly = static_cast<uint32_t>(std::strtoul(argv[3], nullptr, 0));
  uint32_t init = static_cast<uint32_t>(std::strtoul(argv[4], nullptr, 0));
  std::string text = argv[5];
  if (len < 0 || len > 32) return usage();
  std::vector<uint8_t> bits;
  if (text != "-") {
    for (char ch : text) {
      if (ch != '0' && ch != '1') return usage();
      bits.push_back(static_cast<uint8_t>(ch - '0'));
    }
  }
  std::printf("0x%08X\n", cfy::crc_register(len, poly, init, bits));
  return 0;
}

// One line per frame: index, status, flags, position, PM, offset, payload match
int run_frames(int argc, char** argv) {
  DecodeOptions options;
  if (argc < 3 || !parse_options(argc, argv, 3, options)) return usage();
  std::vector<cfy::Frame> frames;
  if (!load(argv[2], frames)) return 1;
  for (const cfy::Frame& frame : frames) {
    const cfy::ListParams lp = with_options(frame.list, options);
    std::string why = cfy::check_code_params(frame.code, lp);
    if (!why.empty()) {
      std::printf("%d malformed 0 0 0 0 0 0 %s\n", frame.index, why.c_str());
      continue;
    }
    cfy::RxResult rx = cfy::rate_recover(frame.code, frame.llr, nullptr);
    cfy::DecResult dec = cfy::decode_fixed(frame.code, lp, rx.llr);
    std::string bits;
    for (uint8_t b : dec.payload) bits.push_back(static_cast<char>('0' + b));
    std::printf("%d %s %d %d %d %u %u %d %s\n", frame.index, status_name(dec.status),
                dec.crc_pass ? 1 : 0, dec.early_term ? 1 : 0, dec.position, dec.best_pm, dec.offset,
                dec.payload == frame.payload ? 1 : 0, bits.empty() ? "-" : bits.c_str());
  }
  return 0;
}

int run_trace(int argc, char** argv) {
  DecodeOptions options;
  if (argc < 4 || !parse_options(argc, argv, 4, options)) return usage();
  std::vector<cfy::Frame> frames;
  if (!load(argv[2], frames)) return 1;
  int index = std::atoi(argv[3]);
  for (const cfy::Frame& frame : frames) {
    if (frame.index != index) continue;
    const cfy::ListParams lp = with_options(frame.list, options);
    std::string why = cfy::check_code_params(frame.code, lp);
    if (!why.empty()) {
      std::printf("malformed: %s\n", why.c_str());
      return 1;
    }
    cfy::RxResult rx = cfy::rate_recover(frame.code, frame.llr, nullptr);
    cfy::Trace trace;
    cfy::decode_fixed(frame.code, lp, rx.llr, &trace);
    trace.dump(std::cout);
    return 0;
  }
  std::fprintf(stderr, "no frame %d\n", index);
  return 1;
}

int run_frozen(int argc, char** argv) {
  if (argc != 7) return usage();
  int n_log2 = std::atoi(argv[2]);
  int k = std::atoi(argv[3]);
  int e = std::atoi(argv[4]);
  int mode = std::atoi(argv[5]);
  double snr = std::atof(argv[6]);
  if (n_log2 < 5 || n_log2 > 10 || mode < 0 || mode > 2) return usage();
  std::vector<uint8_t> frozen =
      cfy::design_frozen(n_log2, k, e, static_cast<cfy::RrMode>(mode), cfy::bitrev_map(), snr);
  if (frozen.empty()) {
    std::fprintf(stderr, "shortening needs more than N - K frozen bits\n");
    return 1;
  }
  for (uint8_t f : frozen) std::putchar('0' + f);
  std::putchar('\n');
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) return usage();
  std::string command = argv[1];
  if (command == "crc") return run_crc(argc, argv);
  if (command == "frames") return run_frames(argc, argv);
  if (command == "trace") return run_trace(argc, argv);
  if (command == "frozen") return run_frozen(argc, argv);
  return usage();
}
