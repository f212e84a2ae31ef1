// ============================================================================
// test_model.cpp : self-checking tests of the reference model
// ============================================================================

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "cfy_bit_scl.h"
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
// Leaf messages from the tree recursion
// ============================================================================

int clamp_msg(int v) { return v < -127 ? -127 : (v > 127 ? 127 : v); }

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
    cfy::DecResult plain = cfy::bit_scl(cp, lp, y);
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
    cfy::DecResult plain = cfy::bit_scl(cp, lp, y);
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
  size_t next_node = 0;
  for (const cfy::TraceSymbol& ts : trace.symbols) {
    const int active = ts.active_in;

    // fast nodes between symbols carry the offset on
    while (next_node < trace.nodes.size() && trace.nodes[next_node].symbol < ts.symbol) {
      offset = trace.nodes[next_node++].offset;
    }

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
// 7. Fast nodes
// ============================================================================

// Frozen set of aligned blocks, each rate-0, REP, rate-1, SPC or random, so
// that every class appears at many sizes
std::vector<uint8_t> block_frozen(Rng& rng, int n, int max_block_log2) {
  std::vector<uint8_t> frozen(n, 1);
  int pos = 0;
  while (pos < n) {
    int size_log2 = uniform(rng, 1, max_block_log2);
    while (pos % (1 << size_log2) != 0 || pos + (1 << size_log2) > n) --size_log2;
    const int size = 1 << size_log2;
    const int kind = uniform(rng, 0, 5);
    for (int i = 0; i < size; ++i) {
      uint8_t f = 1;
      switch (kind) {
        case 0:  f = 1; break;
        case 1:  f = i != size - 1; break;
        case 2:  f = 0; break;
        case 3:  f = i == 0; break;
        default: f = static_cast<uint8_t>(rng() & 1u); break;
      }
      frozen[pos + i] = f;
    }
    pos += size;
  }
  if (std::count(frozen.begin(), frozen.end(), 0) == 0) frozen[n - 1] = 0;
  return frozen;
}

// Random code on a block frozen set with a CRC shorter than K
cfy::CodeParams block_code(Rng& rng, int n_log2) {
  cfy::CodeParams cp;
  cp.n_log2 = n_log2;
  const int n = 1 << n_log2;
  cp.e = n;
  cp.map = random_map(rng);
  cp.frozen = block_frozen(rng, n, std::max(1, n_log2 - 1));
  cp.k = static_cast<int>(std::count(cp.frozen.begin(), cp.frozen.end(), 0));
  random_crc(rng, cp, std::min(16, cp.k - 1));
  return cp;
}

cfy::ListParams random_list(Rng& rng) {
  cfy::ListParams lp;
  lp.l = 1 << uniform(rng, 0, 3);
  lp.m = 1 << uniform(rng, 0, 2);
  lp.q = uniform(rng, 1, 1 << lp.m);
  lp.lanes = uniform(rng, 0, 1) ? 128 : 64;
  return lp;
}

// Channel LLRs of at most the given magnitude around a random codeword
std::vector<int> channel(Rng& rng, const cfy::CodeParams& cp, int max_mag, int flip_percent) {
  std::vector<int> y = noisy_llr6(rng, codeword_of(rng, cp), flip_percent);
  for (int& v : y) v = v * max_mag / 31;
  return y;
}

// Leaf messages of u_first .. u_first+size-1 below a node, without the
// message saturation, and the largest g output on the way
std::vector<int> free_messages(std::vector<int> y, const uint8_t* u, int first, size_t size, int& peak) {
  while (y.size() > size) {
    size_t half = y.size() / 2;
    std::vector<int> child(half);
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
        child[j] = beta[j] ? y[j + half] - y[j] : y[j + half] + y[j];
        peak = std::max(peak, std::abs(child[j]));
      }
      u += half;
      first -= static_cast<int>(half);
    }
    y.swap(child);
  }
  return y;
}

struct PathInNode {
  int                  origin;
  std::vector<uint8_t> u;
};

// The walk's symbols of one node from the walk trace: the decisions and
// origin of each final position, and whether a message, a PM or a node sum
// inside it saturates
struct WalkedNode {
  std::vector<PathInNode> paths;
  std::vector<uint32_t>   pm;
  uint32_t                offset    = 0;
  bool                    saturated = false;
  bool                    leaves_ok = true;
};

WalkedNode walk_of_node(const cfy::Trace& walk, const cfy::TraceNode& node, int m_size) {
  WalkedNode result;
  for (int p = 0; p < node.active_in; ++p) result.paths.push_back({p, {}});
  for (int s = node.symbol; s < node.symbol + node.symbols; ++s) {
    const cfy::TraceSymbol& ts = walk.symbols[s];
    for (int p = 0; p < ts.active_in; ++p) {
      const PathInNode& path = result.paths[p];
      int peak = 0;
      std::vector<int> leaf = free_messages(node.alpha[path.origin], path.u.data(), (s - node.symbol) * m_size,
                                            m_size, peak);
      if (peak > 127) result.saturated = true;
      for (int k = 0; k < m_size && peak <= 127; ++k) result.leaves_ok = result.leaves_ok && leaf[k] == ts.leaf[p][k];
    }
    std::vector<PathInNode> next;
    for (size_t i = 0; i < ts.source.size(); ++i) {
      PathInNode path = result.paths[ts.source[i]];
      for (int j = 0; j < m_size; ++j) path.u.push_back(static_cast<uint8_t>((ts.hyp[i] >> j) & 1));
      next.push_back(std::move(path));
      result.saturated = result.saturated || ts.pm[i] == 4095;
    }
    result.paths.swap(next);
    result.pm = ts.pm;
    result.offset = ts.offset;
  }

  // node sums at 4,095 and REP decision costs at 511
  for (const std::vector<int>& alpha : node.alpha) {
    int zero_cost = 0, one_cost = 0;
    for (int v : alpha) (v < 0 ? zero_cost : one_cost) += std::abs(v);
    if (zero_cost >= 4095 || one_cost >= 4095) result.saturated = true;
    if (node.cls == cfy::NodeClass::Rep && std::abs(zero_cost - one_cost) > 511) result.saturated = true;
  }
  for (uint32_t v : node.pm) result.saturated = result.saturated || v == 4095;
  return result;
}

