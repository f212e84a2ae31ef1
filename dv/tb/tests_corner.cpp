// ============================================================================
// tests_corner.cpp : decode corner cases and the symbol loop
// ============================================================================

#include <algorithm>
#include <set>

#include "tests.h"

namespace tb {

namespace {

using Points = std::set<std::string>;

DecJob make_job(const std::vector<CandSpec>& cands, int l_log2, int m_log2, int q) {
  DecJob job;
  job.cands  = cands;
  job.params = job_params(l_log2, m_log2, q, cands.front().cp);
  return job;
}

// Code of full length on a given frozen set, bit-reversal map
cfy::CodeParams fixed_code(int n_log2, const std::vector<uint8_t>& frozen, int crc_len,
                           uint32_t crc_init, Rng& rng) {
  cfy::CodeParams cp;
  cp.n_log2   = n_log2;
  cp.e        = 1 << n_log2;
  cp.mode     = cfy::RrMode::Repeat;
  cp.map      = cfy::bitrev_map();
  cp.frozen   = frozen;
  cp.crc_len  = crc_len;
  cp.crc_poly = crc_poly_for(crc_len, rng);
  cp.crc_init = crc_len == 0 ? 0 : crc_init & static_cast<uint32_t>((1ULL << crc_len) - 1);
  cp.id       = static_cast<uint16_t>(rng.bits(16));
  cp.k        = static_cast<int>(std::count(frozen.begin(), frozen.end(), 0));
  return cp;
}

// u of a payload with its CRC, the last CRC bit inverted when asked
std::vector<uint8_t> u_of(const cfy::CodeParams& cp, const std::vector<uint8_t>& payload,
                          bool break_crc) {
  int                  c    = cp.crc_len;
  std::vector<uint8_t> info = payload;
  uint32_t             reg  = cfy::crc_register(c, cp.crc_poly, cp.crc_init, info);
  for (int j = 0; j < c; ++j) {
    int t = c - 1 - j;
    info.push_back(static_cast<uint8_t>(((reg >> t) & 1u) ^ (t < 16 ? (cp.id >> t) & 1 : 0)));
  }
  if (break_crc && c > 0) info.back() ^= 1;
  std::vector<uint8_t> u(1 << cp.n_log2, 0);
  for (size_t i = 0, next = 0; i < u.size(); ++i) {
    if (!cp.frozen[i]) u[i] = info[next++];
  }
  return u;
}

// Received packet of u, noiseless, magnitude drawn per LLR by the caller
template <class Magnitude>
std::vector<int> packet_of(const cfy::CodeParams& cp, const std::vector<uint8_t>& u,
                           Magnitude magnitude) {
  std::vector<uint8_t> x = cfy::polar_transform(u);
  std::vector<int>     llr(cp.e);
  for (int e = 0; e < cp.e; ++e) {
    int value = magnitude();
    llr[e]    = x[cfy::cb_position(cp, cfy::cb_index(cp, e))] ? -value : value;
  }
  return llr;
}

// Points the model reaches on a candidate, as the scoreboard counts them
Points model_points(const CandSpec& cand, const JobParams& params, cfy::DecResult* result = nullptr,
                    cfy::Trace* trace_out = nullptr) {
  cfy::CodeParams cp = Scoreboard::code_params(cand, params);
  cfy::ListParams lp = Scoreboard::list_params(params);
  cfy::Trace      trace;
  auto            rx  = cfy::rate_recover(cp, cand.llr, nullptr);
  cfy::DecResult  dec = cfy::decode_fixed(cp, lp, rx.llr, &trace);
  auto            found = Scoreboard::corners(cp, lp, trace, dec);
  Points          points(found.begin(), found.end());
  if (!dec.early_term && dec.best_pm == 4095) points.insert("selected PM saturated");
  if (dec.early_term && dec.symbols == (1 << cp.n_log2) / lp.m) {
    points.insert("early termination, last symbol");
  }
  if (result) *result = dec;
  if (trace_out) *trace_out = trace;
  return points;
}

bool reaches(const Points& points, const std::vector<std::string>& wanted) {
  for (const auto& point : wanted) {
    if (!points.count(point)) return false;
  }
  return true;
}

std::string config_text(const JobParams& params, int n_log2) {
  char text[64];
  std::snprintf(text, sizeof text, "N %d L %d M %d q %d", 1 << n_log2, 1 << params.l_log2,
                1 << params.m_log2, params.q);
  return text;
}

// Frees one more u bit of a symbol, so that it carries at least one
void open_symbol(std::vector<uint8_t>& frozen, int symbol, int m, Rng& rng) {
  int mask = 0;
  while (mask == 0) mask = static_cast<int>(rng.bits(m));
  for (int j = 0; j < m; ++j) {
    if ((mask >> j) & 1) frozen[symbol * m + j] = 0;
  }
}

}  // namespace

// ============================================================================
// Path-metric saturation and ties
// ============================================================================

// Two information bits, the payload bit u_255 and a one-bit CRC on u_511,
// sent with the CRC bit inverted. The best path then fails the CRC, and the
// path that flipped u_511 passes after trailing the best one through 512
// frozen bits. LLRs of 31 and 1 in equal numbers keep g from cancelling on
// that path, so its PM reaches 4,095 on some frames. The model picks them.
TB_TEST(corner_pm) {
  bring_up(env);
  env.set_backpressure(10);
  std::vector<DecJob> jobs;

  int rounds = options.large ? 6 : 1;
  for (int round = 0; round < rounds; ++round) {
    struct ListChoice {
      int l_log2, q;
    };
    for (ListChoice list : {ListChoice{1, 2}, ListChoice{2, 4}, ListChoice{3, 16}}) {
      std::vector<uint8_t> frozen(1024, 1);
      frozen[255] = 0;
      frozen[511] = 0;
      cfy::CodeParams cp = fixed_code(10, frozen, 1, 0, env.rng);
      cp.id              = 0;
      bool found         = false;
      for (int tries = 0; tries < 3000 && !found; ++tries) {
        CandSpec cand;
        cand.cp      = cp;
        cand.payload = random_bits(env.rng, 1);
        cand.llr     = packet_of(cp, u_of(cp, cand.payload, true),
                                 [&] { return env.rng.chance(50) ? 100 : 1; });
        JobParams params = job_params(list.l_log2, 2, list.q, cp);
        if (!reaches(model_points(cand, params), {"PM saturated in the list", "selected PM saturated"})) continue;
        DecJob job = make_job({cand}, list.l_log2, 2, list.q);
        jobs.push_back(job);
        found = true;
      }
      TB_CHECK(found, "corner_pm: no frame saturates the selected PM at L %d", 1 << list.l_log2);
    }

    // The same code at M = 1 and 2, where random LLRs of 31 and 1 seldom
    // bring the trailing path to 4,095. One magnitude at a time is redrawn,
    // and the change is kept while the model's selected PM does not fall.
    struct Climb {
      int l_log2, m_log2, q;
    };
    for (Climb climb : {Climb{1, 0, 2}, Climb{3, 0, 2}, Climb{1, 1, 4}, Climb{2, 1, 4}}) {
      std::vector<uint8_t> frozen(1024, 1);
      frozen[255] = 0;
      frozen[511] = 0;
      cfy::CodeParams cp = fixed_code(10, frozen, 1, 0, env.rng);
      cp.id              = 0;
      CandSpec cand;
      cand.cp      = cp;
      cand.payload = random_bits(env.rng, 1);

      std::vector<uint8_t> x = cfy::polar_transform(u_of(cp, cand.payload, true));
      std::vector<int>     magnitude(cp.e);
      for (auto& value : magnitude) value = env.rng.chance(50) ? 31 : 1;
      JobParams       params = job_params(climb.l_log2, climb.m_log2, climb.q, cp);
      cfy::ListParams lp     = Scoreboard::list_params(params);
      cand.llr.resize(cp.e);
      auto selected_pm = [&] {
        for (int e = 0; e < cp.e; ++e) {
          cand.llr[e] = x[cfy::cb_position(cp, cfy::cb_index(cp, e))] ? -magnitude[e] : magnitude[e];
        }
        auto rx  = cfy::rate_recover(cp, cand.llr, nullptr);
        auto dec = cfy::decode_fixed(cp, lp, rx.llr);
        return dec.crc_pass ? dec.best_pm : 0u;
      };
      uint32_t best = selected_pm();
      for (int step = 0; step < 5000 && best < 4095; ++step) {
        int e         = static_cast<int>(env.rng.below(cp.e));
        int kept      = magnitude[e];
        magnitude[e]  = env.rng.chance(50) ? 31 : env.rng.range(1, 31);
        uint32_t next = selected_pm();
        if (next >= best) {
          best = next;
        } else {
          magnitude[e] = kept;
        }
      }
      selected_pm();
      std::string saturated = "pm saturation M" + std::to_string(1 << climb.m_log2);
      TB_CHECK(reaches(model_points(cand, params), {"PM saturated in the list", "selected PM saturated", saturated}),
               "corner_pm: no frame saturates the selected PM at %s (best %u)",
               config_text(params, 10).c_str(), best);
      jobs.push_back(make_job({cand}, climb.l_log2, climb.m_log2, climb.q));
    }

    // Ties: LLRs of one magnitude with a few signs inverted give equal costs,
    // and the frames kept are those whose model decode ties at the cut or at
    // the selection
    struct TieCase {
      int n_log2, l_log2, m_log2, q;
      const char* point;
    };
    const TieCase ties[] = {
        {6, 1, 0, 2, "PM tie at the cut"},    {7, 2, 1, 2, "PM tie at the cut"},
        {7, 3, 2, 4, "PM tie at the cut"},    {6, 3, 0, 2, "PM tie at selection"},
        {7, 2, 2, 16, "PM tie at selection"}, {8, 3, 1, 4, "PM tie at selection"},
    };
    for (const TieCase& tie : ties) {
      bool found = false;
      for (int tries = 0; tries < 400 && !found; ++tries) {
        CodeChoice choice;
        choice.n_log2   = tie.n_log2;
        choice.k        = (1 << tie.n_log2) / 2;
        choice.e        = 1 << tie.n_log2;
        choice.crc_len  = tries % 2 ? 6 : 0;
        choice.crc_poly = crc_poly_for(choice.crc_len, env.rng);
        choice.crc_init = static_cast<uint32_t>(env.rng.bits(choice.crc_len));
        choice.id       = static_cast<uint16_t>(env.rng.bits(16));
        cfy::CodeParams cp = make_code(choice, env.rng);
        int             magnitude = env.rng.range(2, 40);
        int             flips     = env.rng.range(3, 20);
        CandSpec        cand;
        cand.cp      = cp;
        cand.payload = random_bits(env.rng, cp.k - cp.crc_len);
        cand.llr     = packet_of(cp, u_of(cp, cand.payload, false), [&] {
          return env.rng.chance(static_cast<unsigned>(flips)) ? -magnitude : magnitude;
        });
        JobParams params = job_params(tie.l_log2, tie.m_log2, tie.q, cp);
        if (!reaches(model_points(cand, params), {tie.point})) continue;
        jobs.push_back(make_job({cand}, tie.l_log2, tie.m_log2, tie.q));
        found = true;
      }
      TB_CHECK(found, "corner_pm: no frame reaches [%s] at %s", tie.point,
               config_text(job_params(tie.l_log2, tie.m_log2, tie.q, cfy::CodeParams()), tie.n_log2).c_str());
    }
  }

  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("corner_pm", stats);
  env.sb.require_cover({"PM saturated in the list", "selected PM saturated", "pm saturation M1",
                        "pm saturation M2", "pm saturation M4", "PM tie at the cut",
                        "PM tie at selection", "pruning sum above 4,095", "symbol cost at its limit",
                        "cost tie at the first-stage cut"});
}

// ============================================================================
// Frozen symbols, single information bits, list growth
// ============================================================================

TB_TEST(corner_symbols) {
  bring_up(env);
  env.set_backpressure(20);
  std::vector<DecJob> jobs;

  int rounds = options.large ? 6 : 1;
  for (int round = 0; round < rounds; ++round) {
    // All-frozen first and last symbols, and all-frozen symbols while the list
    // grows. The last symbol's information bits move to the highest frozen
    // indices below it, so K is kept.
    struct Config {
      int n_log2, l_log2, m_log2, q;
    };
    for (Config config : {Config{7, 3, 2, 2}, Config{7, 3, 1, 4}, Config{8, 2, 2, 16}, Config{6, 1, 1, 1}}) {
      int  m     = 1 << config.m_log2;
      bool found = false;
      for (int tries = 0; tries < 100 && !found; ++tries) {
        CodeChoice choice;
        choice.n_log2   = config.n_log2;
        choice.k        = env.rng.range((1 << config.n_log2) / 4, (1 << config.n_log2) / 2);
        choice.e        = 1 << config.n_log2;
        choice.crc_len  = 6;
        choice.crc_poly = crc_poly_for(6, env.rng);
        choice.crc_init = static_cast<uint32_t>(env.rng.bits(6));
        choice.id       = static_cast<uint16_t>(env.rng.bits(16));
        cfy::CodeParams cp = make_code(choice, env.rng);
        int             n  = 1 << cp.n_log2;
        for (int j = n - m; j < n; ++j) {
          if (cp.frozen[j]) continue;
          for (int i = n - m - 1; i >= 0; --i) {
            if (!cp.frozen[i]) continue;
            cp.frozen[i] = 0;
            break;
          }
          cp.frozen[j] = 1;
        }
        CandSpec  cand   = make_candidate(cp, env.rng.chance(50) ? 100.0 : 1.0, env.rng);
        JobParams params = job_params(config.l_log2, config.m_log2, config.q, cp);
        std::vector<std::string> wanted = {"all-frozen first symbol", "all-frozen last symbol"};
        if (config.l_log2 > 1 && config.q > 1) wanted.push_back("all-frozen symbol in list growth");
        if (!reaches(model_points(cand, params), wanted)) continue;
        jobs.push_back(make_job({cand, make_candidate(cp, 2.0, env.rng)}, config.l_log2, config.m_log2,
                                config.q));
        found = true;
      }
      TB_CHECK(found, "corner_symbols: no frozen-symbol case at %s",
               config_text(job_params(config.l_log2, config.m_log2, config.q, cfy::CodeParams()),
                           config.n_log2).c_str());
    }

    // One information bit per decided symbol, on each bit position in turn,
    // with q above and below the two valid hypotheses
    for (Config config : {Config{7, 3, 2, 16}, Config{7, 1, 2, 1}, Config{6, 2, 1, 4}, Config{8, 3, 1, 3}}) {
      int                  m       = 1 << config.m_log2;
      int                  n       = 1 << config.n_log2;
      std::vector<uint8_t> frozen(n, 1);
      for (int s = n / m / 4, bit = 0; s < n / m; s += 1 + static_cast<int>(env.rng.below(2)), ++bit) {
        frozen[s * m + bit % m] = 0;
      }
      cfy::CodeParams cp = fixed_code(config.n_log2, frozen, 6, static_cast<uint32_t>(env.rng.bits(6)), env.rng);
      JobParams       params = job_params(config.l_log2, config.m_log2, config.q, cp);
      std::vector<CandSpec> cands = {make_candidate(cp, 100.0, env.rng), make_candidate(cp, 0.0, env.rng)};
      std::vector<std::string> wanted = {"one information bit in a symbol"};
      if (config.q > 1) wanted.push_back("list growth before L");
      if (config.q > 2) wanted.push_back("invalid hypothesis past the first stage");
      TB_CHECK(reaches(model_points(cands[1], params), wanted),
               "corner_symbols: single-bit symbols miss a corner at %s",
               config_text(params, config.n_log2).c_str());
      jobs.push_back(make_job(cands, config.l_log2, config.m_log2, config.q));
    }

    // List growth spread over many symbols: sparse information bits at M = 1
    // and q = 2 at M = 4, so the list doubles per decided symbol
    for (Config config : {Config{8, 3, 0, 2}, Config{8, 3, 2, 2}}) {
      int                  n = 1 << config.n_log2;
      std::vector<uint8_t> frozen(n, 1);
      for (int i = n / 4; i < n; i += 13) frozen[i] = 0;
      for (int i = n - 8; i < n; ++i) frozen[i] = 0;
      cfy::CodeParams cp = fixed_code(config.n_log2, frozen, 6, static_cast<uint32_t>(env.rng.bits(6)), env.rng);
      JobParams       params = job_params(config.l_log2, config.m_log2, config.q, cp);
      std::vector<CandSpec> cands = {make_candidate(cp, 0.0, env.rng), make_candidate(cp, 100.0, env.rng)};
      TB_CHECK(reaches(model_points(cands[0], params), {"list growth before L"}),
               "corner_symbols: no list growth at %s", config_text(params, config.n_log2).c_str());
      jobs.push_back(make_job(cands, config.l_log2, config.m_log2, config.q));
    }

    // Early termination. A noise frame stops at its last symbol when the
    // threshold sits just below the last step of its offset, and does not stop
    // when the threshold equals the final offset. u_{N-1} is frozen so that the
    // last symbol can raise the offset. A third frame stops at an all-frozen
    // symbol in the middle.
    for (Config config : {Config{6, 0, 0, 1}, Config{7, 3, 0, 2}, Config{7, 1, 1, 4}, Config{8, 3, 2, 16},
                          Config{6, 2, 2, 1}}) {
      int placed = 0;
      for (int tries = 0; tries < 300 && placed < 3; ++tries) {
        CodeChoice choice;
        choice.n_log2   = config.n_log2;
        choice.k        = env.rng.range(8, (1 << config.n_log2) / 2);
        choice.e        = 1 << config.n_log2;
        choice.crc_len  = 6;
        choice.crc_poly = crc_poly_for(6, env.rng);
        cfy::CodeParams cp = make_code(choice, env.rng);
        int             n  = 1 << cp.n_log2;
        for (int i = n - 2; i >= 0 && !cp.frozen[n - 1]; --i) {
          if (!cp.frozen[i]) continue;
          cp.frozen[i]     = 0;
          cp.frozen[n - 1] = 1;
        }
        CandSpec cand;
        cand.cp      = cp;
        cand.payload = random_bits(env.rng, cp.k - cp.crc_len);
        cand.llr     = noise_only(cp.e, env.rng);
        JobParams      params = job_params(config.l_log2, config.m_log2, config.q, cp);
        cfy::Trace     trace;
        cfy::DecResult full;
        model_points(cand, params, &full, &trace);
        int symbols = static_cast<int>(trace.symbols.size());
        if (symbols < 3) continue;
        uint32_t before = trace.symbols[symbols - 2].offset;
        uint32_t last   = trace.symbols[symbols - 1].offset;

        std::vector<std::pair<uint32_t, std::vector<std::string>>> variants;
        if (placed == 0 && last > before && before > 0) {
          variants.push_back({before, {"early termination, last symbol"}});
        } else if (placed == 1 && last > 0) {
          variants.push_back({last, {"offset equal to the threshold"}});
        } else if (placed == 2) {
          for (int s = 1; s + 1 < symbols; ++s) {
            uint32_t prior = trace.symbols[s - 1].offset;
            if (trace.symbols[s].all_frozen && trace.symbols[s].offset > prior && prior > 0) {
              variants.push_back({prior, {"early termination after an all-frozen symbol"}});
              break;
            }
          }
        }
        for (auto& variant : variants) {
          params.et = variant.first;
          if (!reaches(model_points(cand, params), variant.second)) continue;
          DecJob job    = make_job({cand}, config.l_log2, config.m_log2, config.q);
          job.params.et = variant.first;
          jobs.push_back(job);
          ++placed;
        }
      }
      TB_CHECK(placed == 3, "corner_symbols: %d of 3 early-termination cases found at %s", placed,
               config_text(job_params(config.l_log2, config.m_log2, config.q, cfy::CodeParams()),
                           config.n_log2).c_str());
    }
  }

  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("corner_symbols", stats);
  env.sb.require_cover({"all-frozen symbol", "all-frozen first symbol", "all-frozen last symbol",
                        "all-frozen symbol in list growth", "one information bit in a symbol",
                        "invalid hypothesis past the first stage", "list growth before L",
                        "early termination, last symbol", "offset equal to the threshold",
                        "early termination after an all-frozen symbol"});
}

// ============================================================================
// Symbol loop: the g after a decided symbol
// ============================================================================

// For every level t below the root, one symbol pair (s - 1, s) carries
// information, where s has t trailing zeros. The first op of s is then a g
// at level depth - t of M·2^t elements on the partial sums just decided. It
// is one chunk when that size is within W = 128/L, or min(W, 32) at level 1.
TB_TEST(symbol_loop) {
  bring_up(env);
  env.set_backpressure(10);

  struct Config {
    int n_log2, l_log2, m_log2;
  };
  std::vector<Config> configs;
  for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
    for (int l_log2 = 0; l_log2 <= 3; ++l_log2) configs.push_back({8, l_log2, m_log2});
  }
  for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
    for (int l_log2 = 0; l_log2 <= 3; ++l_log2) configs.push_back({5 + (l_log2 + m_log2) % 2, l_log2, m_log2});
  }
  configs.push_back({10, 0, 0});
  configs.push_back({10, 3, 2});
  if (options.large) {
    for (int n_log2 = 5; n_log2 <= 10; ++n_log2) {
      for (int m_log2 = 0; m_log2 <= 2; ++m_log2) {
        for (int l_log2 = 0; l_log2 <= 3; ++l_log2) configs.push_back({n_log2, l_log2, m_log2});
      }
    }
  }

  std::vector<DecJob> jobs;
  for (const Config& config : configs) {
    int m       = 1 << config.m_log2;
    int n       = 1 << config.n_log2;
    int symbols = n / m;
    int depth   = config.n_log2 - config.m_log2;
    int hyps    = 1 << m;
    int l       = 1 << config.l_log2;

    std::vector<uint8_t> frozen(n, 1);
    for (int t = 0; t < depth; ++t) {
      int pairs = symbols >> (t + 1);
      int next  = (2 * static_cast<int>(env.rng.below(pairs)) + 1) << t;
      open_symbol(frozen, next - 1, m, env.rng);
      open_symbol(frozen, next, m, env.rng);
    }
    while (std::count(frozen.begin(), frozen.end(), 0) < 8) {
      open_symbol(frozen, static_cast<int>(env.rng.below(symbols)), m, env.rng);
    }
    cfy::CodeParams cp = fixed_code(config.n_log2, frozen, 6, static_cast<uint32_t>(env.rng.bits(6)), env.rng);

    int q = (config.l_log2 + config.m_log2) % 2 ? std::min(hyps, l) : env.rng.range(1, hyps);
    if (config.l_log2 == 0 && config.m_log2 == 0) q = 1;
    JobParams             params = job_params(config.l_log2, config.m_log2, q, cp);
    std::vector<CandSpec> cands  = {make_candidate(cp, -1.0, env.rng), make_candidate(cp, 100.0, env.rng)};

    // A second set that also opens about half of the left subtree ahead of
    // each g, so that the paths differ in its partial sums, and sometimes
    // freezes the symbol the g starts
    std::vector<uint8_t> mixed(n, 1);
    for (int t = 0; t < depth; ++t) {
      int pairs = symbols >> (t + 1);
      int next  = (2 * static_cast<int>(env.rng.below(pairs)) + 1) << t;
      for (int symbol = next - (1 << t); symbol < next; ++symbol) {
        if (symbol == next - 1 || env.rng.chance(50)) open_symbol(mixed, symbol, m, env.rng);
      }
      if (!env.rng.chance(33)) open_symbol(mixed, next, m, env.rng);
    }
    while (std::count(mixed.begin(), mixed.end(), 0) < 8) {
      open_symbol(mixed, static_cast<int>(env.rng.below(symbols)), m, env.rng);
    }
    cfy::CodeParams mixed_cp = fixed_code(config.n_log2, mixed, 6, cp.crc_init, env.rng);
    mixed_cp.crc_poly        = cp.crc_poly;
    cands.push_back(make_candidate(mixed_cp, 0.0, env.rng));

    // Sizes the construction must give, checked on the model's decode
    int  width   = 128 / l;
    bool several = n / 2 > std::min(width, 32) || n / 4 > width;
    std::vector<std::string> wanted = {"g after a decision, one chunk"};
    if (several) wanted.push_back("g after a decision, several chunks");
    if (n / 2 <= std::min(width, 32)) wanted.push_back("g after a decision, one chunk at level 1");
    TB_CHECK(reaches(model_points(cands[1], params), wanted), "symbol_loop: %s misses a g size",
             config_text(params, config.n_log2).c_str());
    jobs.push_back(make_job(cands, config.l_log2, config.m_log2, q));
  }

  RunStats stats = run_decode(env, jobs, 2);
  check_counters(env);
  print_rate("symbol_loop", stats);
  env.sb.require_cover({"g after a decision, one chunk", "g after a decision, several chunks",
                        "g after a decision, one chunk at level 1", "L1 M1 q1"});
}

}  // namespace tb
