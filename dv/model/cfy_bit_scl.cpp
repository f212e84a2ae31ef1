// ============================================================================
// cfy_bit_scl.cpp : bit-decision SCL reference for model checks
// ============================================================================

#include "cfy_bit_scl.h"

#include <algorithm>
#include <cstdlib>

namespace cfy {

int bit_message(const std::vector<int>& y, const std::vector<uint8_t>& u, int i) {
  std::vector<int> values = y;
  int              base   = 0;
  int              level  = 0;
  while (values.size() > 1) {
    int              half = static_cast<int>(values.size()) / 2;
    std::vector<int> child(half);
    ++level;
    if (i - base < half) {
      for (int j = 0; j < half; ++j) {
        int a         = values[j];
        int b         = values[j + half];
        int magnitude = std::min(std::abs(a), std::abs(b));
        child[j]      = (a < 0) != (b < 0) ? -magnitude : magnitude;
      }
    } else {
      std::vector<uint8_t> left(u.begin() + base, u.begin() + base + half);
      std::vector<uint8_t> beta = polar_transform(left);
      for (int j = 0; j < half; ++j) {
        int value = beta[j] ? values[j + half] - values[j] : values[j + half] + values[j];
        child[j]  = level >= 2 ? std::clamp(value, -127, 127) : value;
      }
      base += half;
    }
    values.swap(child);
  }
  return values[0];
}

DecResult bit_scl(const CodeParams& cp, const ListParams& lp, const std::vector<int>& y) {
  struct Path {
    std::vector<uint8_t> u;
    uint32_t             pm = 0;
  };
  struct Entry {
    uint32_t sum;
    int      position;
    int      bit;
  };
  const int         n = 1 << cp.n_log2;
  std::vector<Path> paths(1);
  uint32_t          offset = 0;
  DecResult         result;

  // ==========================================================================
  // Decisions
  // ==========================================================================

  for (int i = 0; i < n; ++i) {
    std::vector<Entry> entries;
    for (size_t p = 0; p < paths.size(); ++p) {
      int      lambda   = bit_message(y, paths[p].u, i);
      int      hard     = lambda < 0 ? 1 : 0;
      uint32_t cost     = static_cast<uint32_t>(std::abs(lambda));
      int      position = static_cast<int>(p);
      if (cp.frozen[i]) {
        entries.push_back({paths[p].pm + (hard ? cost : 0u), position, 0});
        continue;
      }

      // First stage ranks by (cost, bit) and keeps min(q, 2)
      int best = hard == 1 && cost > 0 ? 1 : 0;
      entries.push_back({paths[p].pm + (best != hard ? cost : 0u), position, best});
      if (lp.q >= 2) entries.push_back({paths[p].pm + (best == hard ? cost : 0u), position, 1 - best});
    }

    if (!cp.frozen[i]) {
      std::sort(entries.begin(), entries.end(), [](const Entry& a, const Entry& b) {
        if (a.sum != b.sum) return a.sum < b.sum;
        if (a.position != b.position) return a.position < b.position;
        return a.bit < b.bit;
      });
      if (static_cast<int>(entries.size()) > lp.l) entries.resize(lp.l);
    }

    // Normalization and early termination
    uint32_t least = entries[0].sum;
    for (const Entry& entry : entries) least = std::min(least, entry.sum);
    std::vector<Path> next;
    for (const Entry& entry : entries) {
      Path path = paths[entry.position];
      path.u.push_back(static_cast<uint8_t>(entry.bit));
      path.pm = std::min<uint32_t>(entry.sum - least, 4095);
      next.push_back(std::move(path));
    }
    paths.swap(next);
    offset = std::min<uint32_t>(offset + least, 1048575);
    if (lp.et_threshold != 0 && offset > lp.et_threshold) {
      result.status     = CandStatus::EarlyTerm;
      result.early_term = true;
      result.offset     = offset;
      result.symbols    = i + 1;
      return result;
    }
  }

  // ==========================================================================
  // CRC and selection
  // ==========================================================================

  // The CRC register is written out here rather than taken from the model,
  // so that the two do not share a fault
  const int c       = cp.crc_len;
  auto      info_of = [&](const Path& path) {
    std::vector<uint8_t> info;
    for (int i = 0; i < n; ++i) {
      if (!cp.frozen[i]) info.push_back(path.u[i]);
    }
    return info;
  };
  auto passes = [&](const Path& path) {
    if (c == 0) return true;
    std::vector<uint8_t> info      = info_of(path);
    uint64_t             mask      = c == 32 ? 0xFFFFFFFFull : (1ull << c) - 1;
    uint64_t             remainder = cp.crc_init & mask;
    for (int a = 0; a < cp.k; ++a) {
      int bit = info[a];
      int j   = a - (cp.k - c);
      if (j >= 0 && c - 1 - j < 16) bit ^= (cp.id >> (c - 1 - j)) & 1;
      int top   = static_cast<int>((remainder >> (c - 1)) & 1);
      remainder = (remainder << 1) & mask;
      if (top ^ bit) remainder ^= cp.crc_poly & mask;
    }
    return remainder == 0;
  };

  int chosen = -1;
  for (size_t p = 0; p < paths.size(); ++p) {
    if (passes(paths[p]) && (chosen < 0 || paths[p].pm < paths[chosen].pm)) chosen = static_cast<int>(p);
  }
  result.crc_pass = chosen >= 0;
  if (chosen < 0) {
    chosen = 0;
    for (size_t p = 1; p < paths.size(); ++p) {
      if (paths[p].pm < paths[chosen].pm) chosen = static_cast<int>(p);
    }
  }
  result.status   = result.crc_pass ? CandStatus::CrcPass : CandStatus::CrcFail;
  result.position = chosen;
  result.best_pm  = paths[chosen].pm;
  result.offset   = offset;
  result.symbols  = n;
  std::vector<uint8_t> info = info_of(paths[chosen]);
  result.payload.assign(info.begin(), info.begin() + (cp.k - c));
  return result;
}

}  // namespace cfy