void test_walk_equivalence(Rng& rng) {
  long compared = 0, skipped = 0, float_frames = 0;
  std::set<std::pair<int, int>> kinds_by_m;
  for (int trial = 0; trial < 700; ++trial) {
    cfy::CodeParams cp = block_code(rng, uniform(rng, 5, 9));
    cfy::ListParams lp = random_list(rng);
    std::vector<int> y = channel(rng, cp, trial % 3 == 0 ? 31 : uniform(rng, 4, 16), uniform(rng, 0, 30));

    cfy::Trace walk, fast;
    cfy::DecResult walked = cfy::decode_fixed(cp, lp, y, &walk);
    lp.fast = cfy::kFastRate0 | cfy::kFastRep;
    cfy::DecResult decoded = cfy::decode_fixed(cp, lp, y, &fast);

    // node by node while the two decoders hold the same list
    bool diverged = false;
    for (const cfy::TraceNode& node : fast.nodes) {
      const cfy::TraceSymbol& start = walk.symbols[node.symbol];
      if (start.active_in != node.active_in || start.pm_in != node.pm_in) {
        diverged = true;
        break;
      }
      WalkedNode want = walk_of_node(walk, node, lp.m);
      bool same = want.pm == node.pm && want.offset == node.offset && want.paths.size() == node.u.size();
      for (size_t i = 0; same && i < want.paths.size(); ++i) {
        same = want.paths[i].origin == node.origin[i] && want.paths[i].u == node.u[i];
      }
      if (want.saturated) {
        ++skipped;
      } else {
        CHECK(same, "walk %d: %s node at %d size %d L=%d M=%d q=%d differs from its symbols", trial,
              cfy::node_class_name(node.cls), node.first, node.size, lp.l, lp.m, lp.q);
        CHECK(want.leaves_ok, "walk %d: recomputed leaves differ in node at %d", trial, node.first);
        ++compared;
        kinds_by_m.insert({static_cast<int>(node.cls), lp.m});
      }
      if (!same) {
        diverged = true;
        break;
      }
    }
    if (!diverged) CHECK(same_result(decoded, walked), "walk %d: results differ without a saturated node", trial);

    // the float decoder has no saturation, and integer LLRs keep its sums exact
    if (trial % 2 == 0) {
      std::vector<double> soft(y.begin(), y.end());
      cfy::ListParams off = lp;
      off.fast = 0;
      CHECK(same_result(cfy::decode_float(cp, lp, soft), cfy::decode_float(cp, off, soft)),
            "walk %d: float decoder with rate-0 and REP nodes differs", trial);
      ++float_frames;
    }
  }
  CHECK(compared >= 3000, "only %ld rate-0 and REP nodes compared with the walk", compared);
  CHECK(kinds_by_m.size() == 6, "rate-0 and REP compared at %zu of 6 class and M pairs", kinds_by_m.size());
  std::printf("walk equivalence: %ld rate-0 and REP nodes compared, %ld saturated ones skipped, %ld float frames\n",
              compared, skipped, float_frames);
}

// ----------------------------------------------------------------------------
// Node steps replayed from the node's messages
// ----------------------------------------------------------------------------

struct ReplayPath {
  int                  origin;
  std::vector<uint8_t> x;
  uint32_t             pm;
};

struct Replay {
  std::vector<ReplayPath> paths;
  uint32_t                offset;
  std::vector<cfy::TraceStep> steps;
};

void replay_normalize(Replay& r, std::vector<ReplayPath>& next, const std::vector<uint32_t>& sums,
                      cfy::TraceStep& step) {
  uint32_t least = *std::min_element(sums.begin(), sums.end());
  for (size_t i = 0; i < next.size(); ++i) {
    next[i].pm = std::min<uint32_t>(sums[i] - least, 4095);
    step.pm.push_back(next[i].pm);
  }
  r.offset = std::min<uint32_t>(r.offset + least, 1048575);
  step.offset = r.offset;
  r.paths.swap(next);
}

void replay_frozen(Replay& r, const std::vector<uint32_t>& cost) {
  cfy::TraceStep step;
  step.kind = cfy::StepKind::Frozen;
  std::vector<uint32_t> sums;
  std::vector<ReplayPath> next = r.paths;
  for (size_t p = 0; p < r.paths.size(); ++p) {
    step.cost.push_back({static_cast<int>(cost[p]), 0});
    step.source.push_back(static_cast<int>(p));
    step.hyp.push_back(0);
    sums.push_back(r.paths[p].pm + cost[p]);
  }
  replay_normalize(r, next, sums, step);
  r.steps.push_back(step);
}

