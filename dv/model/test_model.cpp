// ============================================================================
// test_model.cpp : self-checking tests of the reference model
// ============================================================================

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "cfy_model.h"

namespace {

int g_failures = 0;
int g_checks = 0;

#define CHECK(cond, ...)                                   \
  do {                                                     \
    ++g_checks;                                            \
    if (!(cond)) {                                         \
      ++g_failures;                                        \
      if (g_failures <= 20) {                              \
        std::printf("FAIL %s:%d: ", __FILE__, __LINE__);   \
        std::printf(__VA_ARGS__);                          \
        std::printf("\n");                                 \
      }                                                    \
    }                                                      \
  } while (0)

using Rng = std::mt19937_64;

int uniform(Rng& rng, int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

// ============================================================================
// Random configurations
// ============================================================================

std::array<uint8_t, 32> random_map(Rng& rng) {
  std::array<uint8_t, 32> map;
  for (int j = 0; j < 32; ++j) map[j] = static_cast<uint8_t>(j);
  std::shuffle(map.begin(), map.end(), rng);
  return map;
}

std::vector<uint8_t> random_frozen(Rng& rng, int n, int k) {
  std::vector<uint8_t> frozen(n, 1);
  std::vector<int> index(n);
  for (int i = 0; i < n; ++i) index[i] = i;
  std::shuffle(index.begin(), index.end(), rng);
  for (int i = 0; i < k; ++i) frozen[index[i]] = 0;
  return frozen;
}

std::vector<uint8_t> random_bits(Rng& rng, int count) {
  std::vector<uint8_t> bits(count);
  for (auto& b : bits) b = static_cast<uint8_t>(rng() & 1u);
  return bits;
}

void random_crc(Rng& rng, cfy::CodeParams& cp, int max_len) {
  cp.crc_len = uniform(rng, 0, max_len);
  cp.crc_poly = static_cast<uint32_t>(rng());
  cp.crc_init = static_cast<uint32_t>(rng());
  cp.id = static_cast<uint16_t>(rng());
}

// Channel LLRs around a codeword: a random reliability with random sign errors
std::vector<int> noisy_llr6(Rng& rng, const std::vector<uint8_t>& x, int flip_percent) {
  std::vector<int> llr(x.size());
  for (size_t i = 0; i < x.size(); ++i) {
    int mag = uniform(rng, 0, 31);
    bool flip = uniform(rng, 0, 99) < flip_percent;
    llr[i] = ((x[i] != 0) != flip) ? -mag : mag;
  }
  return llr;
}

std::vector<uint8_t> codeword_of(Rng& rng, const cfy::CodeParams& cp) {
  std::vector<uint8_t> u(size_t(1) << cp.n_log2, 0);
  for (size_t i = 0; i < u.size(); ++i) {
    if (!cp.frozen[i]) u[i] = static_cast<uint8_t>(rng() & 1u);
  }
  return cfy::polar_transform(u);
}

// ============================================================================
// Bit-decision SCL written from the tree recursion
// ============================================================================

int clamp_msg(int v) { return v < -127 ? -127 : (v > 127 ? 127 : v); }

// LLR of u_i given y and the decided u_0..u_{i-1}
int bit_message(std::vector<int> y, const uint8_t* u, int i, int level) {
  while (y.size() > 1) {
    size_t half = y.size() / 2;
    std::vector<int> child(half);
    ++level;
    if (static_cast<size_t>(i) < half) {
      for (size_t j = 0; j < half; ++j) {
        int a = y[j], b = y[j + half];
        int mag = std::min(std::abs(a), std::abs(b));
        child[j] = ((a < 0) != (b < 0)) ? -mag : mag;
      }
    } else {
      std::vector<uint8_t> left(u, u + half);
      std::vector<uint8_t> beta = cfy::polar_transform(left);
      for (size_t j = 0; j < half; ++j) {
        int v = beta[j] ? y[j + half] - y[j] : y[j + half] + y[j];
        child[j] = level >= 2 ? clamp_msg(v) : v;
      }
      u += half;
      i -= static_cast<int>(half);
    }
    y.swap(child);
  }
  return y[0];
}

// Messages of the leaf node holding u_first .. u_first+size-1
std::vector<int> node_messages(std::vector<int> y, const uint8_t* u, int first, size_t size) {
  int level = 0;
  while (y.size() > size) {
    size_t half = y.size() / 2;
    std::vector<int> child(half);
    ++level;
    if (static_cast<size_t>(first) < half) {
      for (size_t j = 0; j < half; ++j) {
        int a = y[j], b = y[j + half];
        int mag = std::min(std::abs(a), std::abs(b));
        child[j] = ((a < 0) != (b < 0)) ? -mag : mag;
      }
    } else {
      std::vector<uint8_t> left(u, u + half);
      std::vector<uint8_t> beta = cfy::polar_transform(left);
      for (size_t j = 0; j < half; ++j) {
        int v = beta[j] ? y[j + half] - y[j] : y[j + half] + y[j];
        child[j] = level >= 2 ? clamp_msg(v) : v;
      }
      u += half;
      first -= static_cast<int>(half);
    }
    y.swap(child);
  }
  return y;
}

// Leaf messages of every traced position against the tree recursion over
// the decisions that the trace's survivors imply
void check_leaves(const cfy::Trace& trace, const std::vector<int>& y, int m_size, int stride,
                  const char* tag, int trial, long& leaves_checked) {
  std::vector<std::vector<uint8_t>> decided(1);
  for (const cfy::TraceSymbol& ts : trace.symbols) {
    if (ts.symbol % stride == 0) {
      for (int p = 0; p < ts.active_in; ++p) {
        std::vector<int> want = node_messages(y, decided[p].data(), ts.symbol * m_size, m_size);
        bool same = true;
        for (int k = 0; k < m_size; ++k) same = same && want[k] == ts.leaf[p][k];
        CHECK(same, "%s %d sym %d position %d leaf messages", tag, trial, ts.symbol, p);
        ++leaves_checked;
      }
    }
    std::vector<std::vector<uint8_t>> next;
    for (size_t i = 0; i < ts.source.size(); ++i) {
      std::vector<uint8_t> u = decided[ts.source[i]];
      for (int j = 0; j < m_size; ++j) u.push_back(static_cast<uint8_t>((ts.hyp[i] >> j) & 1));
      next.push_back(std::move(u));
    }
    decided.swap(next);
  }
}

cfy::DecResult plain_scl(const cfy::CodeParams& cp, const cfy::ListParams& lp,
                         const std::vector<int>& y) {
  const int n = 1 << cp.n_log2;
  struct Path {
    std::vector<uint8_t> u;
    uint32_t pm;
  };
  std::vector<Path> paths(1);
  paths[0].u.reserve(n);
  paths[0].pm = 0;
  uint32_t offset = 0;
  cfy::DecResult result;

  for (int i = 0; i < n; ++i) {
    std::vector<int> lambda(paths.size());
    for (size_t p = 0; p < paths.size(); ++p) lambda[p] = bit_message(y, paths[p].u.data(), i, 0);

    struct Cand {
      uint32_t sum;
      int p;
      int h;
    };
    std::vector<Cand> cands;
    for (size_t p = 0; p < paths.size(); ++p) {
      int hard = lambda[p] < 0 ? 1 : 0;
      uint32_t mag = static_cast<uint32_t>(std::abs(lambda[p]));
      if (cp.frozen[i]) {
        cands.push_back({paths[p].pm + (hard ? mag : 0u), static_cast<int>(p), 0});
        continue;
      }
      // best hypothesis first, equal costs in h order
      int first = (hard == 1 && mag > 0) ? 1 : 0;
      cands.push_back({paths[p].pm + (first != hard ? mag : 0u), static_cast<int>(p), first});
      if (lp.q >= 2) {
        cands.push_back({paths[p].pm + ((1 - first) != hard ? mag : 0u), static_cast<int>(p), 1 - first});
      }
    }
    if (!cp.frozen[i]) {
      std::sort(cands.begin(), cands.end(), [](const Cand& a, const Cand& b) {
        if (a.sum != b.sum) return a.sum < b.sum;
        if (a.p != b.p) return a.p < b.p;
        return a.h < b.h;
      });
      if (static_cast<int>(cands.size()) > lp.l) cands.resize(lp.l);
    }
    uint32_t least = cands[0].sum;
    for (const Cand& c : cands) least = std::min(least, c.sum);
    std::vector<Path> next;
    for (const Cand& c : cands) {
      Path path = paths[c.p];
      path.u.push_back(static_cast<uint8_t>(c.h));
      path.pm = std::min<uint32_t>(c.sum - least, 4095);
      next.push_back(std::move(path));
    }
    paths.swap(next);
    offset = std::min<uint32_t>(offset + least, 1048575);
    if (lp.et_threshold != 0 && offset > lp.et_threshold) {
      result.status = cfy::CandStatus::EarlyTerm;
      result.early_term = true;
      result.position = 0;
      result.best_pm = 0;
      result.offset = offset;
      result.symbols = i + 1;
      return result;
    }
  }

  // CRC over the information bits
  const int c = cp.crc_len;
  auto passes = [&](const Path& path) {
    std::vector<uint8_t> info;
    for (int i = 0; i < n; ++i) {
      if (!cp.frozen[i]) info.push_back(path.u[i]);
    }
    if (c == 0) return true;
    uint64_t mask = (c == 32) ? 0xFFFFFFFFull : ((1ull << c) - 1);
    uint64_t reg = cp.crc_init & mask;
    for (int a = 0; a < cp.k; ++a) {
      int bit = info[a];
      int j = a - (cp.k - c);
      if (j >= 0) {
        int t = c - 1 - j;
        if (t < 16) bit ^= (cp.id >> t) & 1;
      }
      int top = static_cast<int>((reg >> (c - 1)) & 1);
      reg = (reg << 1) & mask;
      if (top ^ bit) reg ^= (cp.crc_poly & mask);
    }
    return reg == 0;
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
  result.status = result.crc_pass ? cfy::CandStatus::CrcPass : cfy::CandStatus::CrcFail;
  result.position = chosen;
  result.best_pm = paths[chosen].pm;
  result.offset = offset;
  result.symbols = n;
  int a = 0;
  for (int i = 0; i < n; ++i) {
    if (cp.frozen[i]) continue;
    if (a < cp.k - c) result.payload.push_back(paths[chosen].u[i]);
    ++a;
  }
  return result;
}

bool same_result(const cfy::DecResult& a, const cfy::DecResult& b) {
  return a.status == b.status && a.crc_pass == b.crc_pass && a.early_term == b.early_term &&
         a.position == b.position && a.best_pm == b.best_pm && a.offset == b.offset &&
         a.symbols == b.symbols && a.payload == b.payload;
}

// ============================================================================
// 1. M = 1 against the bit-decision SCL
// ============================================================================

void check_trace(const cfy::Trace& trace, const cfy::ListParams& lp, const char* tag, int trial,
                 long& exact_checked);

void test_bit_decision(Rng& rng) {
  int early = 0, saturated = 0;
  for (int trial = 0; trial < 300; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = uniform(rng, 5, 8);
    int n = 1 << cp.n_log2;
    random_crc(rng, cp, std::min(16, n / 2));
    cp.k = uniform(rng, cp.crc_len + 1, n);
    cp.e = n;
    cp.map = random_map(rng);
    cp.frozen = random_frozen(rng, n, cp.k);
    cfy::ListParams lp{1 << uniform(rng, 0, 3), 1, uniform(rng, 1, 2), 0};
    if (trial % 4 == 3) lp.et_threshold = static_cast<uint32_t>(uniform(rng, 1, 3000));
    std::vector<int> y = noisy_llr6(rng, codeword_of(rng, cp), uniform(rng, 0, 40));
    if (trial % 10 == 9) {
      for (int& v : y) v = uniform(rng, -31, 31);
    }

    cfy::Trace trace;
    cfy::DecResult model = cfy::decode_fixed(cp, lp, y, &trace);
    cfy::DecResult plain = plain_scl(cp, lp, y);
    CHECK(same_result(model, plain),
          "M=1 trial %d N=%d K=%d L=%d q=%d: status %d/%d pos %d/%d pm %u/%u off %u/%u", trial, n,
          cp.k, lp.l, lp.q, int(model.status), int(plain.status), model.position, plain.position,
          model.best_pm, plain.best_pm, model.offset, plain.offset);
    early += model.early_term;
    for (const cfy::TraceSymbol& ts : trace.symbols) {
      for (uint32_t v : ts.pm) saturated += v == 4095;
    }
  }

  // One information bit at N/2 - 1 splits the list into a path that sees
  // the second half as all zeros and one that sees a random codeword there,
  // whose frozen ones cost far more than the metric range.
  int tail_saturated = 0;
  for (int trial = 0; trial < 12; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = 10;
    int n = 1 << cp.n_log2;
    cp.k = 1;
    cp.e = n;
    cp.map = cfy::bitrev_map();
    cp.frozen.assign(n, 1);
    cp.frozen[n / 2 - 1] = 0;
    cfy::ListParams lp{1 << uniform(rng, 1, 2), 1, 2, 0};
    std::vector<uint8_t> other = cfy::polar_transform(random_bits(rng, n / 2));
    std::vector<int> y(n);
    for (int i = 0; i < n / 2; ++i) {
      y[i]         = other[i] ? -31 : 0;
      y[i + n / 2] = other[i] ? 0 : 31;
    }
    cfy::Trace trace;
    cfy::DecResult model = cfy::decode_fixed(cp, lp, y, &trace);
    cfy::DecResult plain = plain_scl(cp, lp, y);
    CHECK(same_result(model, plain), "M=1 saturation trial %d N=%d L=%d", trial, n, lp.l);
    for (uint32_t v : trace.symbols.back().pm) tail_saturated += v == 4095;

    cfy::ListParams wide{lp.l, 1 << uniform(rng, 1, 2), 1, 0};
    wide.q = 1 << wide.m;
    cfy::Trace symbol_trace;
    cfy::decode_fixed(cp, wide, y, &symbol_trace);
    long unused = 0;
    check_trace(symbol_trace, wide, "saturation", trial, unused);
    for (uint32_t v : symbol_trace.symbols.back().pm) tail_saturated += v == 4095;
  }
  CHECK(tail_saturated > 0, "no saturated path metric in the frozen-tail trials");
  std::printf("bit decision: 300 random and 12 saturation trials, %d early terminated, %d + %d saturated PMs\n",
              early, saturated, tail_saturated);
}

// ============================================================================
// 2 to 4. Pruning, frozen decisions and distinct survivors from the trace
// ============================================================================

int direct_cost(const std::array<int, 4>& leaf, int m_size, int h) {
  std::vector<uint8_t> u(m_size);
  for (int j = 0; j < m_size; ++j) u[j] = (h >> j) & 1;
  std::vector<uint8_t> x = cfy::polar_transform(u);
  int cost = 0;
  for (int k = 0; k < m_size; ++k) {
    if (x[k] != (leaf[k] < 0 ? 1 : 0)) cost += std::abs(leaf[k]);
  }
  return cost;
}

void check_trace(const cfy::Trace& trace, const cfy::ListParams& lp, const char* tag, int trial,
                 long& exact_checked) {
  const int hyps = 1 << lp.m;
  uint32_t offset = 0;
  for (const cfy::TraceSymbol& ts : trace.symbols) {
    const int active = ts.active_in;

    // costs by the direct sum
    for (int p = 0; p < active; ++p) {
      for (int h = 0; h < hyps; ++h) {
        CHECK(ts.cost[p][h] == direct_cost(ts.leaf[p], lp.m, h), "%s %d sym %d cost p%d h%d", tag,
              trial, ts.symbol, p, h);
      }
    }

    // expected survivors and sums
    std::vector<int> source, hyp;
    std::vector<uint32_t> sums;
    if (ts.all_frozen) {
      for (int p = 0; p < active; ++p) {
        source.push_back(p);
        hyp.push_back(0);
        sums.push_back(ts.pm_in[p] + ts.cost[p][0]);
      }
    } else {
      struct Key {
        int invalid;
        uint32_t sum;
        int p;
        int h;
        bool operator<(const Key& o) const {
          if (invalid != o.invalid) return invalid < o.invalid;
          if (sum != o.sum) return sum < o.sum;
          if (p != o.p) return p < o.p;
          return h < o.h;
        }
      };
      std::vector<Key> all;
      for (int p = 0; p < active; ++p) {
        std::vector<Key> own;
        for (int h = 0; h < hyps; ++h) {
          own.push_back({(h & ts.frozen) ? 1 : 0, ts.pm_in[p] + static_cast<uint32_t>(ts.cost[p][h]), p, h});
        }
        std::sort(own.begin(), own.end());
        // the per-position stage, skipped when q covers the list size
        int keep = lp.q >= lp.l ? hyps : std::min(lp.q, hyps);
        all.insert(all.end(), own.begin(), own.begin() + keep);
      }
      std::sort(all.begin(), all.end());
      for (const Key& key : all) {
        if (key.invalid || static_cast<int>(source.size()) == lp.l) break;
        source.push_back(key.p);
        hyp.push_back(key.h);
        sums.push_back(key.sum);
      }
      ++exact_checked;
    }
    CHECK(ts.source == source && ts.hyp == hyp, "%s %d sym %d survivors differ (q=%d L=%d A=%d)", tag,
          trial, ts.symbol, lp.q, lp.l, active);

    // normalization
    uint32_t least = *std::min_element(sums.begin(), sums.end());
    bool pm_ok = ts.pm.size() == sums.size();
    for (size_t i = 0; pm_ok && i < sums.size(); ++i) {
      pm_ok = ts.pm[i] == std::min<uint32_t>(sums[i] - least, 4095);
    }
    offset = std::min<uint32_t>(offset + least, 1048575);
    CHECK(pm_ok && ts.offset == offset, "%s %d sym %d normalization", tag, trial, ts.symbol);

    // frozen bits decided as zero, survivors distinct
    std::set<std::pair<int, int>> seen;
    for (size_t i = 0; i < ts.source.size(); ++i) {
      CHECK((ts.hyp[i] & ts.frozen) == 0, "%s %d sym %d frozen bit set", tag, trial, ts.symbol);
      CHECK(ts.source[i] >= 0 && ts.source[i] < active, "%s %d sym %d source range", tag, trial,
            ts.symbol);
      CHECK(seen.insert({ts.source[i], ts.hyp[i]}).second, "%s %d sym %d duplicate survivor", tag,
            trial, ts.symbol);
    }
  }
}

void test_pruning(Rng& rng) {
  long exact = 0;
  long leaves = 0;
  int trials = 0;
  for (int trial = 0; trial < 400; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = uniform(rng, 5, 10);
    int n = 1 << cp.n_log2;
    random_crc(rng, cp, 24);
    cp.k = uniform(rng, cp.crc_len + 1, n);
    cp.e = n;
    cp.map = random_map(rng);
    cp.frozen = random_frozen(rng, n, cp.k);
    cfy::ListParams lp;
    lp.m = 1 << uniform(rng, 0, 2);
    lp.l = 1 << uniform(rng, 0, 3);
    // q >= L in two trials of three, any q otherwise
    int hyps = 1 << lp.m;
    lp.q = (trial % 3 != 2 && lp.l <= hyps) ? uniform(rng, lp.l, hyps) : uniform(rng, 1, hyps);
    std::vector<int> y = noisy_llr6(rng, codeword_of(rng, cp), uniform(rng, 0, 50));
    cfy::Trace trace;
    cfy::decode_fixed(cp, lp, y, &trace);
    check_trace(trace, lp, "pruning", trial, exact);
    check_leaves(trace, y, lp.m, n <= 256 ? 1 : 8, "pruning", trial, leaves);
    ++trials;
  }
  std::printf("pruning: %d decodes, %ld symbols checked against the full ranking, %ld leaves recomputed\n",
              trials, exact, leaves);
}

// ============================================================================
// 5. Encode and noiseless decode
// ============================================================================

void test_noiseless(Rng& rng) {
  int decodes = 0;
  for (int trial = 0; trial < 600; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = 5 + trial % 6;
    const int n = 1 << cp.n_log2;
    cp.mode = static_cast<cfy::RrMode>(uniform(rng, 0, 2));
    if (cp.mode == cfy::RrMode::Repeat) {
      cp.e = uniform(rng, n, std::min(8 * n, 8192));
      if (trial % 7 == 0) cp.e = std::min(8 * n, 8192);
    } else {
      cp.e = uniform(rng, n / 2, n);
    }
    // shortening relies on the bit-reversal map, which keeps the shortened
    // positions closed under the polar transform
    cp.map = (trial % 2 && cp.mode != cfy::RrMode::Shorten) ? random_map(rng) : cfy::bitrev_map();
    cp.llr_shift = uniform(rng, 0, 3);
    cfy::ListParams lp;
    lp.m = 1 << uniform(rng, 0, 2);
    lp.l = 1 << uniform(rng, 0, 3);
    lp.q = uniform(rng, 1, 1 << lp.m);

    // K below E so puncturing and shortening leave every information bit decodable
    bool built = false;
    for (int attempt = 0; attempt < 50 && !built; ++attempt) {
      random_crc(rng, cp, std::min(32, n / 2));
      int k_max = std::min(n, cp.e);
      if (k_max <= cp.crc_len) continue;
      cp.k = uniform(rng, cp.crc_len + 1, k_max);
      if (trial % 5 == 0) cp.k = k_max;
      cp.frozen = cfy::design_frozen(cp.n_log2, cp.k, cp.e, cp.mode, cp.map, 1.0);
      built = !cp.frozen.empty();
    }
    CHECK(built, "noiseless %d: no frozen set for N=%d E=%d mode %d", trial, n, cp.e, int(cp.mode));
    if (!built) continue;
    std::string why = cfy::check_code_params(cp, lp);
    CHECK(why.empty(), "noiseless %d: %s", trial, why.c_str());

    std::vector<uint8_t> payload = random_bits(rng, cp.k - cp.crc_len);
    std::vector<uint8_t> code = cfy::encode(cp, payload);
    CHECK(static_cast<int>(code.size()) == cp.e, "noiseless %d: E", trial);
    std::vector<int> llr8(cp.e);
    for (int e = 0; e < cp.e; ++e) llr8[e] = code[e] ? -31 : 31;
    cfy::RxResult rx = cfy::rate_recover(cp, llr8, nullptr);
    cfy::Trace trace;
    cfy::DecResult dec = cfy::decode_fixed(cp, lp, rx.llr, &trace);
    ++decodes;
    CHECK(dec.status == cfy::CandStatus::CrcPass && dec.crc_pass && dec.payload == payload,
          "noiseless %d: N=%d K=%d E=%d mode %d s=%d c=%d L=%d M=%d q=%d status %d", trial, n, cp.k,
          cp.e, int(cp.mode), cp.llr_shift, cp.crc_len, lp.l, lp.m, lp.q, int(dec.status));
    CHECK(dec.best_pm == 0 && dec.offset == 0, "noiseless %d: metric %u offset %u", trial, dec.best_pm,
          dec.offset);
    long unused = 0;
    check_trace(trace, lp, "noiseless", trial, unused);

    cfy::DecResult flt = cfy::decode_float(cp, lp, cfy::rate_recover_float(cp, std::vector<double>(llr8.begin(), llr8.end())));
    CHECK(flt.status == cfy::CandStatus::CrcPass && flt.payload == payload, "noiseless float %d", trial);
  }
  std::printf("noiseless: %d encode and decode round trips\n", decodes);
}

// ============================================================================
// 6. Soft combining
// ============================================================================

void test_combining(Rng& rng) {
  for (int trial = 0; trial < 200; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = uniform(rng, 5, 10);
    const int n = 1 << cp.n_log2;
    cp.map = random_map(rng);
    cp.llr_shift = uniform(rng, 0, 3);
    cp.mode = cfy::RrMode::Repeat;
    cp.e = n * uniform(rng, 1, std::min(4, 8192 / (2 * n)));

    // one reception of both packets against two combined receptions
    std::vector<int> first(cp.e), second(cp.e), both;
    int bound = trial % 2 ? 127 : 40;
    for (int& v : first) v = uniform(rng, -bound - 1, bound);
    for (int& v : second) v = uniform(rng, -bound - 1, bound);
    both = first;
    both.insert(both.end(), second.begin(), second.end());

    cfy::RxResult rx1 = cfy::rate_recover(cp, first, nullptr);
    std::vector<int> stored(rx1.acc);
    cfy::RxResult rx2 = cfy::rate_recover(cp, second, &stored);
    cfy::CodeParams joint = cp;
    joint.e = 2 * cp.e;
    cfy::RxResult rx12 = cfy::rate_recover(joint, both, nullptr);
    CHECK(rx2.acc == rx12.acc && rx2.llr == rx12.llr, "combining %d: N=%d E=%d", trial, n, cp.e);

    // accumulators stay within the bank range and stored values clamp on read
    std::vector<int> wide(n);
    for (int& v : wide) v = uniform(rng, -32768, 32767);
    cfy::RxResult rx3 = cfy::rate_recover(cp, std::vector<int>(cp.e, 0), &wide);
    bool ok = true;
    for (int i = 0; i < n; ++i) ok = ok && rx3.acc[i] == std::max(-511, std::min(511, wide[i]));
    CHECK(ok, "combining %d: stored value clamp", trial);

    // puncture and shorten fill whatever the stored value
    cfy::CodeParams part = cp;
    part.mode = trial % 2 ? cfy::RrMode::Puncture : cfy::RrMode::Shorten;
    part.e = uniform(rng, 1, n);
    cfy::RxResult rx4 = cfy::rate_recover(part, std::vector<int>(part.e, 5), &wide);
    std::vector<uint8_t> reached(n, 0);
    for (int e = 0; e < part.e; ++e) reached[cfy::cb_position(part, cfy::cb_index(part, e))] = 1;
    ok = true;
    for (int i = 0; i < n; ++i) {
      if (!reached[i]) ok = ok && rx4.llr[i] == (part.mode == cfy::RrMode::Shorten ? 31 : 0);
    }
    CHECK(ok, "combining %d: fill of unreached positions", trial);
  }

  // shift rounding on directed values
  cfy::CodeParams cp;
  cp.n_log2 = 5;
  cp.e = 32;
  cp.map = cfy::bitrev_map();
  const int acc_values[] = {-511, -100, -13, -12, -5, -4, -3, -1, 0, 1, 3, 4, 5, 12, 13, 100, 511};
  for (int s = 0; s <= 3; ++s) {
    cp.llr_shift = s;
    for (int a : acc_values) {
      std::vector<int> stored(32, a);
      cfy::RxResult rx = cfy::rate_recover(cp, std::vector<int>(32, 0), &stored);
      int r = s > 0 ? 1 << (s - 1) : 0;
      int expect = static_cast<int>(std::floor((a + r) / static_cast<double>(1 << s)));
      expect = std::max(-31, std::min(31, expect));
      CHECK(rx.llr[0] == expect, "shift %d of %d gives %d, expected %d", s, a, rx.llr[0], expect);
    }
  }
  std::printf("combining: 200 trials and shift rounding\n");
}

// ============================================================================
// Corner cases
// ============================================================================

void test_corners(Rng& rng) {
  // early termination on the last symbol
  int hits = 0;
  for (int trial = 0; trial < 200 && hits < 20; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = uniform(rng, 5, 9);
    const int n = 1 << cp.n_log2;
    random_crc(rng, cp, 8);
    cp.k = uniform(rng, cp.crc_len + 1, n);
    cp.e = n;
    cp.map = cfy::bitrev_map();
    cp.frozen = random_frozen(rng, n, cp.k);
    cfy::ListParams lp{1 << uniform(rng, 0, 3), 1 << uniform(rng, 0, 2), 1, 0};
    lp.q = uniform(rng, 1, 1 << lp.m);
    std::vector<int> y = noisy_llr6(rng, codeword_of(rng, cp), 30);
    cfy::Trace trace;
    cfy::DecResult full = cfy::decode_fixed(cp, lp, y, &trace);
    size_t last = trace.symbols.size() - 1;
    uint32_t before = trace.symbols[last - 1].offset;
    if (trace.symbols[last].offset <= before || before == 0) continue;
    lp.et_threshold = before;
    cfy::DecResult stopped = cfy::decode_fixed(cp, lp, y);
    CHECK(stopped.status == cfy::CandStatus::EarlyTerm && stopped.early_term &&
              stopped.symbols == static_cast<int>(last + 1) && stopped.payload.empty() &&
              stopped.offset == full.offset,
          "early termination on the last symbol, trial %d", trial);
    lp.et_threshold = trace.symbols[last].offset;
    cfy::DecResult kept = cfy::decode_fixed(cp, lp, y);
    CHECK(same_result(kept, full), "threshold equal to the final offset must not stop, trial %d", trial);
    ++hits;
  }
  CHECK(hits >= 10, "only %d early-termination cases found", hits);

  // CRC of a known sequence, register before the CRC bits
  std::vector<uint8_t> bits;
  for (char ch : std::string("123456789")) {
    for (int b = 7; b >= 0; --b) bits.push_back(static_cast<uint8_t>((ch >> b) & 1));
  }
  uint32_t crc16 = cfy::crc_register(16, 0x1021, 0xFFFF, bits);
  CHECK(crc16 == 0x29B1, "CRC-16/CCITT-FALSE check value 0x%04X", crc16);
  uint32_t crc32 = cfy::crc_register(32, 0x04C11DB7, 0xFFFFFFFF, bits);
  CHECK(crc32 == 0x0376E6E7, "CRC-32/MPEG-2 check value 0x%08X", crc32);
  CHECK(cfy::crc_register(0, 0x7, 0x7, bits) == 0, "zero-length CRC");

  // descriptor checks
  cfy::CodeParams cp;
  cp.n_log2 = 5;
  cp.k = 16;
  cp.e = 32;
  cp.map = cfy::bitrev_map();
  cp.frozen = random_frozen(rng, 32, 16);
  cp.crc_len = 8;
  cfy::ListParams lp{4, 4, 16, 0};
  CHECK(cfy::check_code_params(cp, lp).empty(), "legal parameters rejected");
  auto rejects = [&](cfy::CodeParams c2, cfy::ListParams l2, const char* what) {
    CHECK(!cfy::check_code_params(c2, l2).empty(), "accepted %s", what);
  };
  cfy::CodeParams bad = cp;
  bad.n_log2 = 11; rejects(bad, lp, "N = 2048");
  bad = cp; bad.k = 8; rejects(bad, lp, "K = c");
  bad = cp; bad.e = 31; rejects(bad, lp, "E < N in repetition");
  bad = cp; bad.mode = cfy::RrMode::Puncture; bad.e = 33; rejects(bad, lp, "E > N in puncture");
  bad = cp; bad.e = 8193; rejects(bad, lp, "E = 8193");
  bad = cp; bad.crc_len = 33; rejects(bad, lp, "CRC length 33");
  bad = cp; bad.frozen[0] ^= 1; rejects(bad, lp, "non-frozen count");
  bad = cp; bad.map[3] = bad.map[4]; rejects(bad, lp, "map not a permutation");
  cfy::ListParams lbad = lp;
  lbad.q = 17; rejects(cp, lbad, "q = 17");
  lbad = lp; lbad.q = 0; rejects(cp, lbad, "q = 0");
  lbad = lp; lbad.l = 3; rejects(cp, lbad, "L = 3");
  lbad = lp; lbad.m = 8; rejects(cp, lbad, "M = 8");
  std::printf("corners: %d early-termination cases, CRC check values, descriptor checks\n", hits);
}

// ============================================================================
// Decode time
// ============================================================================

void time_long_code(Rng& rng) {
  cfy::CodeParams cp;
  cp.n_log2 = 10;
  cp.k = 480;
  cp.e = 1024;
  cp.map = cfy::bitrev_map();
  cp.crc_len = 32;
  cp.crc_poly = 0x1EDC6F41u;
  cp.frozen = cfy::design_frozen(10, 480, 1024, cfy::RrMode::Repeat, cp.map, -1.5);
  cfy::ListParams lp{4, 4, 4, 0};
  std::vector<uint8_t> payload = random_bits(rng, cp.k - cp.crc_len);
  std::vector<uint8_t> code = cfy::encode(cp, payload);
  std::vector<int> llr8(cp.e);
  for (int e = 0; e < cp.e; ++e) llr8[e] = (code[e] ? -1 : 1) * uniform(rng, 0, 31);
  std::vector<int> y = cfy::rate_recover(cp, llr8, nullptr).llr;
  const int runs = 200;
  auto start = std::chrono::steady_clock::now();
  int pass = 0;
  for (int r = 0; r < runs; ++r) pass += cfy::decode_fixed(cp, lp, y).crc_pass;
  double us = std::chrono::duration<double, std::micro>(std::chrono::steady_clock::now() - start).count() / runs;
  CHECK(pass == runs, "long code decode failed");
  std::printf("timing: (1024, 480) L=4 M=4 q=4 decode takes %.0f us\n", us);
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? std::strtoull(argv[1], nullptr, 0) : 20240601ull;
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  Rng rng(seed);
  auto start = std::chrono::steady_clock::now();

  test_bit_decision(rng);
  test_pruning(rng);
  test_noiseless(rng);
  test_combining(rng);
  test_corners(rng);
  time_long_code(rng);

  double secs = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("%d checks, %d failures, %.1f s\n", g_checks, g_failures, secs);
  if (g_failures) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
