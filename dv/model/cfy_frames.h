// ============================================================================
// cfy_frames.h : test frame file reader and writer
// ============================================================================

// Text format, five lines per frame: "frame IDX n_log2 k e mode shift crc_len poly init id l m q et",
// "map" + 32 values, "frozen" + N chars 0/1 (u_i), "payload" + K-c chars 0/1, "llr" + E ints.

#pragma once

#include <istream>
#include <ostream>
#include <string>
#include <vector>

#include "cfy_model.h"

namespace cfy {

struct Frame {
  int                  index = 0;
  CodeParams           code;
  ListParams           list;
  std::vector<uint8_t> payload;
  std::vector<int>     llr;  // E signed 8-bit LLRs
};

// Returns false with a line number and reason in error on any unparsed line
bool read_frames(std::istream& is, std::vector<Frame>& frames, std::string* error);

void write_frame(std::ostream& os, const Frame& frame);

}  // namespace cfy