// flip(path, index) applies decision 1 to a path copy
template <class Flip>
void replay_bit(Replay& r, cfy::StepKind kind, const std::vector<std::array<uint32_t, 2>>& cost,
                const std::vector<int>& index, int l, int q, Flip flip) {
  cfy::TraceStep step;
  step.kind = kind;
  struct Key {
    uint32_t sum;
    int p;
    int v;
  };
  std::vector<Key> keys;
  for (size_t p = 0; p < r.paths.size(); ++p) {
    step.cost.push_back({static_cast<int>(cost[p][0]), static_cast<int>(cost[p][1])});
    step.index.push_back(index[p]);
    std::vector<int> ranked = {0, 1};
    if (cost[p][1] < cost[p][0]) std::swap(ranked[0], ranked[1]);
    for (int k = 0; k < std::min(q, 2); ++k) {
      keys.push_back({r.paths[p].pm + cost[p][ranked[k]], static_cast<int>(p), ranked[k]});
    }
  }
  std::sort(keys.begin(), keys.end(), [](const Key& a, const Key& b) {
    if (a.sum != b.sum) return a.sum < b.sum;
    if (a.p != b.p) return a.p < b.p;
    return a.v < b.v;
  });
  if (static_cast<int>(keys.size()) > l) keys.resize(l);
  std::vector<ReplayPath> next;
  std::vector<uint32_t> sums;
  for (const Key& key : keys) {
    ReplayPath path = r.paths[key.p];
    if (key.v) flip(path, key.p);
    next.push_back(path);
    sums.push_back(key.sum);
    step.source.push_back(key.p);
    step.hyp.push_back(key.v);
  }
  replay_normalize(r, next, sums, step);
  r.steps.push_back(step);
}

Replay replay_node(const cfy::TraceNode& node, const cfy::ListParams& lp) {
  const int size = node.size;
  Replay r;
  r.offset = node.offset_in;
  std::vector<std::vector<uint8_t>> hard;
  std::vector<std::vector<int>> mag, order;
  for (int p = 0; p < node.active_in; ++p) {
    std::vector<uint8_t> h(size);
    std::vector<int> m(size), o(size);
    for (int i = 0; i < size; ++i) {
      h[i] = node.alpha[p][i] < 0;
      m[i] = std::abs(node.alpha[p][i]);
      o[i] = i;
    }
    std::stable_sort(o.begin(), o.end(), [&](int a, int b) { return m[a] < m[b]; });
    hard.push_back(h);
    mag.push_back(m);
    order.push_back(o);
    r.paths.push_back({p, std::vector<uint8_t>(size, 0), node.pm_in[p]});
  }

  std::vector<uint32_t> frozen_cost;
  std::vector<std::array<uint32_t, 2>> bit_cost;
  std::vector<int> index;
  switch (node.cls) {
    case cfy::NodeClass::Rate0:
    case cfy::NodeClass::Rep: {
      for (const ReplayPath& path : r.paths) {
        uint32_t c0 = 0, c1 = 0;
        for (int i = 0; i < size; ++i) (hard[path.origin][i] ? c0 : c1) += mag[path.origin][i];
        c0 = std::min<uint32_t>(c0, 4095);
        c1 = std::min<uint32_t>(c1, 4095);
        uint32_t least = node.cls == cfy::NodeClass::Rep ? std::min(c0, c1) : c0;
        frozen_cost.push_back(least);
        bit_cost.push_back({std::min<uint32_t>(c0 - least, 511), std::min<uint32_t>(c1 - least, 511)});
        index.push_back(-1);
      }
      replay_frozen(r, frozen_cost);
      if (node.cls == cfy::NodeClass::Rep) {
        replay_bit(r, cfy::StepKind::Repetition, bit_cost, index, lp.l, lp.q,
                   [&](ReplayPath& path, int) { std::fill(path.x.begin(), path.x.end(), 1); });
      }
      break;
    }
    case cfy::NodeClass::Rate1: {
      for (ReplayPath& path : r.paths) path.x = hard[path.origin];
      const int splits = std::min(lp.l - 1, size);
      for (int t = 0; t < splits; ++t) {
        bit_cost.clear();
        index.clear();
        for (const ReplayPath& path : r.paths) {
          const int at = order[path.origin][t];
          index.push_back(at);
          bit_cost.push_back({0, std::min<uint32_t>(mag[path.origin][at], 511)});
        }
        replay_bit(r, cfy::StepKind::Split, bit_cost, index, lp.l, lp.q,
                   [&](ReplayPath& path, int) { path.x[order[path.origin][t]] ^= 1; });
      }
      break;
    }
    case cfy::NodeClass::Spc: {
      for (ReplayPath& path : r.paths) {
        path.x = hard[path.origin];
        int parity = 0;
        for (uint8_t b : path.x) parity ^= b;
        const int least = order[path.origin][0];
        if (parity) path.x[least] ^= 1;
        frozen_cost.push_back(parity ? mag[path.origin][least] : 0);
      }
      replay_frozen(r, frozen_cost);
      const int splits = std::min(lp.l, size) - 1;
      for (int t = 1; t <= splits; ++t) {
        bit_cost.clear();
        index.clear();
        for (const ReplayPath& path : r.paths) {
          const int least = order[path.origin][0], at = order[path.origin][t];
          const int m1 = mag[path.origin][least], mt = mag[path.origin][at];
          const uint32_t flip = path.x[least] == hard[path.origin][least] ? mt + m1 : mt - m1;
          index.push_back(at);
          bit_cost.push_back({0, std::min<uint32_t>(flip, 511)});
        }
        replay_bit(r, cfy::StepKind::Split, bit_cost, index, lp.l, lp.q, [&](ReplayPath& path, int) {
          path.x[order[path.origin][0]] ^= 1;
          path.x[order[path.origin][t]] ^= 1;
        });
      }
      break;
    }
    default:
      break;
  }
  return r;
}

