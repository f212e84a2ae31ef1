// ============================================================================
// tb_enc.cpp : encoder unit bench
// ============================================================================

#include <memory>
#include <vector>

#include "../common/tb_common.h"
#include "Vdut.h"

namespace {

enum Mode { REPEAT = 0, PUNCTURE = 1, SHORTEN = 2 };
enum JobStatus { JST_OK = 0, JST_ENC_LENGTH = 6, JST_ENC_TABLE = 7 };

struct Job {
  int tag, valid_job, n_log2, k, e, mode, crc_len;
  uint32_t poly, init;
  int id;
  int map[32];
  std::vector<int> frozen;   // N entries, 1 = frozen
  std::vector<int> payload;  // bits as sent
  int send_bytes;            // kept bytes in the packet
  int exp_status;
  std::vector<int> code;     // E expected bits
};

std::vector<int> encode(const Job& j) {
  int n = 1 << j.n_log2, c = j.crc_len, kp = j.k - c;
  uint64_t mask = c == 0 ? 0 : ((uint64_t(1) << c) - 1);
  uint64_t r = j.init & mask, poly = j.poly & mask;
  std::vector<int> a(j.payload.begin(), j.payload.begin() + kp);
  for (int i = 0; i < kp && c > 0; i++) {
    int t = a[i] ^ int((r >> (c - 1)) & 1);
    r = (r << 1) & mask;
    if (t) r ^= poly;
  }
  for (int q = 0; q < c; q++) {
    int t = c - 1 - q;
    int id_bit = t < 16 ? (j.id >> t) & 1 : 0;
    a.push_back(int((r >> t) & 1) ^ id_bit);
  }
  std::vector<int> x(n, 0);
  int next = 0;
  for (int i = 0; i < n; i++)
    if (!j.frozen[i]) x[i] = a[next++];
  for (int s = 1; s < n; s <<= 1)
    for (int i = 0; i < n; i++)
      if (!(i & s)) x[i] ^= x[i + s];
  std::vector<int> out(j.e);
  int b = n / 32;
  for (int e = 0; e < j.e; e++) {
    int k = j.mode == REPEAT ? e % n : (j.mode == PUNCTURE ? e + n - j.e : e);
    out[e] = x[j.map[k / b] * b + k % b];
  }
  return out;
}

void set_bits(uint32_t* w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    w[b / 32] = (w[b / 32] & ~(1u << (b % 32))) | (uint32_t((v >> i) & 1) << (b % 32));
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  ctx->fatalOnError(false);
  const uint64_t seed = tb::plusarg_u64(*ctx, "seed", 1);
  const int njobs = int(tb::plusarg_u64(*ctx, "jobs", 200));
  std::printf("tb_enc: jobs=%d SEED=%llu\n", njobs, (unsigned long long)seed);
  tb::Rng rng(seed);
  uint64_t cycle = 0;

  auto dut = std::make_unique<Vdut>(ctx.get());
  auto tick = [&]() {
    dut->clk_i = 0;
    dut->eval();
    ctx->timeInc(1);
    dut->clk_i = 1;
    dut->eval();
    ctx->timeInc(1);
    cycle++;
    TB_CHECK(!ctx->gotError(), "assertion failed");
  };
  dut->rst_ni = 0;
  dut->job_valid_i = 0;
  dut->s_enc_tvalid_i = 0;
  dut->ftab_wr_valid_i = 0;
  for (int i = 0; i < 4; i++) tick();
  dut->rst_ni = 1;
  tick();

  int counts[3] = {};
  uint64_t out_beats = 0, busy_cycles = 0;
  for (int jn = 0; jn < njobs; jn++) {
    Job j{};
    j.tag = jn & 0xff;
    j.n_log2 = int(5 + rng.below(6));
    int n = 1 << j.n_log2;
    j.crc_len = int(rng.below(4)) == 0 ? 0 : int(rng.below(33));
    if (j.crc_len >= n) j.crc_len = n - 1;
    j.k = j.crc_len + 1 + int(rng.below(n - j.crc_len));
    j.mode = int(rng.below(3));
    if (j.mode == REPEAT) {
      int span = rng.chance(30) ? std::min(8192 - n, 8 * n + 64) : n;
      j.e = n + int(rng.below(span + 1));
    } else {
      j.e = 1 + int(rng.below(n));
    }
    j.poly = uint32_t(rng.bits(32));
    j.init = uint32_t(rng.bits(32));
    j.id = int(rng.bits(16));
    for (int q = 0; q < 32; q++) j.map[q] = q;
    for (int q = 31; q > 0; q--) std::swap(j.map[q], j.map[rng.below(q + 1)]);
    j.frozen.assign(n, 1);
    std::vector<int> idx(n);
    for (int i = 0; i < n; i++) idx[i] = i;
    for (int i = n - 1; i > 0; i--) std::swap(idx[i], idx[rng.below(i + 1)]);
    for (int i = 0; i < j.k; i++) j.frozen[idx[i]] = 0;
    int kp = j.k - j.crc_len;
    j.payload.resize(kp);
    for (auto& b : j.payload) b = int(rng.bits(1));
    j.valid_job = rng.chance(5) ? 0 : 1;
    j.send_bytes = (kp + 7) / 8;
    j.exp_status = JST_OK;
    if (!j.valid_job) {
      j.exp_status = JST_ENC_TABLE;
      counts[2]++;
    } else if (rng.chance(8)) {
      int delta = int(1 + rng.below(10));
      j.send_bytes = rng.chance(50) || j.send_bytes <= delta ? j.send_bytes + delta : j.send_bytes - delta;
      j.exp_status = JST_ENC_LENGTH;
      counts[1]++;
    } else {
      counts[0]++;
      j.code = encode(j);
    }

    // table, between jobs
    for (int a = 0; a < 8; a++) {
      dut->ftab_wr_valid_i = 1;
      dut->ftab_wr_addr_i = a;
      for (int bit = 0; bit < 128; bit++) {
        int i = a * 128 + bit;
        set_bits(dut->ftab_wr_data_i.data(), bit, 1, i < n ? j.frozen[i] : int(rng.bits(1)));
      }
      tick();
    }
    dut->ftab_wr_valid_i = 0;

    dut->job_valid_i = 1;
    dut->job_tag_i = j.tag;
    dut->job_valid_job_i = j.valid_job;
    dut->job_n_log2_i = j.n_log2;
    dut->job_k_i = j.k;
    dut->job_e_i = j.e;
    dut->job_mode_i = j.mode;
    dut->job_crc_len_i = j.crc_len;
    dut->job_crc_poly_i = j.poly;
    dut->job_crc_init_i = j.init;
    dut->job_id_i = j.id;
    for (int q = 0; q < 32; q++) set_bits(dut->job_map_i.data(), 5 * q, 5, j.map[q]);

    // payload beats: bit i in beat i/64; bytes past the payload are random
    // only in kept bytes beyond the count, the pad bits of the last byte are zero
    int beats = (j.send_bytes + 7) / 8;
    std::vector<uint64_t> data(beats, 0);
    std::vector<int> keep(beats, 0xff);
    for (int b = 0; b < beats; b++) {
      int bytes = std::min(8, j.send_bytes - 8 * b);
      keep[b] = (1 << bytes) - 1;
      for (int i = 0; i < 8 * bytes; i++) {
        int bit = 64 * b + i;
        int v = bit < kp ? j.payload[bit] : (bit >= ((kp + 7) / 8) * 8 ? int(rng.bits(1)) : 0);
        data[b] |= uint64_t(v) << i;
      }
    }

    int sent = 0, got = 0;
    bool done = false, job_taken = false, in_hold = false, out_hold = false;
    unsigned p_in = rng.chance(50) ? 100 : 60, p_out = rng.chance(50) ? 100 : 50;
    int exp_beats = j.exp_status == JST_OK ? (j.e + 63) / 64 : 0;
    uint64_t start = cycle;
    while (!done) {
      TB_CHECK(cycle - start < 20000, "job %d: time-out (sent %d of %d, got %d)", jn, sent, beats, got);
      if (!in_hold) dut->s_enc_tvalid_i = job_taken && sent < beats && rng.chance(p_in);
      if (dut->s_enc_tvalid_i) {
        dut->s_enc_tdata_i = data[sent];
        dut->s_enc_tkeep_i = keep[sent];
        dut->s_enc_tlast_i = sent == beats - 1;
      }
      dut->m_enc_tready_i = rng.chance(p_out);
      dut->done_ready_i = rng.chance(50);
      dut->clk_i = 0;
      dut->eval();
      bool job_take = dut->job_valid_i && dut->job_ready_o;
      bool in_take = dut->s_enc_tvalid_i && dut->s_enc_tready_o;
      in_hold = dut->s_enc_tvalid_i && !dut->s_enc_tready_o;
      if (dut->m_enc_tvalid_o && dut->m_enc_tready_i) {
        TB_CHECK(got < exp_beats, "job %d: unexpected output beat %d (status %d)", jn, got, j.exp_status);
        uint64_t want = 0;
        int bits = std::min(64, j.e - 64 * got);
        for (int i = 0; i < bits; i++) want |= uint64_t(j.code[64 * got + i]) << i;
        int want_keep = (1 << ((bits + 7) / 8)) - 1;
        TB_CHECK(uint64_t(dut->m_enc_tdata_o) == want, "job %d (N=%d K=%d E=%d mode %d c=%d) beat %d: %016llx, expected %016llx",
                 jn, n, j.k, j.e, j.mode, j.crc_len, got, (unsigned long long)dut->m_enc_tdata_o,
                 (unsigned long long)want);
        TB_CHECK(int(dut->m_enc_tkeep_o) == want_keep, "job %d beat %d: keep %02x", jn, got, int(dut->m_enc_tkeep_o));
        TB_CHECK(bool(dut->m_enc_tlast_o) == (got == exp_beats - 1), "job %d beat %d: last", jn, got);
        got++;
        out_beats++;
      }
      if (dut->done_valid_o && dut->done_ready_i) {
        TB_CHECK(int(dut->done_tag_o) == j.tag, "job %d: done tag %d", jn, int(dut->done_tag_o));
        TB_CHECK(int(dut->done_status_o) == j.exp_status, "job %d: status %d, expected %d", jn,
                 int(dut->done_status_o), j.exp_status);
        TB_CHECK(got == exp_beats, "job %d: done after %d of %d beats", jn, got, exp_beats);
        TB_CHECK(sent == beats, "job %d: done before the packet ended", jn);
        done = true;
      }
      if (in_take) sent++;
      dut->clk_i = 1;
      dut->eval();
      ctx->timeInc(2);
      cycle++;
      busy_cycles++;
      TB_CHECK(!ctx->gotError(), "assertion failed");
      if (job_take) {
        job_taken = true;
        dut->job_valid_i = 0;
      }
    }
    dut->s_enc_tvalid_i = 0;
  }
  std::printf("jobs: %d ok, %d length errors, %d table errors; %llu code beats in %llu cycles\n",
              counts[0], counts[1], counts[2], (unsigned long long)out_beats,
              (unsigned long long)busy_cycles);
  std::printf("PASS\n");
  return 0;
}
