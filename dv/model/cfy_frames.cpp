// ============================================================================
// cfy_frames.cpp : test frame file reader and writer
// ============================================================================

#include "cfy_frames.h"

#include <sstream>

namespace cfy {

namespace {

bool parse_bits(const std::string& text, size_t length, std::vector<uint8_t>& bits) {
  if (text.size() != length) return false;
  bits.resize(length);
  for (size_t i = 0; i < length; ++i) {
    if (text[i] != '0' && text[i] != '1') return false;
    bits[i] = static_cast<uint8_t>(text[i] - '0');
  }
  return true;
}

bool expect_keyword(std::istringstream& line, const char* keyword) {
  std::string word;
  return (line >> word) && word == keyword;
}

bool at_end(std::istringstream& line) {
  std::string rest;
  return !(line >> rest);
}

}  // namespace

bool read_frames(std::istream& is, std::vector<Frame>& frames, std::string* error) {
  std::string text;
  int line_no = 0;
  auto fail = [&](const std::string& why) {
    if (error) *error = "line " + std::to_string(line_no) + ": " + why;
    return false;
  };
  auto next_line = [&](std::istringstream& line) {
    while (std::getline(is, text)) {
      ++line_no;
      if (text.empty() || text[0] == '#') continue;
      line.clear();
      line.str(text);
      return true;
    }
    return false;
  };

  std::istringstream line;
  while (next_line(line)) {
    Frame frame;
    CodeParams& cp = frame.code;
    ListParams& lp = frame.list;

    // frame line
    long long poly = 0, init = 0, id = 0, et = 0;
    int mode = 0;
    if (!expect_keyword(line, "frame")) return fail("expected frame");
    if (!(line >> frame.index >> cp.n_log2 >> cp.k >> cp.e >> mode >> cp.llr_shift >> cp.crc_len >>
          poly >> init >> id >> lp.l >> lp.m >> lp.q >> et) ||
        !at_end(line)) {
      return fail("bad frame line");
    }
    if (cp.n_log2 < 5 || cp.n_log2 > 10 || cp.e < 1 || cp.e > 8192 || cp.k < 1 || cp.k > 1024 ||
        cp.crc_len < 0 || cp.crc_len >= cp.k || mode < 0 || mode > 2) {
      return fail("frame sizes out of range");
    }
    cp.mode = static_cast<RrMode>(mode);
    cp.crc_poly = static_cast<uint32_t>(poly);
    cp.crc_init = static_cast<uint32_t>(init);
    cp.id = static_cast<uint16_t>(id);
    lp.et_threshold = static_cast<uint32_t>(et);
    const size_t n = size_t(1) << cp.n_log2;

    // map line
    if (!next_line(line) || !expect_keyword(line, "map")) return fail("expected map");
    for (int j = 0; j < 32; ++j) {
      int v = -1;
      if (!(line >> v) || v < 0 || v > 31) return fail("bad map entry");
      cp.map[j] = static_cast<uint8_t>(v);
    }
    if (!at_end(line)) return fail("extra map entries");

    // frozen line
    std::string word;
    if (!next_line(line) || !expect_keyword(line, "frozen")) return fail("expected frozen");
    if (!(line >> word) || !parse_bits(word, n, cp.frozen) || !at_end(line)) {
      return fail("bad frozen set");
    }

    // payload line
    if (!next_line(line) || !expect_keyword(line, "payload")) return fail("expected payload");
    if (!(line >> word) || !parse_bits(word, static_cast<size_t>(cp.k - cp.crc_len), frame.payload) ||
        !at_end(line)) {
      return fail("bad payload");
    }

    // llr line
    if (!next_line(line) || !expect_keyword(line, "llr")) return fail("expected llr");
    frame.llr.resize(cp.e);
    for (int e = 0; e < cp.e; ++e) {
      if (!(line >> frame.llr[e]) || frame.llr[e] < -128 || frame.llr[e] > 127) {
        return fail("bad llr");
      }
    }
    if (!at_end(line)) return fail("extra llr values");

    frames.push_back(std::move(frame));
  }
  return true;
}

void write_frame(std::ostream& os, const Frame& frame) {
  const CodeParams& cp = frame.code;
  const ListParams& lp = frame.list;
  os << "frame " << frame.index << ' ' << cp.n_log2 << ' ' << cp.k << ' ' << cp.e << ' '
     << static_cast<int>(cp.mode) << ' ' << cp.llr_shift << ' ' << cp.crc_len << ' ' << cp.crc_poly
     << ' ' << cp.crc_init << ' ' << cp.id << ' ' << lp.l << ' ' << lp.m << ' ' << lp.q << ' '
     << lp.et_threshold << "\nmap";
  for (uint8_t v : cp.map) os << ' ' << int(v);
  os << "\nfrozen ";
  for (uint8_t f : cp.frozen) os << char('0' + f);
  os << "\npayload ";
  for (uint8_t b : frame.payload) os << char('0' + b);
  os << "\nllr";
  for (int v : frame.llr) os << ' ' << v;
  os << "\n";
}

}  // namespace cfy