bool same_step(const cfy::TraceStep& a, const cfy::TraceStep& b) {
  if (a.kind != b.kind || a.cost != b.cost || a.source != b.source || a.hyp != b.hyp || a.pm != b.pm ||
      a.offset != b.offset) {
    return false;
  }
  if (a.kind == cfy::StepKind::Split && a.index != b.index) return false;
  return true;
}

// ----------------------------------------------------------------------------
// Cover points from the trace
// ----------------------------------------------------------------------------

struct NodeCover {
  std::set<std::string> kinds;  // class, size, L and M
  long growth_splits   = 0;
  long parity_fixes    = 0;
  long split_ties      = 0;
  long half_nodes      = 0;
  long first_subtrees  = 0;
  long last_subtrees   = 0;
  long node_end_stops  = 0;
};

void cover_node(NodeCover& cover, const cfy::TraceNode& node, const cfy::ListParams& lp, int n) {
  cover.kinds.insert(std::string(cfy::node_class_name(node.cls)) + " " + std::to_string(node.size) + " L" +
                     std::to_string(lp.l) + " M" + std::to_string(lp.m));
  bool tie = node.tie_magnitude;
  for (const cfy::TraceStep& step : node.steps) {
    cover.growth_splits += step.kind == cfy::StepKind::Split && step.growth;
    tie = tie || (step.kind == cfy::StepKind::Split && (step.tie_first || step.tie_second));
  }
  cover.split_ties     += tie && node.cls != cfy::NodeClass::Rate0 && node.cls != cfy::NodeClass::Rep;
  cover.parity_fixes   += node.parity_fix;
  cover.half_nodes     += node.size == n / 2;
  cover.first_subtrees += node.first_subtree;
  cover.last_subtrees  += node.last_subtree;
  cover.node_end_stops += node.early_term;
}

// Checks of every node of a trace with all kinds on: replayed steps, even
// SPC codewords, zero frozen u bits, the L = 1 decisions, and symbols and
// nodes covering the code once in order
void check_nodes(const cfy::Trace& trace, const cfy::CodeParams& cp, const cfy::ListParams& lp, const char* tag,
                 int trial, long& nodes_checked, long& single_checked) {
  const int n = 1 << cp.n_log2;
  int next_symbol = 0;
  size_t s = 0, k = 0;
  while (s < trace.symbols.size() || k < trace.nodes.size()) {
    if (k < trace.nodes.size() && (s == trace.symbols.size() || trace.nodes[k].symbol < trace.symbols[s].symbol)) {
      CHECK(trace.nodes[k].symbol == next_symbol, "%s %d: node at symbol %d, expected %d", tag, trial,
            trace.nodes[k].symbol, next_symbol);
      next_symbol = trace.nodes[k].symbol + trace.nodes[k].symbols;
      ++k;
    } else {
      CHECK(trace.symbols[s].symbol == next_symbol, "%s %d: symbol %d, expected %d", tag, trial,
            trace.symbols[s].symbol, next_symbol);
      next_symbol = trace.symbols[s].symbol + 1;
      ++s;
    }
  }

  for (const cfy::TraceNode& node : trace.nodes) {
    CHECK(cfy::classify_node(cp.frozen, node.first, node.size, lp.m) == node.cls &&
              cfy::fast_node_fits_at(node.cls, node.first, node.size, n, lp) && (cfy::fast_flag(node.cls) & lp.fast),
          "%s %d: node at %d size %d decoded fast as %s", tag, trial, node.first, node.size,
          cfy::node_class_name(node.cls));
    CHECK(node.size == (n >> node.level) && node.first == node.symbol * lp.m && node.symbols * lp.m == node.size,
          "%s %d: node at %d geometry", tag, trial, node.first);

    Replay want = replay_node(node, lp);
    bool same = want.steps.size() == node.steps.size();
    for (size_t t = 0; same && t < want.steps.size(); ++t) same = same_step(want.steps[t], node.steps[t]);
    same = same && want.offset == node.offset && want.paths.size() == node.x.size();
    for (size_t i = 0; same && i < want.paths.size(); ++i) {
      same = want.paths[i].x == node.x[i] && want.paths[i].origin == node.origin[i] && want.paths[i].pm == node.pm[i];
    }
    CHECK(same, "%s %d: %s node at %d size %d L=%d M=%d q=%d differs from its replay", tag, trial,
          cfy::node_class_name(node.cls), node.first, node.size, lp.l, lp.m, lp.q);

    for (size_t i = 0; i < node.x.size(); ++i) {
      CHECK(node.u[i] == cfy::polar_transform(node.x[i]), "%s %d: node at %d u is not x F", tag, trial, node.first);
      bool frozen_zero = true;
      for (int j = 0; j < node.size; ++j) frozen_zero = frozen_zero && !(cp.frozen[node.first + j] && node.u[i][j]);
      CHECK(frozen_zero, "%s %d: %s node at %d sets a frozen u bit", tag, trial, cfy::node_class_name(node.cls),
            node.first);
      if (node.cls == cfy::NodeClass::Spc) {
        int parity = 0;
        for (uint8_t b : node.x[i]) parity ^= b;
        CHECK(parity == 0, "%s %d: SPC node at %d codeword %zu has odd parity", tag, trial, node.first, i);
      }
    }
    ++nodes_checked;

    // L = 1: rate-1 decides h, SPC decides h with the least reliable bit
    // inverted on odd parity
    if (lp.l == 1 && (node.cls == cfy::NodeClass::Rate1 || node.cls == cfy::NodeClass::Spc)) {
      const std::vector<int>& alpha = node.alpha[0];
      std::vector<uint8_t> want_x(node.size);
      int parity = 0, least = 0;
      for (int i = 0; i < node.size; ++i) {
        want_x[i] = alpha[i] < 0;
        parity ^= want_x[i];
        if (std::abs(alpha[i]) < std::abs(alpha[least])) least = i;
      }
      if (node.cls == cfy::NodeClass::Spc && parity) want_x[least] ^= 1;
      CHECK(node.x.size() == 1 && node.x[0] == want_x, "%s %d: L=1 %s node at %d", tag, trial,
            cfy::node_class_name(node.cls), node.first);
      ++single_checked;
    }
  }
}

