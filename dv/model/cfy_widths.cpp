// ============================================================================
// cfy_widths.cpp : fixed-point width study driver
// ============================================================================

#include "cfy_model.h"

#include <atomic>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <thread>
#include <vector>

namespace {

// ============================================================================
// Workloads
// ============================================================================

struct Workload {
  const char* name;
  int         n_log2;
  int         k;
  int         crc_len;
  uint32_t    crc_poly;
  int         l;
  int         m;
  int         q;
  double      design_esn0_db;
  double      llr_scale;  // 8-bit LLR steps per unit LLR
};

// The design Es/N0 of each frozen set sits near its FER 1e-2 point.
const Workload kWorkloads[] = {
    {"long",   10, 480, 32, 0x1EDC6F41u, 4, 4, 4,  -1.5, 4.0},
    {"blind",   9, 140, 24, 0x864CFBu,   8, 4, 16, -4.5, 6.0},
    {"blind4",  9, 140, 24, 0x864CFBu,   8, 4, 4,  -4.5, 6.0},
};

const cfy::Widths kShipped{6, 10, 8, 12, 20};
const cfy::Widths kWide{6, 12, 10, 16, 20};

// ============================================================================
// Random source
// ============================================================================

uint64_t splitmix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Gaussian {
  std::mt19937_64 engine;
  bool   have = false;
  double spare = 0.0;
  explicit Gaussian(uint64_t seed) : engine(seed) {}
  double uniform() { return (static_cast<double>(engine() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }
  double next() {
    if (have) {
      have = false;
      return spare;
    }
    double r = std::sqrt(-2.0 * std::log(uniform()));
    double a = 6.283185307179586 * uniform();
    spare = r * std::sin(a);
    have = true;
    return r * std::cos(a);
  }
};

// ============================================================================
// One Eb/N0 point
// ============================================================================

struct Counts {
  long frames = 0;
  long shipped = 0;
  long wide = 0;
  long floating = 0;
  long fast = 0;        // shipped widths, every fast-node kind
  long fast_float = 0;  // floating point, every fast-node kind
};

Counts run_point(const Workload& wl, const cfy::CodeParams& cp, const cfy::ListParams& lp,
                 double ebn0_db, long frames, uint64_t seed, int threads) {
  const int payload_len = cp.k - cp.crc_len;
  const double rate = static_cast<double>(payload_len) / cp.e;
  const double esn0 = rate * std::pow(10.0, ebn0_db / 10.0);
  const double sigma = std::sqrt(1.0 / (2.0 * esn0));
  cfy::ListParams lp_fast = lp;
  lp_fast.fast = cfy::kFastAll;

  std::atomic<long> next{0};
  std::vector<Counts> partial(threads);
  auto worker = [&](int tid) {
    Counts& cnt = partial[tid];
    for (;;) {
      long f = next.fetch_add(1);
      if (f >= frames) break;
      Gaussian rng(splitmix(seed ^ splitmix(static_cast<uint64_t>(f) * 1315423911ull +
                                            static_cast<uint64_t>(std::llround(ebn0_db * 1000.0)))));
      std::vector<uint8_t> payload(payload_len);
      for (auto& b : payload) b = static_cast<uint8_t>(rng.engine() & 1u);
      std::vector<uint8_t> code = cfy::encode(cp, payload);

      std::vector<double> llr(cp.e);
      std::vector<int> llr8(cp.e);
      for (int e = 0; e < cp.e; ++e) {
        double y = (code[e] ? -1.0 : 1.0) + sigma * rng.next();
        llr[e] = 2.0 * y / (sigma * sigma);
        long qv = std::lround(llr[e] * wl.llr_scale);
        llr8[e] = static_cast<int>(qv < -128 ? -128 : (qv > 127 ? 127 : qv));
      }

      cfy::RxResult rx_s = cfy::rate_recover(cp, llr8, nullptr, kShipped);
      cfy::DecResult d_s = cfy::decode_fixed(cp, lp, rx_s.llr, nullptr, kShipped);
      cfy::RxResult rx_w = cfy::rate_recover(cp, llr8, nullptr, kWide);
      cfy::DecResult d_w = cfy::decode_fixed(cp, lp, rx_w.llr, nullptr, kWide);
      std::vector<double> soft = cfy::rate_recover_float(cp, llr);
      cfy::DecResult d_f = cfy::decode_float(cp, lp, soft);
      cfy::DecResult d_n = cfy::decode_fixed(cp, lp_fast, rx_s.llr, nullptr, kShipped);
      cfy::DecResult d_nf = cfy::decode_float(cp, lp_fast, soft);

      auto wrong = [&](const cfy::DecResult& d) {
        return d.status != cfy::CandStatus::CrcPass || d.payload != payload ? 1 : 0;
      };
      ++cnt.frames;
      cnt.shipped    += wrong(d_s);
      cnt.wide       += wrong(d_w);
      cnt.floating   += wrong(d_f);
      cnt.fast       += wrong(d_n);
      cnt.fast_float += wrong(d_nf);
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker, t);
  for (auto& th : pool) th.join();

  Counts total;
  for (const Counts& c : partial) {
    total.frames += c.frames;
    total.shipped += c.shipped;
    total.wide += c.wide;
    total.floating += c.floating;
    total.fast += c.fast;
    total.fast_float += c.fast_float;
  }
  return total;
}

// Eb/N0 at FER 1e-2 by linear interpolation of log10 FER, NaN if not bracketed
double crossing(const std::vector<double>& ebn0, const std::vector<double>& fer) {
  const double target = -2.0;
  for (size_t i = 0; i + 1 < ebn0.size(); ++i) {
    if (fer[i] <= 0.0 || fer[i + 1] <= 0.0) continue;
    double a = std::log10(fer[i]), b = std::log10(fer[i + 1]);
    if (a >= target && b <= target && a != b) {
      return ebn0[i] + (a - target) * (ebn0[i + 1] - ebn0[i]) / (a - b);
    }
  }
  return std::nan("");
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 5) {
    std::fprintf(stderr, "usage: %s WORKLOAD FRAMES SEED EBN0_DB... [-j THREADS] [-limit DB]\n",
                 argv[0]);
    return 2;
  }
  const Workload* wl = nullptr;
  for (const Workload& w : kWorkloads) {
    if (std::strcmp(w.name, argv[1]) == 0) wl = &w;
  }
  if (!wl) {
    std::fprintf(stderr, "unknown workload %s\n", argv[1]);
    return 2;
  }
  long frames = std::atol(argv[2]);
  uint64_t seed = std::strtoull(argv[3], nullptr, 0);
  int threads = 1;
  double limit_db = -1.0;
  std::vector<double> points;
  for (int a = 4; a < argc; ++a) {
    if (std::strcmp(argv[a], "-j") == 0 && a + 1 < argc) {
      threads = std::atoi(argv[++a]);
    } else if (std::strcmp(argv[a], "-limit") == 0 && a + 1 < argc) {
      limit_db = std::atof(argv[++a]);
    } else {
      points.push_back(std::atof(argv[a]));
    }
  }

  cfy::CodeParams cp;
  cp.n_log2   = wl->n_log2;
  cp.k        = wl->k;
  cp.e        = 1 << wl->n_log2;
  cp.mode     = cfy::RrMode::Repeat;
  cp.map      = cfy::bitrev_map();
  cp.crc_len  = wl->crc_len;
  cp.crc_poly = wl->crc_poly;
  cp.crc_init = 0;
  cp.id       = 0;
  cp.frozen   = cfy::design_frozen(cp.n_log2, cp.k, cp.e, cp.mode, cp.map, wl->design_esn0_db);
  cfy::ListParams lp{wl->l, wl->m, wl->q, 0};
  std::string why = cfy::check_code_params(cp, lp);
  if (!why.empty()) {
    std::fprintf(stderr, "illegal workload: %s\n", why.c_str());
    return 1;
  }

  std::printf("workload %s N=%d K=%d c=%d poly=0x%X L=%d M=%d q=%d frames=%ld seed=%llu scale=%.1f\n",
              wl->name, 1 << cp.n_log2, cp.k, cp.crc_len, cp.crc_poly, lp.l, lp.m, lp.q, frames,
              static_cast<unsigned long long>(seed), wl->llr_scale);
  std::printf("%8s %8s %10s %10s %10s %10s %10s\n", "EbN0_dB", "frames", "FER_8/12", "FER_10/16",
              "FER_float", "FER_fast", "FER_fastfl");
  std::vector<double> fer_s, fer_w, fer_f, fer_n, fer_nf;
  auto start = std::chrono::steady_clock::now();
  for (double p : points) {
    Counts c = run_point(*wl, cp, lp, p, frames, seed, threads);
    fer_s.push_back(static_cast<double>(c.shipped) / c.frames);
    fer_w.push_back(static_cast<double>(c.wide) / c.frames);
    fer_f.push_back(static_cast<double>(c.floating) / c.frames);
    fer_n.push_back(static_cast<double>(c.fast) / c.frames);
    fer_nf.push_back(static_cast<double>(c.fast_float) / c.frames);
    std::printf("%8.2f %8ld %10.5f %10.5f %10.5f %10.5f %10.5f   (%ld %ld %ld %ld %ld errors)\n", p,
                c.frames, fer_s.back(), fer_w.back(), fer_f.back(), fer_n.back(), fer_nf.back(),
                c.shipped, c.wide, c.floating, c.fast, c.fast_float);
    std::fflush(stdout);
  }
  double x_s = crossing(points, fer_s), x_w = crossing(points, fer_w), x_f = crossing(points, fer_f);
  double x_n = crossing(points, fer_n), x_nf = crossing(points, fer_nf);
  double secs = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  std::printf("FER 1e-2 at: shipped %.3f dB, wide %.3f dB, float %.3f dB, fast %.3f dB, fast float %.3f dB\n",
              x_s, x_w, x_f, x_n, x_nf);
  std::printf("loss vs float: shipped %.3f dB, wide %.3f dB, fast %.3f dB, fast float %.3f dB  (%.1f s)\n",
              x_s - x_f, x_w - x_f, x_n - x_f, x_nf - x_f, secs);
  if (std::isnan(x_s) || std::isnan(x_w) || std::isnan(x_f) || std::isnan(x_n) || std::isnan(x_nf)) {
    std::printf("FER 1e-2 not bracketed by the points run\n");
    return 1;
  }

  // the shipped decoder, with and without fast nodes, against the float walk
  int status = 0;
  if (limit_db >= 0.0 && x_s - x_f > limit_db) {
    std::printf("shipped loss above the %.2f dB limit\n", limit_db);
    status = 1;
  }
  if (limit_db >= 0.0 && x_n - x_f > limit_db) {
    std::printf("fast-node loss above the %.2f dB limit\n", limit_db);
    status = 1;
  }
  return status;
}