// Decisions of every final path rebuilt from the trace against the result:
// the selected path's payload and PM, and the CRC status of the list
void check_decisions(const cfy::Trace& trace, const cfy::CodeParams& cp, const cfy::ListParams& lp,
                     const cfy::DecResult& dec, const char* tag, int trial) {
  std::vector<std::vector<uint8_t>> decided(1);
  std::vector<uint32_t> pm(1, 0);
  size_t s = 0, k = 0;
  while (s < trace.symbols.size() || k < trace.nodes.size()) {
    std::vector<std::vector<uint8_t>> next;
    if (k < trace.nodes.size() && (s == trace.symbols.size() || trace.nodes[k].symbol < trace.symbols[s].symbol)) {
      const cfy::TraceNode& node = trace.nodes[k++];
      for (size_t i = 0; i < node.origin.size(); ++i) {
        std::vector<uint8_t> u = decided[node.origin[i]];
        u.insert(u.end(), node.u[i].begin(), node.u[i].end());
        next.push_back(std::move(u));
      }
      pm = node.pm;
    } else {
      const cfy::TraceSymbol& ts = trace.symbols[s++];
      for (size_t i = 0; i < ts.source.size(); ++i) {
        std::vector<uint8_t> u = decided[ts.source[i]];
        for (int j = 0; j < lp.m; ++j) u.push_back(static_cast<uint8_t>((ts.hyp[i] >> j) & 1));
        next.push_back(std::move(u));
      }
      pm = ts.pm;
    }
    decided.swap(next);
  }
  if (dec.early_term) return;

  const int n = 1 << cp.n_log2, c = cp.crc_len;
  auto passes = [&](const std::vector<uint8_t>& u) {
    std::vector<uint8_t> info;
    for (int i = 0; i < n; ++i) {
      if (!cp.frozen[i]) info.push_back(u[i]);
    }
    for (int j = 0; j < c; ++j) {
      const int t = c - 1 - j;
      if (t < 16) info[cp.k - c + j] ^= static_cast<uint8_t>((cp.id >> t) & 1);
    }
    return cfy::crc_register(c, cp.crc_poly, cp.crc_init, info) == 0;
  };
  bool any_pass = false;
  for (const std::vector<uint8_t>& u : decided) any_pass = any_pass || passes(u);
  const std::vector<uint8_t>& chosen = decided[dec.position];
  std::vector<uint8_t> payload;
  for (int i = 0; i < n && static_cast<int>(payload.size()) < cp.k - c; ++i) {
    if (!cp.frozen[i]) payload.push_back(chosen[i]);
  }
  CHECK(chosen.size() == static_cast<size_t>(n) && payload == dec.payload && pm[dec.position] == dec.best_pm &&
            passes(chosen) == dec.crc_pass && (dec.crc_pass || !any_pass),
        "%s %d: result differs from the decisions in the trace", tag, trial);
}

void test_fast_nodes(Rng& rng, NodeCover& cover) {
  long nodes = 0, single = 0, noiseless = 0;
  for (int trial = 0; trial < 600; ++trial) {
    cfy::CodeParams cp = block_code(rng, uniform(rng, 5, 10));
    const int n = 1 << cp.n_log2;
    cfy::ListParams lp = random_list(rng);
    if (trial % 4 == 0) lp.l = 1;
    lp.fast = trial % 5 == 4 ? static_cast<uint8_t>(uniform(rng, 1, 15)) : cfy::kFastAll;

    // noiseless frames decode back with PM and offset 0
    if (trial % 3 == 0) {
      std::vector<uint8_t> payload = random_bits(rng, cp.k - cp.crc_len);
      std::vector<uint8_t> code = cfy::encode(cp, payload);
      std::vector<int> y(n);
      for (int e = 0; e < n; ++e) y[cfy::cb_position(cp, cfy::cb_index(cp, e))] = code[e] ? -31 : 31;
      cfy::Trace trace;
      cfy::DecResult dec = cfy::decode_fixed(cp, lp, y, &trace);
      CHECK(dec.status == cfy::CandStatus::CrcPass && dec.payload == payload && dec.best_pm == 0 && dec.offset == 0,
            "fast noiseless %d: N=%d K=%d L=%d M=%d q=%d kinds %d status %d", trial, n, cp.k, lp.l, lp.m, lp.q,
            lp.fast, int(dec.status));
      check_nodes(trace, cp, lp, "fast noiseless", trial, nodes, single);
      ++noiseless;
      continue;
    }

    std::vector<int> y = channel(rng, cp, uniform(rng, 4, 31), uniform(rng, 0, 40));
    cfy::Trace trace;
    cfy::DecResult dec = cfy::decode_fixed(cp, lp, y, &trace);
    check_decisions(trace, cp, lp, dec, "fast", trial);
    long unused = 0;
    check_trace(trace, lp, "fast symbols", trial, unused);
    check_nodes(trace, cp, lp, "fast", trial, nodes, single);
    for (const cfy::TraceNode& node : trace.nodes) cover_node(cover, node, lp, n);
  }
  CHECK(single >= 200, "only %ld rate-1 and SPC nodes checked at L = 1", single);
  std::printf("fast nodes: %ld nodes replayed, %ld at L = 1, %ld noiseless decodes\n", nodes, single, noiseless);
}

// ----------------------------------------------------------------------------
// Early termination at a node end
// ----------------------------------------------------------------------------

void test_node_end_stop(Rng& rng, NodeCover& cover) {
  int hits = 0;
  for (int trial = 0; trial < 400 && hits < 40; ++trial) {
    cfy::CodeParams cp = block_code(rng, uniform(rng, 6, 9));
    cfy::ListParams lp = random_list(rng);
    lp.fast = cfy::kFastAll;
    std::vector<int> y = channel(rng, cp, 31, 25);
    cfy::Trace trace;
    cfy::decode_fixed(cp, lp, y, &trace);

    // a node whose steps raise the offset: a threshold at its start offset
    // stops the decode at its end, with the offset after its last step
    const cfy::TraceNode* target = nullptr;
    for (const cfy::TraceNode& node : trace.nodes) {
      if (node.offset > node.offset_in && node.offset_in > 0 && node.steps.size() > 1) {
        target = &node;
        break;
      }
    }
    if (!target) continue;
    lp.et_threshold = target->offset_in;
    cfy::Trace stopped_trace;
    cfy::DecResult stopped = cfy::decode_fixed(cp, lp, y, &stopped_trace);
    CHECK(stopped.status == cfy::CandStatus::EarlyTerm && stopped.early_term && stopped.payload.empty() &&
              stopped.symbols == target->symbol + target->symbols && stopped.offset == target->offset,
          "node-end stop %d: symbols %d offset %u, expected %d and %u", trial, stopped.symbols, stopped.offset,
          target->symbol + target->symbols, target->offset);
    CHECK(!stopped_trace.nodes.empty() && stopped_trace.nodes.back().early_term &&
              stopped_trace.nodes.back().first == target->first,
          "node-end stop %d: the stopping node is not marked", trial);
    if (!stopped_trace.nodes.empty()) cover_node(cover, stopped_trace.nodes.back(), lp, 1 << cp.n_log2);
    ++hits;
  }
  CHECK(hits >= 20, "only %d node-end stops found", hits);
  std::printf("node-end stop: %d early terminations at a node end\n", hits);
}

// ----------------------------------------------------------------------------
// Classes and fit rules
// ----------------------------------------------------------------------------

void test_fit_rules() {
  // least Nv of a fast rate-1 or SPC node by L and M, 0 for none, deep in
  // a long code with 128 lanes
  const int least_fitting[4][3] = {{4, 8, 16}, {4, 8, 16}, {8, 8, 16}, {8, 16, 0}};
  for (int l_log2 = 0; l_log2 < 4; ++l_log2) {
    for (int m_log2 = 0; m_log2 < 3; ++m_log2) {
      cfy::ListParams lp;
      lp.l = 1 << l_log2;
      lp.m = 1 << m_log2;
      CHECK(cfy::fast_least_size(lp.l, lp.m) == least_fitting[l_log2][m_log2], "least size L=%d M=%d", lp.l,
            lp.m);
      int least = 0;
      for (int size = 2; size <= 128 && least == 0; size *= 2) {
        if (cfy::fast_node_fits(cfy::NodeClass::Rate1, size, 1024, lp)) least = size;
      }
      CHECK(least == least_fitting[l_log2][m_log2], "least fitting rate-1 node L=%d M=%d is %d, table %d", lp.l,
            lp.m, least, least_fitting[l_log2][m_log2]);
      for (int size = 2; size <= 512; size *= 2) {
        CHECK(cfy::fast_node_fits(cfy::NodeClass::Spc, size, 1024, lp) ==
                  cfy::fast_node_fits(cfy::NodeClass::Rate1, size, 1024, lp),
              "SPC and rate-1 fit differ at %d", size);
        CHECK(cfy::fast_node_fits(cfy::NodeClass::Rate0, size, 1024, lp), "rate-0 of %d does not fit", size);
        CHECK(cfy::fast_node_fits(cfy::NodeClass::Rep, size, 1024, lp) == (size >= 4 * lp.m),
              "REP of %d fits against the rule", size);
        CHECK(!cfy::fast_node_fits(cfy::NodeClass::Mixed, size, 1024, lp), "mixed node fits");

        // at the end of the codeword rate-0 and REP nodes need 8M positions
        for (cfy::NodeClass cls : {cfy::NodeClass::Rate0, cfy::NodeClass::Rep, cfy::NodeClass::Rate1,
                                   cfy::NodeClass::Spc}) {
          bool inside = cfy::fast_node_fits(cls, size, 1024, lp);
          bool small  = (cls == cfy::NodeClass::Rate0 || cls == cfy::NodeClass::Rep) && size < 8 * lp.m;
          CHECK(cfy::fast_node_fits_at(cls, 0, size, 1024, lp) == inside, "fit of %d at the start", size);
          CHECK(cfy::fast_node_fits_at(cls, 1024 - size, size, 1024, lp) == (inside && !small),
                "fit of %d at the end of the codeword", size);
        }
      }
    }
  }

  // one chunk: W = lanes / L, and 32 from the level-1 store
  struct Fit {
    int l, m, lanes, n, size;
    bool fits;
  };
  const Fit fits[] = {
      {1, 1, 128, 1024, 128, true},  {1, 1, 128, 1024, 256, false}, {1, 1, 128, 512, 128, false},
      {1, 1, 128, 256, 32, true},    {1, 1, 128, 128, 32, true},    {1, 1, 128, 128, 64, false},
      {1, 1, 128, 64, 32, true},     {1, 1, 128, 32, 16, true},     {1, 1, 64, 1024, 128, false},
      {1, 1, 64, 1024, 64, true},    {2, 1, 128, 1024, 64, true},   {2, 1, 128, 1024, 128, false},
      {2, 1, 64, 1024, 32, true},    {2, 1, 64, 1024, 64, false},   {4, 1, 128, 1024, 32, true},
      {4, 1, 128, 1024, 64, false},  {4, 4, 64, 1024, 16, true},    {4, 4, 64, 1024, 32, false},
      {8, 1, 128, 1024, 16, true},   {8, 1, 128, 1024, 32, false},  {8, 2, 128, 1024, 16, true},
      {8, 1, 64, 1024, 8, true},     {8, 2, 64, 1024, 16, false},   {8, 4, 128, 1024, 32, false},
      {1, 4, 128, 32, 8, false},     {1, 4, 128, 32, 16, true},     {2, 2, 128, 32, 4, false},
  };
  for (const Fit& f : fits) {
    cfy::ListParams lp;
    lp.l = f.l;
    lp.m = f.m;
    lp.lanes = f.lanes;
    CHECK(cfy::fast_node_fits(cfy::NodeClass::Rate1, f.size, f.n, lp) == f.fits,
          "fit of %d positions at N=%d L=%d M=%d lanes %d", f.size, f.n, f.l, f.m, f.lanes);
  }

  // classes
  auto frozen_of = [](const char* text, int n) {
    std::vector<uint8_t> frozen(n, 1);
    for (int i = 0; text[i]; ++i) frozen[i] = static_cast<uint8_t>(text[i] - '0');
    return frozen;
  };
  using cfy::NodeClass;
  const std::vector<uint8_t> f32 = frozen_of("10111110100000000001000000000000", 32);
  CHECK(cfy::classify_node(f32, 0, 2, 1) == NodeClass::Rep, "F I is REP");
  CHECK(cfy::classify_node(f32, 2, 2, 1) == NodeClass::Rate0, "F F is rate-0");
  CHECK(cfy::classify_node(f32, 0, 2, 2) == NodeClass::Mixed, "2 positions below 2M");
  CHECK(cfy::classify_node(f32, 4, 4, 1) == NodeClass::Rep, "F F F I is REP");
  CHECK(cfy::classify_node(f32, 8, 4, 1) == NodeClass::Spc, "F I I I is SPC");
  CHECK(cfy::classify_node(f32, 8, 8, 1) == NodeClass::Spc, "SPC of 8");
  CHECK(cfy::classify_node(f32, 8, 8, 4) == NodeClass::Spc, "SPC of 8 at M = 4");
  CHECK(cfy::classify_node(f32, 16, 4, 1) == NodeClass::Mixed, "I I I F is mixed");
  CHECK(cfy::classify_node(f32, 20, 4, 1) == NodeClass::Rate1, "rate-1 of 4");
  CHECK(cfy::classify_node(f32, 24, 8, 4) == NodeClass::Rate1, "rate-1 of 8 at M = 4");
  CHECK(cfy::classify_node(f32, 16, 8, 1) == NodeClass::Mixed, "I I I F I I I I is mixed");
  CHECK(cfy::classify_node(f32, 0, 16, 1) == NodeClass::Mixed, "mixed half");
  CHECK(cfy::classify_node(f32, 0, 32, 1) == NodeClass::Mixed, "the root is not classed");
  CHECK(cfy::classify_node(frozen_of("0111", 8), 0, 2, 1) == NodeClass::Mixed, "I F is mixed");
  CHECK(cfy::classify_node(frozen_of("1000", 8), 0, 4, 1) == NodeClass::Spc, "SPC of 4");

  // the walk takes the largest enabled node that fits
  cfy::CodeParams cp;
  cp.n_log2 = 6;
  cp.frozen = frozen_of("11111111111111111111111111111111" "10000000000000000000000000000000", 64);
  cfy::ListParams lp;
  lp.l = 2;
  lp.fast = cfy::kFastAll;
  std::vector<cfy::FastNode> nodes = cfy::fast_nodes(cp, lp);
  CHECK(nodes.size() == 2 && nodes[0].first == 0 && nodes[0].size == 32 && nodes[0].cls == NodeClass::Rate0 &&
            nodes[1].first == 32 && nodes[1].size == 32 && nodes[1].cls == NodeClass::Spc,
        "fast nodes of the half-frozen code");
  lp.fast = cfy::kFastRate0 | cfy::kFastRate1;
  nodes = cfy::fast_nodes(cp, lp);
  CHECK(nodes.size() == 4 && nodes[1].first == 36 && nodes[1].size == 4 && nodes[2].size == 8 &&
            nodes[3].size == 16 && nodes[3].first == 48,
        "rate-1 nodes below a disabled SPC node");
  lp.fast = 0;
  CHECK(cfy::fast_nodes(cp, lp).empty(), "fast nodes with every kind off");
  std::printf("fit rules: least Nv table, one-chunk rules, classes\n");
}

// ----------------------------------------------------------------------------
// Every kind off
// ----------------------------------------------------------------------------

uint64_t fnv(uint64_t hash, const std::string& text) {
  for (unsigned char ch : text) {
    hash ^= ch;
    hash *= 0x100000001B3ull;
  }
  return hash;
}

std::string result_text(const cfy::DecResult& d) {
  std::string text = std::to_string(int(d.status)) + ' ' + std::to_string(d.crc_pass) + ' ' +
                     std::to_string(d.early_term) + ' ' + std::to_string(d.position) + ' ' +
                     std::to_string(d.best_pm) + ' ' + std::to_string(d.offset) + ' ' +
                     std::to_string(d.symbols) + ' ';
  for (uint8_t b : d.payload) text.push_back(char('0' + b));
  return text + '\n';
}

// FNV-1a over the results and trace dumps of a fixed set of decodes
uint64_t walk_digest(int trials) {
  Rng rng(0xC0FFEEull);
  uint64_t hash = 0xCBF29CE484222325ull;
  for (int trial = 0; trial < trials; ++trial) {
    cfy::CodeParams cp;
    cp.n_log2 = uniform(rng, 5, 10);
    const int n = 1 << cp.n_log2;
    random_crc(rng, cp, std::min(24, n / 2));
    cp.k = uniform(rng, cp.crc_len + 1, n);
    cp.e = n;
    cp.map = random_map(rng);
    cp.frozen = random_frozen(rng, n, cp.k);
    cfy::ListParams lp{1 << uniform(rng, 0, 3), 1 << uniform(rng, 0, 2), 1, 0};
    lp.q = uniform(rng, 1, 1 << lp.m);
    if (trial % 5 == 4) lp.et_threshold = static_cast<uint32_t>(uniform(rng, 1, 4000));
    std::vector<int> y = noisy_llr6(rng, codeword_of(rng, cp), uniform(rng, 0, 40));
    cfy::Trace trace;
    cfy::DecResult fixed = cfy::decode_fixed(cp, lp, y, &trace);
    std::ostringstream dump;
    trace.dump(dump);
    hash = fnv(hash, result_text(fixed));
    hash = fnv(hash, dump.str());
    if (trial % 4 == 0) {
      std::vector<double> soft(y.begin(), y.end());
      for (double& v : soft) v *= 0.75;
      hash = fnv(hash, result_text(cfy::decode_float(cp, lp, soft)));
    }
  }
  return hash;
}

// The digest was taken from the decoder before fast nodes were added.
void test_kinds_off() {
  const uint64_t digest = walk_digest(300);
  CHECK(digest == 0xAEAA0A2AABDF3EDDull, "decodes with every kind off changed, digest 0x%016llX",
        static_cast<unsigned long long>(digest));
  std::printf("kinds off: 300 decodes and traces match the walk digest\n");
}

void report_cover(const NodeCover& cover) {
  CHECK(cover.kinds.size() >= 60, "only %zu class, size, L and M combinations", cover.kinds.size());
  CHECK(cover.growth_splits > 0 && cover.parity_fixes > 0 && cover.split_ties > 0 && cover.half_nodes > 0 &&
            cover.first_subtrees > 0 && cover.last_subtrees > 0 && cover.node_end_stops > 0,
        "a node cover point is missing");
  std::printf("node cover: %zu class, size, L and M combinations, %ld growth splits, %ld parity fixes, "
              "%ld nodes with split ties, %ld N/2 nodes, %ld first and %ld last subtrees, %ld node-end stops\n",
              cover.kinds.size(), cover.growth_splits, cover.parity_fixes, cover.split_ties, cover.half_nodes,
              cover.first_subtrees, cover.last_subtrees, cover.node_end_stops);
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
  test_kinds_off();
  test_fit_rules();
  NodeCover cover;
  test_walk_equivalence(rng);
  test_fast_nodes(rng, cover);
  test_node_end_stop(rng, cover);
  report_cover(cover);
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
